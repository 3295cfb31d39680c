from pathlib import Path

import cocotb
import pytest

from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp
from jtp_traffic import add_link_faults, bad_spell, register_traffic

SEEDS = [int(line) for line in (Path(__file__).parent / "cases" / "strobe_chaos_seeds.txt").read_text().splitlines() if line and not line.startswith("#")]


@cocotb.test()
async def strobe_chaos(dut):
    # random traffic in which strobes come early, late, twice in a row or with a BCID jump at
    # random, with link faults, register writes, a slow output and accepts that busy holds back
    seed = cocotb.RANDOM_SEED
    bench = JtpBench(dut, Scenario(seed=seed, ready_probability=0.3, error_limit=48, stuck_limit=6, rejoin_count=12, latency=12, reaction=2))
    bench.check_sent = False
    await bench.bring_up()
    add_link_faults(bench, 0.01)
    rng = bench.rng
    timing = bench.timing
    first = bench.plan_from(4)
    last = first + 1200
    timing.plan_poisson(8.0, first, last, latency=12, spread=20)
    for crossing in range(first, last):
        roll = rng.random()
        if roll < 0.03:
            timing.irregular(crossing, period=rng.choice([2, 3, 4, 5, 6, 7, 9, 12, 17]))
        elif roll < 0.05:
            timing.double(crossing)
        elif roll < 0.06:
            timing.irregular(crossing, bcid_step=rng.choice([0, 2, 3, 50]))
        elif roll < 0.07:
            timing.irregular(crossing, period=2)
            timing.double(crossing)
    for _ in range(4):
        bad_spell(bench, rng.randrange(bench.config.links), rng.randrange(first, last), rng.randrange(4, 30), rng.choice(["frame_error", "drop", "bcid_slip", "double"]))
    cocotb.start_soon(register_traffic(bench, last))
    await bench.run_until_crossing(last + 30)
    timing.requests = {}
    await bench.wait_cycles(400)
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=60, minimum_records=1000)


@cocotb.test()
async def reach_chaos(dut):
    # accepts for crossings 494 to 506 old with tower readout, a slow output and strobes that
    # come early, twice in a row or in runs two cycles apart, so that entries expire before, while
    # and after the readout takes them
    seed = cocotb.RANDOM_SEED
    bench = JtpBench(dut, Scenario(seed=seed, ready_probability=0.5, honor_busy=False, towers=True))
    bench.check_sent = False
    await bench.bring_up()
    rng = bench.rng
    timing = bench.timing
    await bench.run_until_crossing(timing.crossing + 520)
    first = bench.plan_from(4)
    last = first + 500
    timing.plan_poisson(6.0, first, last, latency=494, spread=12)
    for crossing in range(first, last):
        roll = rng.random()
        if roll < 0.05:
            timing.irregular(crossing, period=rng.choice([2, 3, 5, 7]))
        elif roll < 0.07:
            timing.double(crossing)
        elif roll < 0.08:
            for index in range(rng.randrange(2, 8)):
                timing.irregular(crossing + index, period=2)
    await bench.run_until_crossing(last + 30)
    timing.requests = {}
    await bench.drain()
    await bench.check_counters()
    outcomes = [entry.outcome for entry in bench.model.entries]
    if "expired" not in outcomes or "full" not in outcomes:
        bench.error(f"outcomes {outcomes} near the reach lack a whole or an expired fragment")
    bench.finish(minimum_fragments=40)


@pytest.mark.parametrize("seed", SEEDS)
def test_chaos(seed):
    run_jtp("test_jtp_top_chaos", "strobe_chaos", DEFAULT, seed=seed)


def test_chaos_8_links():
    run_jtp("test_jtp_top_chaos", "strobe_chaos", LINKS_8, seed=SEEDS[0])


@pytest.mark.parametrize("seed", SEEDS)
def test_reach_chaos(seed):
    run_jtp("test_jtp_top_chaos", "reach_chaos", DEFAULT, seed=seed)
