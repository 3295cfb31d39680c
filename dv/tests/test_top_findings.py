import cocotb
import pytest
from cocotb.triggers import FallingEdge, Timer

from model.filter_model import FLAG_PHASE_INVALID
from model.rod_model import (
    EV_STROBE_ERROR,
    EV_WINDOW_LOST,
    LINK_BASE,
    LINK_STRIDE,
    REG_AMP_MIN,
    REG_LINK_CTRL,
    REG_LINK_HEALTH,
    REG_LINK_STATUS,
    STROBE_PERIOD,
    BuildConfig,
    Header,
)
from tb.apb_driver import ApbTransfer
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

# edges between planning a timed transfer and its setup cycle
LEAD = 48

# a transfer's completing cycle is two cycles after its setup cycle
SETUP_TO_COMPLETION = 2

# record fields
RECORD_BITS = 64
RECORD_FLAGS_SHIFT = 4


class FragmentBench(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.by_event = {}

    def on_fragment(self, words, edge):
        header = Header.unpack(words[0])
        self.by_event.setdefault((header.evid, header.bcid), {})[header.link] = (header, list(words))
        super().on_fragment(words, edge)

    def fragments_of(self, event) -> dict:
        return self.by_event.get((event.evid, event.bcid), {})


async def settle(bench: Bench):
    await FallingEdge(bench.dut.clk_i)
    await Timer(1, unit="ns")


async def idle_apb(bench: Bench):
    await settle(bench)
    while bench.apb.busy:
        await settle(bench)


def strobe_edge_of(bench: Bench, crossing: int) -> int:
    timing = bench.timing
    return timing.strobe_cycle + STROBE_PERIOD * (crossing - timing.crossing)


async def timed_write(bench: Bench, address: int, data: int, setup: int) -> ApbTransfer:
    """Start a write whose setup cycle is the given edge."""
    while bench.edge < setup - 1:
        await settle(bench)
    if bench.apb.busy:
        bench.error(f"APB busy at edge {bench.edge}, the timed write cannot start at {setup}")
    transfer = ApbTransfer(True, address, data, 0xF)
    bench.apb.queue.append(transfer)
    await settle(bench)
    if bench.apb.current is not transfer or bench.edge != setup:
        bench.error(f"the timed write was not set up at edge {setup}")
    await transfer.done.wait()
    if transfer.error:
        bench.error(f"write to 0x{address:03x} answered PSLVERR")
    return transfer


def record_flags(words: list, channel: int) -> int:
    record = words[1 + channel // 2] >> (RECORD_BITS * (channel % 2))
    return (record >> RECORD_FLAGS_SHIFT) & 0xFF


@cocotb.test()
async def amp_min_after_accept(dut):
    """AMP_MIN is raised while events accepted before the write still wait for the pipeline, and more accepts follow."""
    scenario = Scenario(seed=401, crossings=900, window=(5, 5), random_channels=0, out_of_time=0.0)
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # one pipeline takes 24 cycles an event, so accepts on adjacent crossings queue up behind it
    first = bench.plan_from()
    accepts = 12
    for index in range(accepts):
        timing.request(first + index, offset=0, force=True)
    timing.plan_poisson(0.5, first + 80, first + 200)
    bench.plan_pulses(amplitudes=lambda rng, shape: rng.uniform(200.0, 600.0, shape))

    await bench.run_until_crossing(first + accepts - 1)
    await idle_apb(bench)
    await bench.write(REG_AMP_MIN, 0xFFFF)
    write_edge = bench.edge
    await bench.run_until_crossing(first + 220)
    await bench.drain()

    # The write reaches only the idle bank 1, so every event of bank 0 keeps the minimum of 8 that
    # the bank took at the enable, where 0xFFFF would make every record phase-invalid. The pulses of
    # the backlog overlap, so some of their records are phase-invalid at 8 as well, and the model
    # checks each record. The later events have single pulses and keep a valid phase throughout.
    events = [event for event in model.events if event.queued]
    records = [0, 0]
    invalid = [0, 0]
    for event in events:
        after = event.edge >= write_edge - 1
        for _, words in bench.fragments_of(event).values():
            for channel in range(bench.config.channels):
                records[after] += 1
                invalid[after] += bool(record_flags(words, channel) & FLAG_PHASE_INVALID)
    before = sum(1 for event in events if event.edge < write_edge - 1)
    if before < accepts or len(events) <= before:
        bench.error(f"{before} events accepted before the write and {len(events) - before} after it, the test plans {accepts} before")
    if 2 * invalid[0] > records[0]:
        bench.error(f"{invalid[0]} of {records[0]} records of events accepted before the write are phase-invalid")
    if invalid[1]:
        bench.error(f"{invalid[1]} of {records[1]} records of events accepted after the write are phase-invalid")
    bench.finish(minimum_fragments=bench.config.links * accepts)


@cocotb.test()
async def health_write_meets_strobe(dut):
    """A LINK_HEALTH write completes in the strobe cycle that closes an errored row of its link."""
    link = 1
    old_weight = 16
    new_weight = 64
    limit = 256
    scenario = Scenario(seed=403, crossings=700, window=(5, 5), delays=[0, 2, 1, 0], out_of_time=0.0)
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    delay = bench.delays[link]
    bench.plan_pulses()

    # the strobe of crossing k closes the interval of k - 1, which holds the row of k - 1 - D
    await idle_apb(bench)
    closing = timing.crossing + LEAD // STROBE_PERIOD + 2
    strobe = strobe_edge_of(bench, closing)
    row = closing - 1 - delay
    bench.links.faults[link].erroring = [(row, row + 1)]
    data = new_weight | (limit << 16)
    transfer = await timed_write(bench, bench.link_address(link, REG_LINK_HEALTH), data, strobe - SETUP_TO_COMPLETION)
    if timing.strobe_cycle != strobe or transfer.edge != strobe:
        bench.error(f"strobe at {timing.strobe_cycle}, write completed at {transfer.edge}, planned strobe {strobe}")

    # the strobe of the completing cycle scores its row with the old weight
    await bench.run_until_crossing(closing + 2)
    await idle_apb(bench)
    clean = timing.crossing - closing
    value = await bench.read(bench.link_address(link, REG_LINK_STATUS))
    expected = max(old_weight - clean, 0)
    seen = value >> 16
    if seen not in range(expected - 2, expected + 2):
        bench.error(f"score {seen} a few crossings after the errored row, the old weight gives {expected} (new weight {new_weight})")
    if model.links[link].score not in range(expected - 2, expected + 2):
        bench.error(f"the model's score is {model.links[link].score}, the test expects {expected}")
    bench.finish(minimum_fragments=0)


@cocotb.test()
async def strobe_lost_while_window_open(dut):
    """A strobe is lost after an accept whose window reaches past it, before its rows are read."""
    scenario = Scenario(seed=405, crossings=900, window=(5, 5), delays=[0, 0, 0, 0], out_of_time=0.0)
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # the accept names its own crossing, so the last two rows of its window are not yet written
    first = bench.plan_from()
    accepted = first + 40
    timing.request(accepted, target=accepted, offset=1, force=True)
    timing.irregular(accepted, period=2 * STROBE_PERIOD, bcid_step=2)
    for crossing in list(range(first, accepted - 20, 6)) + list(range(accepted + 20, first + 200, 6)):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 220)
    await bench.drain()

    both = EV_WINDOW_LOST | EV_STROBE_ERROR
    events = [event for event in model.events if event.queued and event.crossing == accepted]
    if len(events) != 1:
        bench.error(f"{len(events)} events accepted in crossing {accepted}")
    for event in events:
        if event.start + event.window - 1 <= accepted:
            bench.error(f"{event.describe()} has its whole window before the irregular strobe")
        fragments = bench.fragments_of(event)
        if len(fragments) != bench.config.links:
            bench.error(f"{event.describe()}: {len(fragments)} fragments")
        for link, (header, _) in sorted(fragments.items()):
            if header.flags & both != both:
                bench.error(
                    f"link {link} {event.describe()}: window starts before the irregular strobe of crossing "
                    f"{accepted + 1} and is read after it, flags 0x{header.flags:02x}"
                )
    bench.finish(minimum_fragments=bench.config.links * 4)


@cocotb.test()
async def strobe_lost_after_delayed_rows(dut):
    """A strobe is lost after an accept whose window ends one crossing before it, on links of four delays."""
    delays = [0, 2, 1, 3]
    scenario = Scenario(seed=411, crossings=900, window=(5, 5), delays=delays, out_of_time=0.0)
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # a link with delay D writes the rows from R - D on from frames that came after the strobe of R
    first = bench.plan_from()
    accepted = first + 40
    timing.request(accepted, target=accepted - 3, offset=1, force=True)
    timing.irregular(accepted, period=2 * STROBE_PERIOD, bcid_step=2)
    for crossing in list(range(first, accepted - 20, 6)) + list(range(accepted + 20, first + 200, 6)):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 220)
    await bench.drain()

    both = EV_WINDOW_LOST | EV_STROBE_ERROR
    events = [event for event in model.events if event.queued and event.crossing == accepted]
    if len(events) != 1:
        bench.error(f"{len(events)} events accepted in crossing {accepted}")
    for event in events:
        if event.start + event.window != accepted:
            bench.error(f"{event.describe()} does not end one crossing before the irregular strobe")
        fragments = bench.fragments_of(event)
        if len(fragments) != bench.config.links:
            bench.error(f"{event.describe()}: {len(fragments)} fragments")
        for link, (header, _) in sorted(fragments.items()):
            expected = both if delays[link] >= 2 else 0
            if header.flags & both != expected:
                bench.error(
                    f"link {link} (delay {delays[link]}) {event.describe()}: flags 0x{header.flags:02x}, "
                    f"window-lost and strobe-error expected {expected != 0}"
                )
    bench.finish(minimum_fragments=bench.config.links * 4)


