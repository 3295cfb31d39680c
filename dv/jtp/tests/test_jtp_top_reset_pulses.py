import cocotb
import pytest

from jtp.model.jtp_model import CTRL_ENABLE, CTRL_TOWERS, REG_ACCEPTS_LOST, REG_CTRL, REG_STATUS
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp
from tb.apb_driver import ApbTransfer


@cocotb.test()
async def short_resets_in_traffic(dut):
    # resets of one and two cycles under traffic, backpressure and a fragment on the output; a
    # write of the global enable is held through each reset and completes after it, and an
    # accept and a frame on every link come in the first cycle after it
    bench = JtpBench(dut, Scenario(seed=271, ready_probability=0.5, delays=[0] * 16))
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    for round, length in enumerate([1, 2, 1, 3]):
        first = bench.plan_from(2)
        timing.plan_poisson(6.0, first, first + 60, latency=6, spread=6)
        await bench.run_until_crossing(first + 50)
        await bench.wait_until(lambda: bench.dut.m_axis_tvalid_o.value == 1, 8 * 40, "a fragment on the output")

        def first_cycle(cycle: int):
            bench.injected[cycle] = {"accept": (timing.bcid_of(timing.crossing), timing.next_evid)}
            for link in range(bench.config.links):
                bench.links.planned.setdefault(cycle, []).append((link, bench.links.frame(link, timing.crossing + 1), 0))

        bench.reset_hooks = [first_cycle]
        # the reset starts in the write's first access cycle
        held = ApbTransfer(True, REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
        bench.apb.queue.append(held)
        await bench.wait_until(lambda: bench.apb.state == bench.apb.SETUP, 8, "the write's setup cycle")
        bench.assert_reset(length)
        await bench.wait_until(lambda: bench.in_reset, 8, "the reset")
        await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
        await held.done.wait()
        if held.edge <= bench.release_cycle:
            bench.error(f"the write held through the reset completed in cycle {held.edge}, before the reset ended")
        await bench.read(REG_STATUS)
        await bench.configure_links()
        timing.requests = {}
        await bench.run_until_crossing(timing.crossing + model.align + 4)
    first = bench.plan_from(2)
    timing.plan_poisson(3.0, first, first + 40, latency=6, spread=6)
    await bench.run_until_crossing(first + 50)
    await bench.drain()
    await bench.check_counters()
    cut = sum(1 for entry in model.old_entries if entry.outcome == "reset")
    bench.dut._log.info(f"{cut} accepts cut by the resets")
    if not cut:
        bench.error("no accept was outstanding at a reset")
    bench.finish(minimum_fragments=20)


@cocotb.test()
async def reset_after_drops(dut):
    # accepts dropped on a full queue, then a reset before any accept is queued again; the first
    # accept after the reset must not carry the accepts-lost flag, nor a jump against an event ID
    # announced before the reset
    bench = JtpBench(dut, Scenario(seed=273, honor_busy=False, towers=False))
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    for round in range(2):
        start = bench.plan_from(2)
        bench.sink.hold(bench.cycle, 1 << 40)
        # twelve fragments of five words fill the FIFO and sixteen the queue
        for index in range(36):
            timing.request(start + index, start + index - 2, offset=index % 8)
        await bench.run_until_crossing(start + 38)
        # the block's own count, read only to see that the stimulus reached a full queue
        if not await bench.read(REG_ACCEPTS_LOST):
            bench.error("no accept was dropped before the reset")
        timing.requests = {}
        timing.stop()
        bench.sink.holds = []
        bench.assert_reset(2)
        await bench.wait_cycles(3)
        await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
        await bench.configure(load_banks=False)
        timing.start(bench.cycle + 3)
        start = timing.crossing + 8
        timing.request(start, start - 1)
        timing.request(start + 1, start - 1, evid=timing.next_evid + 7)
        await bench.run_until_crossing(start + 10)
        await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=4)


@pytest.mark.parametrize("testcase", ["short_resets_in_traffic", "reset_after_drops"])
def test_reset_pulses(testcase):
    run_jtp("test_jtp_top_reset_pulses", testcase, DEFAULT)
