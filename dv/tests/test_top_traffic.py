import cocotb

from model.rod_model import BuildConfig
from tb.bench import Bench, Scenario
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

LIGHT_FAULTS = LinkFaults(frame_error=0.002, bcid_slip=0.002, drop=0.002, double=0.002)


async def random_traffic(dut, scenario: Scenario, rate_mhz: float, accept_crossings: int, faulty_links=()):
    bench = Bench(dut, scenario)
    for link in faulty_links:
        bench.links.faults[link] = LIGHT_FAULTS
    await bench.bring_up()

    first = bench.plan_from()
    bench.timing.plan_poisson(rate_mhz, first, first + accept_crossings)
    bench.plan_pulses()
    await bench.run_until_crossing(first + accept_crossings)
    await bench.drain()
    await bench.check_registers()
    bench.expect_all_live()
    bench.finish(minimum_fragments=bench.config.links * 10)


@cocotb.test()
async def default_random(dut):
    scenario = Scenario(seed=11, crossings=2600, ready_probability=0.7, random_channels=2)
    await random_traffic(dut, scenario, rate_mhz=1.0, accept_crossings=2000, faulty_links=(3, 9))


@cocotb.test()
async def smallest_random(dut):
    scenario = Scenario(seed=23, crossings=3200, window=(5, 5), ready_probability=0.6, random_channels=1)
    await random_traffic(dut, scenario, rate_mhz=1.0, accept_crossings=2500, faulty_links=(1,))


@cocotb.test()
async def backpressure_release(dut):
    # TREADY low for 800 crossings under 1 MHz accepts, long enough for busy, then released
    scenario = Scenario(seed=37, crossings=2600, ready_probability=0.9)
    bench = Bench(dut, scenario)
    await bench.bring_up()

    first = bench.plan_from()
    bench.timing.plan_poisson(1.0, first, first + 1500)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 300)
    bench.daq.hold(bench.edge, bench.edge + 800 * 8)
    await bench.run_until_crossing(first + 1500)
    await bench.drain()
    await bench.check_registers()
    if not bench.timing.vetoed:
        bench.error("busy never held an accept back while TREADY was low")
    bench.expect_all_live()
    bench.finish(minimum_fragments=bench.config.links * 10)


def run_traffic(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_traffic",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_default_random():
    run_traffic(DEFAULT, "default_random", 11)


def test_backpressure_release():
    run_traffic(DEFAULT, "backpressure_release", 37)


def test_smallest_random():
    run_traffic(SMALLEST, "smallest_random", 23)