@cocotb.test()
async def fast_strobes_during_copy(dut):
    """Strobes one cycle apart start right after an event at the ring's reach has read its first row."""
    scenario = Scenario(seed=407, crossings=1600, window=(5, 5), delays=[0, 0, 0, 0], out_of_time=0.0)
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # window start 510 crossings back, so the first row is read at an age of 509
    accepted = bench.plan_from() + 520
    reach = 508
    timing.request(accepted, target=accepted - reach, offset=1, force=True)
    burst = 10
    for index in range(burst):
        timing.irregular(accepted + 1 + index, period=1)
    for crossing in list(range(accepted - 200, accepted - 20, 6)) + list(range(accepted + 30, accepted + 150, 6)):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(accepted)
    bench.dut._log.info(f"strobe of crossing {accepted} at edge {bench.edge}, {burst} strobes one cycle apart from edge {bench.edge + 7}")
    await bench.run_until_crossing(accepted + 160)
    await bench.drain()

    events = [event for event in model.events if event.queued and event.crossing == accepted]
    if len(events) != 1:
        bench.error(f"{len(events)} events accepted in crossing {accepted}")
    for event in events:
        fragments = bench.fragments_of(event)
        if len(fragments) != bench.config.links:
            bench.error(f"{event.describe()}: {len(fragments)} fragments")
        lost = sum(bool(header.flags & EV_WINDOW_LOST) for header, _ in fragments.values())
        bench.dut._log.info(f"{event.describe()}: start {event.start}, {lost} of {len(fragments)} fragments window-lost")
    bench.finish(minimum_fragments=bench.config.links * 10)


