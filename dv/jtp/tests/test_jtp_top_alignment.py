import cocotb
import pytest

from jtp.model.jtp_model import CTRL_ENABLE, CTRL_TOWERS, LINK_CTRL, REG_ALIGN, REG_CTRL
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp

# alignment latencies at both ends of the range and one between, each with the largest arrival
# delays it allows and with none
ALIGNMENTS = [1, 15, 8]


async def realign(bench: JtpBench, align: int, delays: list[int]):
    # the enable is cleared for the write of ALIGN, and each link takes its delay while disabled
    await bench.write(REG_CTRL, CTRL_TOWERS)
    for link, delay in enumerate(delays):
        await bench.write(bench.link_address(link, LINK_CTRL), 0x4 | bench.delays[link] << 8)
    await bench.write(REG_ALIGN, align)
    for link, delay in enumerate(delays):
        bench.delays[link] = delay
        bench.links.delays[link] = delay
        await bench.write(bench.link_address(link, LINK_CTRL), 0x5 | delay << 8)
    bench.scenario.align = align
    await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)


@cocotb.test()
async def alignment_range(dut):
    # after each enable, accepts for crossings from the first processed one back to three
    # before it, accepts for every distance from zero to A + 2, and accepts at random, under
    # random TREADY
    bench = JtpBench(dut, Scenario(seed=281, ready_probability=0.7))
    await bench.bring_up()
    config = bench.config
    timing = bench.timing
    for round, align in enumerate(ALIGNMENTS):
        largest = [max(min(align - 1, 7) - link % 2, 0) for link in range(config.links)]
        for delays in (largest, [0] * config.links):
            await realign(bench, align, delays)
            start = timing.crossing + 1
            for dist in range(align + 3):
                timing.request(start + dist, start - dist)
                timing.request(start + align + 3 + 2 * dist, start + align + 3 + 2 * dist - dist, offset=(dist * 3) % 8)
            first = start + 3 * align + 10
            timing.plan_poisson(3.0, first, first + 60, latency=align + 2, spread=10)
            await bench.run_until_crossing(first + 70)
    await bench.drain()
    await bench.check_counters()
    outcomes = [entry.outcome for entry in bench.model.entries]
    if "expired" not in outcomes or "full" not in outcomes:
        bench.error(f"outcomes {outcomes} lack an expiry before the first processed crossing or a whole fragment")
    bench.finish(minimum_fragments=60)


@pytest.mark.parametrize("testcase", ["alignment_range"])
def test_alignment(testcase):
    run_jtp("test_jtp_top_alignment", testcase, DEFAULT)


def test_alignment_8_links():
    run_jtp("test_jtp_top_alignment", "alignment_range", LINKS_8)
