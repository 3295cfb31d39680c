import cocotb
import pytest

from jtp.model.jtp_model import CTRL_ENABLE, REG_CTRL, REG_ORBIT
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp
from tb.apb_driver import ApbTransfer


def first_cycle_stimulus(bench: JtpBench, strobe: bool = True, access: bool = True, accept: bool = True):
    # a strobe, an APB read, a frame on every link and an accept in the first cycle after reset
    def hook(cycle: int):
        timing = bench.timing
        if strobe:
            timing.next_strobe = cycle
            timing.running = True
        if access:
            bench.apb.queue.append(ApbTransfer(False, REG_ORBIT))
        if accept:
            bench.injected[cycle] = {"accept": (timing.bcid_of(timing.crossing), timing.next_evid)}
        for link in range(bench.config.links):
            bench.links.planned.setdefault(cycle, []).append((link, bench.links.frame(link, timing.crossing + 1), 0))

    bench.reset_hooks.append(hook)


@cocotb.test()
async def reset_alone(dut):
    # a reset with nothing else going on, and an access held through a second reset
    bench = JtpBench(dut, Scenario(seed=11))
    await bench.start()
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    await bench.read(REG_CTRL)
    bench.assert_reset(6)
    await bench.wait_cycles(2)
    held = cocotb.start_soon(bench.read(0x000))
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    await held
    await bench.read(REG_ORBIT)
    bench.finish()


@cocotb.test()
async def first_cycle(dut):
    # the first strobe after reset opens crossing 1 and the accept in that cycle is ignored,
    # because the global enable is clear after reset
    bench = JtpBench(dut, Scenario(seed=13, delays=[0] * 16))
    first_cycle_stimulus(bench)
    await bench.start()
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    # enabled within the first crossing, so the crossing count from the first strobe decides
    # which of the first records are invalid
    await bench.write(REG_CTRL, CTRL_ENABLE)
    await bench.configure()
    start = bench.plan_from(2)
    for crossing in range(start, start + 40, 3):
        bench.timing.request(crossing, crossing - bench.rng.randrange(0, 12))
    await bench.run_until_crossing(start + 60)
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=10, minimum_records=40)


@cocotb.test()
async def reset_in_traffic(dut):
    # reset under traffic and backpressure, then a strobe, an access and an accept in the first
    # cycle after it
    bench = JtpBench(dut, Scenario(seed=17, ready_probability=0.5))
    await bench.bring_up()
    first = bench.plan_from()
    bench.timing.plan_poisson(4.0, first, first + 200, latency=12, spread=8)
    await bench.run_until_crossing(first + 120)
    before = bench.model.fragments_seen
    bench.timing.requests = {}
    first_cycle_stimulus(bench)
    bench.assert_reset(5)
    await bench.wait_cycles(6)
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    await bench.write(REG_CTRL, CTRL_ENABLE)
    await bench.configure()
    first = bench.plan_from()
    bench.timing.plan_poisson(4.0, first, first + 200, latency=12, spread=8)
    await bench.run_until_crossing(first + 220)
    await bench.drain()
    await bench.check_counters()
    if before == 0 or bench.model.fragments_seen == before:
        bench.error(f"{before} fragments before the reset and {bench.model.fragments_seen - before} after it")
    bench.finish(minimum_fragments=20)


@pytest.mark.parametrize("testcase", ["reset_alone", "first_cycle", "reset_in_traffic"])
def test_reset(testcase):
    run_jtp("test_jtp_top_reset", testcase, DEFAULT)
