import cocotb
from cocotb.triggers import FallingEdge

from model.rod_model import REG_LINK_CTRL, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

CYCLES_PER_CROSSING = 8

CTRL_ENABLE = 0x1
CTRL_FORCE = 0x2
CTRL_AUTO_REJOIN = 0x4


class FragmentBench(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.by_event = {}

    def on_fragment(self, words, edge):
        header = Header.unpack(words[0])
        self.by_event.setdefault((header.evid, header.bcid), {})[header.link] = header
        super().on_fragment(words, edge)

    def headers_of(self, event) -> dict:
        return self.by_event.get((event.evid, event.bcid), {})


def control(enable: bool, delay: int, force: bool = False) -> int:
    return int(enable) * CTRL_ENABLE | int(force) * CTRL_FORCE | CTRL_AUTO_REJOIN | (delay << 8)


def live_in_pending(bench: Bench, link: int) -> int:
    return sum(1 for event in bench.model.pending[link] if event.live[link] is not False and event.queued is not False)


async def after_strobe(bench: Bench):
    # one edge after a strobe, so that a short APB transfer ends inside the interval
    while bench.timing.strobe_cycle is None or bench.edge != bench.timing.strobe_cycle + 1:
        await FallingEdge(bench.dut.clk_i)


async def write_delay(bench: Bench, link: int, data: int, refused: bool) -> bool:
    error = await bench.write(bench.link_address(link, REG_LINK_CTRL), data, expect_error=refused)
    if not error:
        bench.links.delays[link] = (data >> 8) & 0xF
    return error


@cocotb.test()
async def delay_write_with_queued_events(dut):
    # link 2 writes its rows 15 crossings late, so the windows of its last accepts are still unread
    slow = 2
    old_delay = 15
    new_delay = 4
    scenario = Scenario(seed=311, crossings=900, latency=2, window=(5, 5), delays=[0, 1, old_delay, 2], rejoin_count=16)
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    address = bench.link_address(slow, REG_LINK_CTRL)

    first = bench.plan_from()
    accepts = 12
    for index in range(accepts):
        timing.request(first + index, force=True)
    for crossing in range(first + 140, first + 300, 8):
        timing.request(crossing)
    bench.plan_pulses()

    # the derandomizers fill behind a low TREADY
    await bench.run_until_crossing(first - 2)
    release = bench.edge + 70 * CYCLES_PER_CROSSING
    bench.daq.hold(bench.edge, release)
    await bench.run_until_crossing(first + accepts)
    await bench.write(address, control(True, old_delay, force=True))
    await bench.run_until_crossing(first + accepts + 3)
    stalled = [event for event in model.events if event.queued is True]
    if len(stalled) != accepts or any(event.live[slow] is not True for event in stalled):
        bench.error(f"{len(stalled)} stalled events, live for link {slow} in {sum(event.live[slow] is True for event in stalled)}")

    # refused and nothing written while the last windows are unread
    if model.delay_write_refused(slow) is not True:
        bench.error(f"the model does not require a refusal, it gives {model.delay_write_refused(slow)}")
    await write_delay(bench, slow, control(True, new_delay, force=True), refused=True)
    value = await bench.read(address)
    if value & 0xF07 != control(True, old_delay, force=True):
        bench.error(f"LINK_CTRL reads 0x{value:08x} after the refused write")

    # accepted once every fragment has left
    await bench.wait_until(lambda: bench.edge >= release, 80 * CYCLES_PER_CROSSING, "the release")
    await bench.wait_until(lambda: not live_in_pending(bench, slow), 4000, f"the fragments of link {slow}")
    if model.delay_write_refused(slow) is not False:
        bench.error(f"the model does not allow the write after the drain, it gives {model.delay_write_refused(slow)}")
    await write_delay(bench, slow, control(True, new_delay, force=True), refused=False)
    await bench.write(address, control(True, new_delay))
    rejoined = timing.crossing

    await bench.run_until_crossing(first + 320)
    await bench.drain()
    await bench.check_registers()

    # every stalled event came out of link 2 with the rows of the old delay, later ones with the new
    stalled_fragments = sum(1 for event in stalled if slow in bench.headers_of(event))
    later = [event for event in model.events if event.queued is True and event.crossing > rejoined + 40]
    later_fragments = sum(1 for event in later if slow in bench.headers_of(event))
    dut._log.info(f"link {slow}: {stalled_fragments} stalled fragments, {later_fragments} of {len(later)} later events")
    if stalled_fragments != accepts:
        bench.error(f"link {slow} sent {stalled_fragments} of its {accepts} stalled fragments")
    if later_fragments < max(10, len(later) - 2):
        bench.error(f"link {slow} sent {later_fragments} fragments for the {len(later)} events after its rejoin")
    bench.finish(minimum_fragments=bench.config.links * accepts)


@cocotb.test()
async def lower_delay_skips_rows(dut):
    # link 5 at delay 5 is disabled and drained, set to delay 2 and enabled, which skips three ring slots
    link = 5
    delays = [index % 4 for index in range(DEFAULT.links)]
    delays[link] = 5
    scenario = Scenario(seed=313, crossings=1500, delays=delays)
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    for crossing in range(first, first + 150, 6):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 160)

    await write_delay(bench, link, control(False, 5), refused=False)
    await bench.wait_until(lambda: not live_in_pending(bench, link), 4000, f"the fragments of link {link}")
    await after_strobe(bench)
    await write_delay(bench, link, control(False, 2), refused=False)
    lowered = timing.crossing
    skipped = range(lowered - 5, lowered - 2)

    await bench.run_until_crossing(lowered + 2)
    await after_strobe(bench)
    await write_delay(bench, link, control(True, 2), refused=False)
    since = timing.crossing + 1 - 2
    if model.links[link].clean_since != since:
        bench.error(f"model clean-since {model.links[link].clean_since}, the enable gives {since}")

    # about 100 crossings later, windows over the skipped slots, then from one before S to one after it
    now = timing.crossing
    spanning = list(range(lowered - 8, lowered + 1))
    edge_cases = [since + 3 + shift for shift in (-1, 0, 1)]
    for index, target in enumerate(spanning + edge_cases):
        timing.request(now + 100 + index, target=target)
    for crossing in range(now + 130, now + 300, 6):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(now + 300)
    await bench.drain()
    await bench.check_registers()

    rewritten = [crossing for crossing in skipped if crossing in model.links[link].rows]
    if rewritten:
        bench.error(f"rows of crossings {rewritten} were written, so the lowered delay skipped no slot")
    judged = spans = 0
    for event in model.events:
        if event.queued is not True or not now + 100 <= event.crossing < now + 100 + len(spanning) + len(edge_cases):
            continue
        window = range(event.start, event.start + event.window)
        expected = event.start - since >= 0
        headers = bench.headers_of(event)
        bits = {header.live >> link & 1 for header in headers.values()}
        over_skipped = any(crossing in window for crossing in skipped)
        spans += over_skipped
        if over_skipped and expected:
            bench.error(f"{event.describe()}: window {event.start} covers a skipped slot but starts at or after S")
        if (link in headers) != expected or bits != {int(expected)} or event.live[link] is not expected:
            bench.error(
                f"{event.describe()} window from {event.start - since} to S: fragment {link in headers}, "
                f"live bits {sorted(bits)}, model {event.live[link]}, expected {expected}"
            )
        judged += 1
    if spans != len(spanning):
        bench.error(f"{spans} windows covered the skipped slots, the test planned {len(spanning)}")
    if judged != len(spanning) + len(edge_cases):
        bench.error(f"{judged} of the {len(spanning) + len(edge_cases)} directed accepts were judged")
    bench.finish(minimum_fragments=bench.config.links * 20)


def run_delay(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_delay",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_delay_write_with_queued_events():
    run_delay(SMALLEST, "delay_write_with_queued_events", 311)


def test_lower_delay_skips_rows():
    run_delay(DEFAULT, "lower_delay_skips_rows", 313)
