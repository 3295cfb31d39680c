import cocotb
import pytest

from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp


@cocotb.test()
async def irregular_strobes(dut):
    # strobes early and late by 1 to 7 cycles under traffic, with accepts around them; an
    # early strobe cuts the crossing whose processing the previous strobe started
    bench = JtpBench(dut, Scenario(seed=21, ready_probability=0.7))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    first = bench.plan_from(8)
    crossing = first
    align = bench.scenario.align
    for shift in list(range(1, 8)) + list(range(-7, 0)):
        timing.irregular(crossing, period=8 - shift)
        # the crossing whose processing the early strobe cuts, and its neighbours
        timing.request(crossing + align, crossing - align)
        timing.request(crossing + align + 1, crossing - align - 1)
        timing.request(crossing + align + 2, crossing - align + 1)
        crossing += 8
    # strobes right after a strobe, which the block ignores
    for index in range(4):
        timing.double(crossing + 3 * index)
        timing.request(crossing + 3 * index + 1, crossing + 3 * index - 5)
    crossing += 14
    # BCID jumps with regular periods
    for step in (2, 0, 100):
        timing.irregular(crossing, bcid_step=step)
        timing.request(crossing + 1, crossing - 2)
        crossing += 5
    await bench.run_until_crossing(crossing + 40)
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=30)


@cocotb.test()
async def strobe_pairs(dut):
    # every early shift after every late one, so cut crossings meet valid ones on both sides
    bench = JtpBench(dut, Scenario(seed=23))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    crossing = bench.plan_from(8)
    for early in range(1, 8):
        for late in (1, 4, 7):
            timing.irregular(crossing, period=8 + late)
            timing.irregular(crossing + 1, period=8 - early)
            timing.request(crossing + 2, crossing - 3)
            crossing += 4
    await bench.run_until_crossing(crossing + 40)
    await bench.drain()
    bench.finish(minimum_fragments=15)


@pytest.mark.parametrize("testcase", ["irregular_strobes", "strobe_pairs"])
def test_timing(testcase):
    run_jtp("test_jtp_top_timing", testcase, DEFAULT)