@cocotb.test()
async def older_window_after_join(dut):
    """A link enabled with a new delay joins on one accept, and the next accept names an older crossing."""
    link = 2
    delays = [0, 1, 3, 2]
    scenario = Scenario(
        seed=409,
        crossings=1200,
        window=(5, 5),
        delays=delays,
        links_enabled=[index != link for index in range(SMALLEST.links)],
        extra_writes=[(LINK_BASE + LINK_STRIDE * link + REG_LINK_CTRL, 0x4 | (5 << 8))],
        out_of_time=0.0,
    )
    bench = FragmentBench(dut, scenario)
    await bench.bring_up()
    timing = bench.timing

    first = bench.plan_from()
    for crossing in range(first, first + 100, 6):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 110)

    # one write sets the delay from 5 to 3 and the enable, so S is the first crossing written after it
    while timing.strobe_cycle is None or bench.edge != timing.strobe_cycle + 1:
        await FallingEdge(dut.clk_i)
    await bench.write(bench.link_address(link, REG_LINK_CTRL), 0x5 | (delays[link] << 8))
    write_edge = bench.edge
    since = timing.crossing + 1 - delays[link]

    # the first accept starts after S and includes the link, the second starts four crossings before S
    now = timing.crossing
    for crossing in range(now, now + 40):
        timing.requests.pop(crossing, None)
    joining_target = since + 2 + 8
    older_target = since + 2 - 4
    timing.request(now + 12, target=joining_target, offset=1, force=True)
    timing.request(now + 13, target=older_target, offset=1, force=True)
    for crossing in range(now + 40, now + 200, 6):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(now + 220)
    await bench.drain()

    older = [event for event in bench.model.events if event.queued and event.edge > write_edge and event.crossing == now + 13]
    if len(older) != 1:
        bench.error(f"{len(older)} events accepted in crossing {now + 13}")
    for event in older:
        if event.start - since >= 0:
            bench.error(f"{event.describe()} starts {event.start - since} crossings after S")
        fragments = bench.fragments_of(event)
        live_bits = {header.live >> link & 1 for header, _ in fragments.values()}
        if link in fragments or live_bits != {0}:
            bench.error(
                f"{event.describe()}: window starts {since - event.start} crossings before S = {since}, "
                f"which link {link} never wrote under its new delay, but the link has a fragment "
                f"({link in fragments}) and live bits {sorted(live_bits)}"
            )
    bench.finish(minimum_fragments=bench.config.links * 10)


def run_findings(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_findings",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_amp_min_after_accept():
    run_findings(SMALLEST, "amp_min_after_accept", 401)


def test_health_write_meets_strobe():
    run_findings(SMALLEST, "health_write_meets_strobe", 403)


def test_strobe_lost_while_window_open():
    run_findings(SMALLEST, "strobe_lost_while_window_open", 405)


def test_strobe_lost_after_delayed_rows():
    run_findings(SMALLEST, "strobe_lost_after_delayed_rows", 411)


def test_fast_strobes_during_copy():
    run_findings(SMALLEST, "fast_strobes_during_copy", 407)


def test_older_window_after_join():
    run_findings(SMALLEST, "older_window_after_join", 409)
