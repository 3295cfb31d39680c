import cocotb
import pytest

from jtp.model.jtp_model import LINK_CTRL, LINK_HEALTH, LINK_STATUS, REG_ALIGN, REG_LIVE
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp

LINK = 3
WEIGHT = 16
ERRORS = 3
LOW_LIMIT = 8


async def raise_score(bench: JtpBench) -> int:
    # three errored crossings on one link, then clean ones, so its score sits well above LOW_LIMIT
    start = bench.plan_from(6)
    for crossing in range(start, start + ERRORS):
        bench.links.faults[LINK].planned[crossing] = "frame_error"
    for crossing in range(start, start + 40, 4):
        bench.timing.request(crossing + 6, crossing)
    await bench.run_until_crossing(start + ERRORS + bench.delays[LINK] + 2)
    return start


async def after_strobe(bench: JtpBench, phase: int):
    strobe = bench.timing.strobe_cycle
    await bench.wait_until(lambda: bench.timing.strobe_cycle != strobe, 64, "a strobe")
    await bench.wait_cycles(phase)


async def read_status_through_crossing(bench: JtpBench) -> list[int]:
    # link status and the live mask, read back to back from a strobe to the next one
    values = []
    await after_strobe(bench, 0)
    for _ in range(3):
        values.append(await bench.read(bench.link_address(LINK, LINK_STATUS)))
    await bench.read(REG_LIVE)
    return values


@cocotb.test()
async def limit_below_score_meets_rejoin(dut):
    # The error limit is written below the score of an active link whose clean run already meets
    # the rejoin count. The next clean crossing quarantines the link by its score, and the same
    # strobe finds it quarantined with the clean run at the rejoin count, so it rejoins at once.
    scenario = Scenario(seed=301, delays=[1] * 16, weight=WEIGHT, error_limit=256, rejoin_count=1)
    bench = JtpBench(dut, scenario)
    await bench.bring_up()
    await raise_score(bench)
    await after_strobe(bench, 3)
    await bench.write(bench.link_address(LINK, LINK_HEALTH), WEIGHT | LOW_LIMIT << 16)
    values = await read_status_through_crossing(bench)
    for value in values:
        if value >> 1 & 1:
            bench.error(f"link {LINK} still quarantined after the strobe that met its rejoin count: 0x{value:08x}")
    for _ in range(4):
        await read_status_through_crossing(bench)
    bench.timing.requests = {}
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=3)


@cocotb.test()
async def limit_below_score_in_quarantine(dut):
    # The score is held between zero and the error limit, also when the limit is written below
    # the score of a link that is already quarantined and then sees clean crossings.
    scenario = Scenario(seed=303, delays=[1] * 16, weight=WEIGHT, error_limit=256, rejoin_count=1)
    bench = JtpBench(dut, scenario)
    await bench.bring_up()
    await raise_score(bench)
    await bench.write(bench.link_address(LINK, LINK_CTRL), 0x7 | bench.delays[LINK] << 8)
    await bench.write(bench.link_address(LINK, LINK_HEALTH), WEIGHT | LOW_LIMIT << 16)
    for _ in range(3):
        for value in await read_status_through_crossing(bench):
            if value >> 16 > LOW_LIMIT:
                bench.error(f"link {LINK} score {value >> 16} above its error limit {LOW_LIMIT}")
    await bench.write(bench.link_address(LINK, LINK_CTRL), 0x5 | bench.delays[LINK] << 8)
    for _ in range(3):
        await read_status_through_crossing(bench)
    bench.timing.requests = {}
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=3)


@cocotb.test()
async def raised_alignment_reprocesses(dut):
    # The alignment latency goes from 4 to 12 while the block is disabled, and a link is disabled
    # meanwhile. The strobes after the enable name crossings processed before the disable and
    # start nothing, so every crossing has one record and one set of real-time words, in crossing
    # order. An accept for a crossing processed just before the disable comes after the enable and
    # is before the first crossing processed since, so it expires.
    bench = JtpBench(dut, Scenario(seed=311, delays=[1] * 16))
    await bench.bring_up()
    timing = bench.timing
    await bench.run_until_crossing(timing.crossing + 12)
    await bench.set_ctrl(False)
    stopped = timing.crossing
    await bench.write(bench.link_address(5, LINK_CTRL), 0x4 | bench.delays[5] << 8)
    await bench.write(REG_ALIGN, 12)
    await bench.set_ctrl(True)
    started = timing.crossing
    if started > stopped + 6:
        bench.error(f"enable came {started - stopped} crossings after the disable, too late for the case")
    timing.request(started + 1, started + 1, force=True)
    timing.request(started + 2, stopped - 5, force=True)
    await bench.run_until_crossing(started + 40)
    await bench.drain()
    bcids = [words[0] & 0xFFF for _, words in bench.rt.records]
    orbit = bench.model.orbit
    steps = [index for index in range(1, len(bcids)) if bcids[index] != (bcids[index - 1] + 1) % orbit]
    if len(bcids) < 40 or steps:
        shown = [(bcids[index - 1], bcids[index]) for index in steps[:4]]
        bench.error(f"{len(bcids)} real-time records, not one a crossing in crossing order at {shown}")
    bench.finish(minimum_fragments=2)


@cocotb.test()
async def ignored_strobes(dut):
    # Strobes right after a taken strobe carry a new event ID, which the block must not take as
    # announced, and pairs of them are followed by a third strobe, which is taken and cuts the
    # crossing. Accepts come after the ignored strobe and with the third one.
    bench = JtpBench(dut, Scenario(seed=313, ready_probability=0.8))
    bench.check_sent = False
    timing = bench.timing
    step = timing.step
    ignored = []

    def step_with_new_evid(cycle, busy):
        signals = list(step(cycle, busy))
        if signals[0] and cycle != timing.strobe_cycle:
            signals[2] ^= 0x5A5A5
            ignored.append(cycle)
        return tuple(signals)

    timing.step = step_with_new_evid
    await bench.bring_up()
    crossing = bench.plan_from(8)
    for index in range(8):
        timing.double(crossing)
        timing.request(crossing, crossing - 3 - index % 4, offset=2 + index % 6)
        crossing += 3
    for index in range(6):
        timing.double(crossing)
        timing.irregular(crossing, period=2)
        timing.request(crossing + 1, crossing - 2 - index % 3, offset=index % 2)
        crossing += 4
    await bench.run_until_crossing(crossing + 30)
    await bench.drain()
    await bench.check_counters()
    if len(ignored) != 14:
        bench.error(f"{len(ignored)} ignored strobes sent, the test plans 14")
    bench.finish(minimum_fragments=14)


@pytest.mark.parametrize("testcase", ["limit_below_score_meets_rejoin", "limit_below_score_in_quarantine", "ignored_strobes"])
def test_findings(testcase):
    run_jtp("test_jtp_findings", testcase, DEFAULT)


def test_raised_alignment_reprocesses():
    run_jtp("test_jtp_findings", "raised_alignment_reprocesses", DEFAULT)
