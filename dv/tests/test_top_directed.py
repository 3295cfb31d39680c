import cocotb

from model.rod_model import BuildConfig
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
WIDE = BuildConfig(links=6, channels=12, max_window=9, sample_width=12, pipelines=1)


def set_thresholds(bench: Bench, threshold: int, links=None):
    for (link, channel), coef in bench.coefs[0].items():
        if links is None or link in links:
            coef.threshold = threshold
            bench.coefs[1][(link, channel)].threshold = threshold


@cocotb.test()
async def adjacent_accepts(dut):
    # bursts of accepts in neighbouring crossings, with windows that overlap, and repeated crossings
    bench = Bench(dut, Scenario(seed=5, crossings=2600, ready_probability=0.9))
    await bench.bring_up()

    timing = bench.timing
    crossing = bench.plan_from()
    for burst in range(30):
        length = 2 + burst % 3
        for index in range(length):
            offset = (0, 7, 3, 5)[(burst + index) % 4]
            timing.request(crossing + index, offset=offset)

        # a later accept names the burst's first crossing again
        if burst % 5 == 0:
            timing.request(crossing + length, target=crossing - bench.scenario.latency, offset=2)
        crossing += 60
    bench.plan_pulses()
    await bench.run_until_crossing(crossing)
    await bench.drain()
    await bench.check_registers()
    bench.expect_all_live()
    bench.finish(minimum_fragments=16 * 70)


@cocotb.test()
async def oldest_ring_entry(dut):
    # windows that start up to 510 crossings back, read while the ring wraps, and ones past its reach
    bench = Bench(dut, Scenario(seed=7, crossings=2200, prompt_read=True))
    await bench.bring_up()

    # every window starts after the links' clean-since crossings, so the links are live while still joining
    timing = bench.timing
    crossing = bench.plan_from()
    timing.request(crossing)
    crossing += 600
    ages = [490, 500, 505, 508, 510, 512, 520, 600, 450, 505]
    for age in ages:
        timing.request(crossing, target=crossing - age + 3, offset=(age % 8))
        crossing += 40
    bench.plan_pulses()
    await bench.run_until_crossing(crossing)
    await bench.drain()
    await bench.check_registers()
    lost = sum(link.lost_windows for link in bench.model.links)
    if lost < 2 * bench.config.links:
        bench.error(f"only {lost} window-lost fragments, the two accepts past the reach give {2 * bench.config.links}")
    bench.expect_all_live()
    bench.finish(minimum_fragments=16 * (len(ages) + 1))


@cocotb.test()
async def raw_under_backpressure(dut):
    # back-to-back accepts on a link whose channels all ship raw data, while TREADY is held low
    scenario = Scenario(seed=13, crossings=1400, raw_rate=255, raw_burst=0xFFFF)
    bench = Bench(dut, scenario)
    bench.build_coefficients()
    set_thresholds(bench, -32768, links=(0,))
    await bench.bring_up()

    timing = bench.timing
    first = bench.plan_from()
    for index in range(12):
        timing.request(first + index)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 2)
    hold_end = bench.edge + (12 + 250) * 8
    bench.daq.hold(bench.edge, hold_end)
    await bench.run_until_crossing(first + 300)
    await bench.drain()
    await bench.check_registers()
    link = bench.model.links[0]
    if link.raw_channels_shipped == 0:
        bench.error("link 0 shipped no raw data")
    dut._log.info(f"link 0 shipped {link.raw_channels_shipped} raw channels and dropped {link.raw_channels_dropped}")
    bench.expect_all_live()
    bench.finish(minimum_fragments=16 * 12)


@cocotb.test()
async def full_raw_back_to_back(dut):
    # full-raw link events back to back on one pipeline at W = 9 with 12-bit samples
    scenario = Scenario(
        seed=17,
        crossings=1500,
        window=(9, 9),
        raw_rate=255,
        raw_burst=0xFFFF,
        raw_drop_allowed=False,
        random_channels=0,
    )
    bench = Bench(dut, scenario)
    bench.build_coefficients()
    set_thresholds(bench, -32768)
    await bench.bring_up()

    timing = bench.timing
    crossing = bench.plan_from()
    for pair in range(25):
        timing.request(crossing, offset=pair % 8)
        timing.request(crossing + 1, offset=(pair + 3) % 8)
        crossing += 32
    bench.plan_pulses()
    await bench.run_until_crossing(crossing)
    await bench.drain()
    await bench.check_registers()
    shipped = sum(link.raw_channels_shipped for link in bench.model.links)
    expected = 50 * bench.config.links * bench.config.channels
    if shipped != expected:
        bench.error(f"{shipped} raw channels shipped, every one of {expected} should be")
    bench.expect_all_live()
    bench.finish(minimum_fragments=50 * bench.config.links)


@cocotb.test()
async def packets_back_to_back(dut):
    # fragments that wait behind a low TREADY leave without idle cycles once it rises
    scenario = Scenario(seed=19, crossings=1200, random_channels=0)
    bench = Bench(dut, scenario)
    bench.build_coefficients()
    set_thresholds(bench, 32767)
    await bench.bring_up()

    timing = bench.timing
    first = bench.plan_from()
    accepts = 6
    for index in range(accepts):
        timing.request(first + index)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 2)

    # each link holds at least all but one of the fragments that its record FIFO has room for
    config = bench.config
    per_link = min(accepts, config.record_fifo_depth // config.fragment_words - 1)
    ready_words = config.links * per_link * config.fragment_words
    bench.daq.hold(bench.edge, bench.edge + 250 * 8, back_to_back=ready_words)
    await bench.run_until_crossing(first + 300)
    await bench.drain()
    if bench.daq.gap_budget:
        bench.error(f"{bench.daq.gap_budget} of the {ready_words} waiting words never left")
    bench.expect_all_live()
    bench.finish(minimum_fragments=config.links * accepts)


def run_directed(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_directed",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_adjacent_accepts():
    run_directed(DEFAULT, "adjacent_accepts", 5)


def test_oldest_ring_entry():
    run_directed(DEFAULT, "oldest_ring_entry", 7)


def test_raw_under_backpressure():
    run_directed(DEFAULT, "raw_under_backpressure", 13)


def test_full_raw_back_to_back():
    run_directed(WIDE, "full_raw_back_to_back", 17)


def test_packets_back_to_back():
    run_directed(DEFAULT, "packets_back_to_back", 19)
