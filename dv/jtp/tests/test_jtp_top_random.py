import cocotb
import pytest

from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, TOP_K_8, run_jtp
from jtp_traffic import random_run

BUILDS = {"l16_k6": DEFAULT, "l8_k4": LINKS_8, "l16_k8": TOP_K_8}
SEEDS = {"l16_k6": 71, "l8_k4": 73, "l16_k8": 83}


@cocotb.test()
async def random_traffic(dut):
    # link errors and spells of them, quarantine and rejoin, random TREADY and register writes;
    # every record and fragment is compared with the model
    seed = cocotb.RANDOM_SEED
    scenario = Scenario(seed=seed, ready_probability=0.6, error_limit=48, stuck_limit=6, rejoin_count=12, latency=30)
    bench = JtpBench(dut, scenario)
    await random_run(bench, 1500, rate_mhz=3.0, faults=0.01)
    quarantines = sum(counter.exact() for counters in bench.model.link_counters for name, counter in counters.items() if name == "quarantines")
    bench.dut._log.info(f"{quarantines} quarantines, {bench.model.suppressed} suppressed rejoins")
    bench.finish(minimum_fragments=60, minimum_records=1000)


@cocotb.test()
async def random_short_orbit(dut):
    # a short orbit, so BCIDs wrap every 97 crossings and swaps recur, with A = 7 and delays to 6
    seed = cocotb.RANDOM_SEED
    scenario = Scenario(seed=seed, orbit=97, first_bcid=90, align=7, ready_probability=0.7, error_limit=48, stuck_limit=6, rejoin_count=12, latency=30)
    bench = JtpBench(dut, scenario)
    await random_run(bench, 1000, rate_mhz=3.0, faults=0.01)
    bench.finish(minimum_fragments=40, minimum_records=900)


@cocotb.test()
async def random_stress(dut):
    # many errors, short rejoin runs, a slow output and accepts well above the rate, so busy,
    # full queues and expiry all happen
    seed = cocotb.RANDOM_SEED
    scenario = Scenario(seed=seed, ready_probability=0.3, error_limit=32, stuck_limit=3, rejoin_count=3, latency=8, reaction=2)
    bench = JtpBench(dut, scenario)
    await random_run(bench, 1200, rate_mhz=8.0, faults=0.04)
    bench.finish(minimum_fragments=60, minimum_records=1000)


@pytest.mark.parametrize("build", list(BUILDS))
def test_random(build):
    run_jtp("test_jtp_top_random", "random_traffic", BUILDS[build], seed=SEEDS[build])


def test_random_short_orbit():
    run_jtp("test_jtp_top_random", "random_short_orbit", LINKS_8, seed=89)


def test_random_stress():
    run_jtp("test_jtp_top_random", "random_stress", DEFAULT, seed=97)
