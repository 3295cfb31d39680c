import cocotb
import pytest

from model.rod_model import EVID_MOD, REG_SWAP_CTRL, REG_SWAP_EVID, BuildConfig
from tb.bench import Bench, Scenario, config_from_dut
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run
from test_top_counters import quiet

# builds at the corners of the parameter ranges that no other top-level test uses, each with
# the small output FIFOs
BUILDS = {
    "sixteen_narrow": (BuildConfig(links=16, channels=6, max_window=5, sample_width=12, pipelines=1, record_fifo_depth=32, raw_fifo_depth=32), 401),
    "four_wide": (BuildConfig(links=4, channels=12, max_window=9, sample_width=12, pipelines=2, record_fifo_depth=32, raw_fifo_depth=32), 409),
}

FAULTS = LinkFaults(frame_error=0.003, bcid_slip=0.003, drop=0.003, double=0.003)


@cocotb.test()
async def traffic_swap_and_reset(dut):
    """Random traffic with link faults, backpressure and raw data, a swap between windows, and a reset in mid-traffic."""
    config = config_from_dut(dut)
    largest = config.max_window
    seed = int(cocotb.RANDOM_SEED)
    scenario = Scenario(
        seed=seed,
        crossings=2400,
        window=(largest, 5),
        offset=(-(largest // 2), -1),
        ready_probability=0.5,
        raw_rate=24,
        raw_burst=0x600,
    )
    bench = Bench(dut, scenario)
    bench.links.faults[1] = FAULTS
    bench.links.faults[config.links - 1] = FAULTS
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # traffic with runs of adjacent accepts, and a swap half way
    first = bench.plan_from()
    for start in (first + 50, first + 250):
        for index in range(4):
            timing.request(start + index)
    timing.plan_poisson(1.5, first, first + 500)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 200)
    await bench.write(REG_SWAP_EVID, (timing.next_evid + 3) % EVID_MOD)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.run_until_crossing(first + 420)
    before = model.fragments_seen
    banks = {event.bank for event in model.events if event.queued is True}

    # reset with fragments on the way out, then configure and run again; the first cycle after
    # reset carries the first configuration write
    bench.assert_reset(3)
    await bench.configure()
    first = bench.plan_from()
    timing.requests = {crossing: request for crossing, request in timing.requests.items() if crossing >= first}
    timing.plan_poisson(1.5, first, first + 300)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 300)
    await quiet(bench)
    await bench.check_registers()
    # the model starts again at reset, so its count is of the fragments after it
    after = model.fragments_seen
    dut._log.info(f"{before} fragments before the reset on banks {sorted(banks)}, {after} after it")
    if banks != {0, 1} or before < config.links * 10:
        bench.error(f"banks {sorted(banks)} and {before} fragments before the reset")
    bench.finish(minimum_fragments=config.links * 8)


@pytest.mark.parametrize("build", BUILDS)
def test_traffic_swap_and_reset(build):
    config, seed = BUILDS[build]
    run(
        "test_top_param_corners",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase="traffic_swap_and_reset",
    )
