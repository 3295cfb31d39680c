import cocotb
import pytest

from model.rod_model import EVID_MOD, REG_SWAP_CTRL, REG_SWAP_EVID, BuildConfig
from tb.bench import Bench, Scenario, config_from_dut
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

BUILDS = {
    "smallest": (BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1), 211),
    "twelve_one_pipe": (BuildConfig(links=12, channels=8, max_window=6, sample_width=12, pipelines=1), 223),
    "seven_two_pipes": (BuildConfig(links=7, channels=11, max_window=7, sample_width=11, pipelines=2), 227),
    "default": (BuildConfig(), 229),
    "widest": (BuildConfig(links=16, channels=12, max_window=9, sample_width=12, pipelines=2), 233),
}

LIGHT_FAULTS = LinkFaults(frame_error=0.002, bcid_slip=0.002, drop=0.002, double=0.002)
TRAFFIC_CROSSINGS = 1800


@cocotb.test()
async def random_traffic(dut):
    # bank 0 runs at the largest window and bank 1 below it, swapped half way through random traffic
    config = config_from_dut(dut)
    largest = config.max_window
    smaller = max(5, largest - 2)
    seed = int(cocotb.RANDOM_SEED)
    scenario = Scenario(
        seed=seed,
        crossings=TRAFFIC_CROSSINGS + 800,
        window=(largest, smaller),
        offset=(-(largest // 2), -(smaller // 2) - 1),
        ready_probability=0.6,
        raw_rate=16,
        raw_burst=0x1000,
    )
    bench = Bench(dut, scenario)
    bench.links.faults[1] = LIGHT_FAULTS
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # poisson accepts at 1 MHz with a few runs of accepts on adjacent crossings
    first = bench.plan_from()
    for start in range(first + 100, first + TRAFFIC_CROSSINGS, 400):
        for index in range(3):
            timing.request(start + index)
    timing.plan_poisson(1.0, first, first + TRAFFIC_CROSSINGS)
    bench.plan_pulses()

    await bench.run_until_crossing(first + TRAFFIC_CROSSINGS // 2)
    swap = (timing.next_evid + 4) % EVID_MOD
    await bench.write(REG_SWAP_EVID, swap)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.run_until_crossing(first + TRAFFIC_CROSSINGS)
    await bench.drain()
    await bench.check_registers()

    # both run-time windows carried traffic
    windows = {}
    for event in model.events:
        if event.queued is True:
            windows[event.window] = windows.get(event.window, 0) + 1
    dut._log.info(f"events by window length: {windows}, swap at evid 0x{swap:06x}")
    for window in {largest, smaller}:
        if windows.get(window, 0) < 10:
            bench.error(f"only {windows.get(window, 0)} events ran at W = {window}")
    if model.active_bank != 1:
        bench.error("the swap to bank 1 never took place")
    bench.expect_all_live()
    bench.finish(minimum_fragments=config.links * 40)


@pytest.mark.parametrize("build", BUILDS)
def test_random_traffic(build):
    config, seed = BUILDS[build]
    run(
        "test_top_builds",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase="random_traffic",
    )
