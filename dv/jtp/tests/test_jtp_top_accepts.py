import cocotb
import pytest

from jtp.model.jtp_model import CTRL_ENABLE, REG_ALIGN, REG_CTRL, REG_STICKY
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp


@cocotb.test()
async def adjacent_crossings(dut):
    # accepts on runs of adjacent crossings, two accepts for one crossing, and accepts for the
    # crossing still open or not yet processed
    bench = JtpBench(dut, Scenario(seed=31, ready_probability=0.8, honor_busy=True))
    await bench.bring_up()
    timing = bench.timing
    align = bench.model.align
    crossing = bench.plan_from(4)
    for run in range(6):
        for index in range(4):
            timing.request(crossing + index, crossing - 10 + index)
        crossing += 12
    for index in range(4):
        timing.request(crossing + index, crossing - 6)
    crossing += 12
    for dist in range(0, align + 2):
        timing.request(crossing, crossing - dist)
        crossing += 3
    await bench.run_until_crossing(crossing + 30)
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=30)


@cocotb.test()
async def first_processed(dut):
    # accepts in the first crossings after reset and after an enable, for crossings before and
    # after the first processed one; those before it expire at once
    bench = JtpBench(dut, Scenario(seed=33, towers=False))
    timing = bench.timing
    await bench.start()
    timing.start(12)
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    align = bench.model.align
    for crossing in range(0, 3 * align + 6):
        timing.request(crossing, crossing - bench.rng.randrange(0, 2 * align + 2), force=True)
    await bench.write(REG_CTRL, CTRL_ENABLE)
    await bench.configure_links()
    await bench.run_until_crossing(3 * align + 10)

    # disable, change the alignment, then enable again with accepts for crossings around the
    # new first one
    await bench.write(REG_CTRL, 0)
    await bench.write(REG_ALIGN, align + 2)
    align += 2
    await bench.wait_cycles(80)
    start = timing.crossing + 1
    for crossing in range(start, start + 3 * align):
        timing.request(crossing, crossing - bench.rng.randrange(0, 2 * align + 2), force=True)
    await bench.write(REG_CTRL, CTRL_ENABLE)
    await bench.run_until_crossing(start + 3 * align + 10)

    # queued accepts whose processing has not started expire when the enable clears
    start = timing.crossing + 2
    for index in range(3):
        timing.request(start + index, start + index, offset=0)
    await bench.run_until_crossing(start + 3)
    await bench.write(REG_CTRL, 0)
    await bench.wait_cycles(40)
    await bench.write(REG_CTRL, CTRL_ENABLE)
    await bench.run_until_crossing(timing.crossing + 20)
    await bench.drain()
    await bench.check_counters()
    expired = sum(1 for entry in bench.model.entries + bench.model.old_entries if entry.outcome == "expired")
    if not expired:
        bench.error("no accept expired although some named crossings before the first processed one")
    bench.finish(minimum_fragments=20)


@cocotb.test()
async def full_queue(dut):
    # the trigger ignores busy while TREADY is low: accepts past the sixteenth are dropped, and
    # the next queued accept carries the flag; an event ID jump is flagged too
    bench = JtpBench(dut, Scenario(seed=35, honor_busy=False))
    await bench.bring_up()
    timing = bench.timing
    start = bench.plan_from(4)
    bench.sink.hold(bench.cycle, bench.cycle + 8 * 70)
    for index in range(3):
        timing.request(start + 10 * index, start + 10 * index - 5)
    start += 30
    for index in range(22):
        timing.request(start + index, start + index - 5)
    timing.request(start + 23, start + 18, evid=0x123456)
    await bench.run_until_crossing(start + 26)
    await bench.read(REG_STICKY)
    await bench.check_counters()
    start = timing.crossing + 20
    timing.request(start, start - 3)
    timing.request(start + 1, start - 2, evid=0xABCDEF)
    await bench.run_until_crossing(start + 10)
    await bench.drain()
    await bench.check_counters()
    await bench.write(REG_STICKY, 0x7)
    await bench.read(REG_STICKY)
    bench.finish(minimum_fragments=18)


@cocotb.test()
async def ring_reach(dut):
    # accepts for crossings 494 to 510 old, with tower readout: from 504 on they expire at once,
    # and from 502 on they expire before the record and the sixteen rows can be read
    bench = JtpBench(dut, Scenario(seed=37, towers=True, honor_busy=False))
    await bench.bring_up()
    timing = bench.timing
    await bench.run_until_crossing(timing.crossing + 520)
    start = bench.plan_from(2)
    distances = (494, 500, 501, 502, 503, 504, 505, 510, 503, 504)
    for index, dist in enumerate(distances):
        crossing = start + 4 * index
        timing.request(crossing, crossing - dist, offset=0 if index < 8 else 7)
    await bench.run_until_crossing(start + 60)
    await bench.drain()
    await bench.check_counters()

    # an accept in a strobe's cycle for a crossing 494 old leaves ten crossings for the take and
    # the reads, one 502 old leaves 16 cycles, fewer than the 17 reads need after the take
    outcomes = [entry.outcome for entry in bench.model.entries]
    expected = ["full", None, None, "expired", "expired", "expired", "expired", "expired", "expired", "expired"]
    if len(outcomes) != len(expected) or any(want not in (None, got) for want, got in zip(expected, outcomes)):
        bench.error(f"outcomes {outcomes} for accepts {distances} crossings old")
    bench.finish(minimum_fragments=10)


@cocotb.test()
async def long_run(dut):
    # accepts 40 crossings old, for crossings from 32,748 to 32,784 after the first processed one,
    # must be read out
    bench = JtpBench(dut, Scenario(seed=39, towers=False))
    await bench.bring_up(load_banks=False)
    timing = bench.timing
    bench.links.silent = set(range(bench.config.links))
    await bench.wait_until(lambda: bench.model.first_processed is not None, 200, "the first processed crossing")
    first = bench.model.first_processed
    model = bench.model
    start = timing.crossing + (32748 + 40 - model.align) - (model.crossing - model.align - first)
    await bench.run_until_crossing(start - 50)
    bench.links.silent = set()
    for index in range(0, 40, 4):
        timing.request(start + index, start + index - 40)
    await bench.run_until_crossing(start + 50)
    await bench.drain()
    outcomes = [entry.outcome for entry in bench.model.entries]
    if outcomes != ["full"] * 10:
        bench.error(f"outcomes {outcomes} for accepts 40 crossings old around 32,768 crossings after the first processed one")
    bench.finish(minimum_fragments=10)


@pytest.mark.parametrize("testcase", ["adjacent_crossings", "first_processed", "full_queue", "ring_reach"])
def test_accepts(testcase):
    run_jtp("test_jtp_top_accepts", testcase, DEFAULT)


def test_accepts_long_run():
    run_jtp("test_jtp_top_accepts", "long_run", DEFAULT)
