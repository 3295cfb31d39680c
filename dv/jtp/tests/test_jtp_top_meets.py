import cocotb
import pytest

from jtp.model.jtp_model import CTRL_ENABLE, CTRL_TOWERS, LINK_CTRL, REG_CTRL, REG_SWAP_BCID, REG_SWAP_CTRL
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp

PHASES = 16


async def at_phase(bench: JtpBench, phase: int):
    # start the next transfer phase cycles after a strobe, so that over PHASES attempts the
    # completing cycle falls on every cycle of the crossing
    strobe = bench.timing.strobe_cycle
    await bench.wait_until(lambda: bench.timing.strobe_cycle != strobe, 64, "a strobe")
    await bench.wait_cycles(phase)


@cocotb.test()
async def writes_at_strobes(dut):
    # writes completing in every cycle around a strobe, an accept and a frame: enable, tower
    # readout, link enable and forced quarantine, and the swap arm for the next processed BCID
    bench = JtpBench(dut, Scenario(seed=97, towers=True, delays=[link % 3 for link in range(16)]))
    await bench.bring_up()
    timing = bench.timing
    first = bench.plan_from(2)
    for crossing in range(first, first + 3000, 3):
        timing.request(crossing, crossing - 2, offset=(crossing // 3) % 8)

    for phase in range(PHASES):
        await at_phase(bench, phase % 8)
        await bench.set_ctrl(True, phase % 2 == 0)
    for phase in range(PHASES):
        link = phase % bench.config.links
        await at_phase(bench, phase % 8)
        await bench.write(bench.link_address(link, LINK_CTRL), 0x4 | bench.delays[link] << 8)
        await at_phase(bench, (phase + 3) % 8)
        await bench.write(bench.link_address(link, LINK_CTRL), 0x5 | bench.delays[link] << 8)
    for phase in range(PHASES):
        link = (phase * 5) % bench.config.links
        await at_phase(bench, phase % 8)
        await bench.write(bench.link_address(link, LINK_CTRL), 0x7 | bench.delays[link] << 8)
        await bench.wait_cycles(8 * 3)
        await at_phase(bench, (phase + 5) % 8)
        await bench.write(bench.link_address(link, LINK_CTRL), 0x5 | bench.delays[link] << 8)
    for phase in range(PHASES):
        await at_phase(bench, phase % 8)
        await bench.write(REG_SWAP_BCID, bench.upcoming_bcid(1))
        await bench.write(REG_SWAP_CTRL, 1)
        await bench.wait_cycles(8 * 6)
        if bench.model.armed:
            await bench.write(REG_SWAP_BCID, bench.upcoming_bcid(2))
            await bench.wait_until(lambda: not bench.model.armed, 8 * 8, "the swap")
        await bench.wait_cycles(40)
    for phase in range(PHASES):
        await at_phase(bench, phase % 8)
        await bench.write(REG_CTRL, CTRL_TOWERS)
        await at_phase(bench, (phase + 4) % 8)
        await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
        await bench.wait_cycles(8 * 8)
    timing.requests = {}
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=100)


@pytest.mark.parametrize("testcase", ["writes_at_strobes"])
def test_meets(testcase):
    run_jtp("test_jtp_top_meets", testcase, DEFAULT)
