import cocotb
import pytest

from jtp.model.jtp_model import REG_BUSY_LEVEL, REG_STATUS, REG_STICKY
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp

# queue busy level and age margin: busy always, from one entry, only on a full queue, never from
# the queue or the age, and from an age of one crossing
BUSY_SETTINGS = [(0, 64), (1, 64), (16, 64), (31, 0), (12, 511), (31, 511)]


@cocotb.test()
async def busy_extremes(dut):
    # every busy setting at its extremes under accepts that ignore busy and a slow output, so the
    # queue fills, accepts are dropped and entries age
    bench = JtpBench(dut, Scenario(seed=221, ready_probability=0.3, honor_busy=False, towers=True))
    await bench.bring_up()
    timing = bench.timing
    busy_share = {}
    for level, margin in BUSY_SETTINGS:
        await bench.write(REG_BUSY_LEVEL, level | margin << 16)
        first = bench.plan_from(2)
        timing.plan_poisson(6.0, first, first + 100, latency=6, spread=12)
        await bench.run_until_crossing(first + 40)
        start = len(bench.busy_history)
        await bench.run_until_crossing(first + 100)
        window = bench.busy_history[start:]
        busy_share[(level, margin)] = sum(window) / len(window)
        await bench.read(REG_STATUS)
        await bench.drain()
        await bench.read(REG_STICKY)
    await bench.check_counters()
    bench.dut._log.info(f"busy share by setting {busy_share}")
    if busy_share[(0, 64)] != 1.0 or busy_share[(31, 0)] != 0.0:
        bench.error(f"busy share {busy_share} at a level of zero or with neither cause")
    bench.finish(minimum_fragments=40)


@cocotb.test()
async def output_stopped_past_reach(dut):
    # TREADY low for longer than the ring's reach while accepts keep coming: three fragments fill
    # the FIFO, the queue fills and drops accepts, and the waiting entries expire; then the
    # output runs again
    bench = JtpBench(dut, Scenario(seed=223, honor_busy=False, towers=True))
    await bench.bring_up()
    timing = bench.timing
    first = bench.plan_from(2)
    bench.sink.hold(bench.cycle, bench.cycle + 8 * 560)
    for crossing in range(first, first + 520, 4):
        timing.request(crossing, crossing - 3)
    await bench.run_until_crossing(first + 530)
    await bench.read(REG_STATUS)
    await bench.check_counters()
    # an accept after the queue has drained, whose header settles which accepts were dropped
    await bench.run_until_crossing(first + 600)
    timing.request(first + 602, first + 600)
    await bench.run_until_crossing(first + 610)
    await bench.drain()
    await bench.check_counters()
    outcomes = [entry.outcome for entry in bench.model.entries]
    if "expired" not in outcomes or "dropped" not in outcomes and not bench.model.counters["accepts_lost"].bounds(bench.cycle)[0]:
        bench.error(f"outcomes {outcomes} while the output was stopped lack an expiry or a drop")
    bench.finish(minimum_fragments=16)


@cocotb.test()
async def output_patterns(dut):
    # TREADY in every second cycle, then in one cycle of sixteen, then high with an accept every
    # crossing that the readout cannot keep up with, so busy holds the trigger back
    bench = JtpBench(dut, Scenario(seed=225, towers=True, reaction=4))
    await bench.bring_up()
    timing = bench.timing
    sink = bench.sink
    first = bench.plan_from(2)
    timing.plan_poisson(5.0, first, first + 150, latency=8, spread=10)
    sink.held = lambda cycle: cycle % 2 == 1
    await bench.run_until_crossing(first + 160)
    await bench.drain()
    first = bench.plan_from(2)
    timing.plan_poisson(2.0, first, first + 150, latency=8, spread=10)
    sink.held = lambda cycle: cycle % 16 != 0
    await bench.run_until_crossing(first + 160)
    await bench.drain()
    sink.held = lambda cycle: False
    first = bench.plan_from(2)
    for crossing in range(first, first + 200):
        timing.request(crossing, crossing - 6)
    await bench.run_until_crossing(first + 210)
    await bench.drain()
    await bench.check_counters()
    if not timing.vetoed:
        bench.error("an accept every crossing never raised busy")
    bench.finish(minimum_fragments=60)


@pytest.mark.parametrize("testcase", ["busy_extremes", "output_stopped_past_reach", "output_patterns"])
def test_backpressure(testcase):
    run_jtp("test_jtp_top_backpressure", testcase, DEFAULT)


def test_backpressure_8_links():
    run_jtp("test_jtp_top_backpressure", "output_stopped_past_reach", LINKS_8)
