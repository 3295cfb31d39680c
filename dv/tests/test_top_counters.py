import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model.rod_model import (
    COUNTER_MASK,
    EV_EVID_JUMP,
    EV_WINDOW_LOST,
    LINK_BASE,
    LINK_STRIDE,
    READ_LAG,
    REG_ACCEPTS,
    REG_ACCEPTS_LOST,
    REG_BUSY_LEVEL,
    REG_BUSY_XINGS,
    REG_COEF_CMD,
    REG_CTRL,
    REG_ERRORS,
    REG_EVENTS,
    REG_EVID_MISMATCH,
    REG_LINK_BUSY,
    REG_LINK_CTRL,
    REG_RAW_DROPPED,
    REG_STAGING,
    REG_STICKY,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    REG_TIMING_ERRORS,
    STROBE_PERIOD,
    BuildConfig,
    Counter,
    Header,
    RodModel,
    staging_from_coef,
)
from tb.apb_driver import ApbTransfer
from tb.bench import Bench, Scenario
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
COMPACT = BuildConfig(links=16, channels=6, max_window=9, sample_width=10, pipelines=1)

# cycles by which a counter or sticky bit may trail the ports, the slack that the model gives reads
LAG = READ_LAG

# edges between planning a timed transfer and its setup cycle
LEAD = 48

GLOBAL_COUNTERS = (
    ("ACCEPTS", REG_ACCEPTS),
    ("ACCEPTS_LOST", REG_ACCEPTS_LOST),
    ("EVID_MISMATCH", REG_EVID_MISMATCH),
    ("TIMING_ERRORS", REG_TIMING_ERRORS),
)
LINK_COUNTERS = (("EVENTS", REG_EVENTS), ("ERRORS", REG_ERRORS), ("RAW_DROPPED", REG_RAW_DROPPED))

CTRL_ENABLE = 0x1
CTRL_CLEAR = 0x2
STICKY_EVID_JUMP = 0x4
CHANNEL_RAW_DROPPED = 1 << 7

# raw sent and raw dropped flags of both records in a word, which follow each link's own credit
RAW_FLAGS = (0xC << 8) | (0xC << 72)


def link_register(link: int, offset: int) -> int:
    return LINK_BASE + LINK_STRIDE * link + offset


def subsets(mask: int) -> list:
    return [bits for bits in range(mask + 1) if bits & ~mask == 0]


class LaggedCounter(Counter):
    """Counter whose value after a clear may still hold increments from just before it, or lack those just after it."""

    def __init__(self):
        super().__init__()
        self.cleared = None
        self.early = 0
        self.late = 0

    def value_at(self, edge: int) -> int:
        for changed, value in reversed(self.history):
            if changed <= edge:
                return value
        return self.history[0][1]

    def add(self, edge: int, amount: int = 1):
        super().add(edge, amount)
        if self.cleared is not None and edge - self.cleared <= LAG:
            self.late += amount

    def clear(self, edge: int, in_flight: int = 0):
        self.early = ((self.value - self.value_at(edge - LAG)) & COUNTER_MASK) + in_flight
        self.late = 0
        self.cleared = edge
        self.set(edge, 0)

    def values_since(self, edge: int) -> set:
        values = super().values_since(edge)
        return {(value + shift) & COUNTER_MASK for value in values for shift in range(-self.late, self.early + 1)}


class MeetModel(RodModel):
    """Reference model that lets an increment or sticky set near a clear land on either side of it.

    The specification fixes the outcome when a clear and an increment meet in one cycle, but not the
    cycle in which an input at the ports reaches a counter or sticky bit, so increments and sets within
    LAG cycles of a clear may fall before or after it. Fragments still in flight at a clear may have
    been counted before it, because EVENTS and RAW_DROPPED count in the output buffer and the model
    counts at the port.
    """

    def reset_state(self):
        super().reset_state()
        self.accepts = LaggedCounter()
        self.accepts_lost = LaggedCounter()
        self.evid_mismatch = LaggedCounter()
        self.timing_errors = LaggedCounter()
        for link in self.links:
            link.events = LaggedCounter()
            link.errors = LaggedCounter()
            link.raw_dropped = LaggedCounter()
        self.sticky_sets = []
        self.sticky_unsure = 0
        self.last_w1c = None

    def note_sticky(self, bits: int):
        self.sticky_sets.append((self.edge, bits))
        del self.sticky_sets[:-64]
        if self.last_w1c is not None and self.edge - self.last_w1c[0] <= LAG:
            self.sticky_unsure |= bits & self.last_w1c[1]

    def on_strobe(self, bcid: int, evid: int):
        before = self.timing_errors.value
        super().on_strobe(bcid, evid)
        if self.timing_errors.value != before:
            self.note_sticky(0x1)

    def on_accept(self, bcid: int, evid: int):
        before = self.evid_mismatch.value
        super().on_accept(bcid, evid)
        if self.evid_mismatch.value != before:
            self.note_sticky(STICKY_EVID_JUMP)

    def record_drop(self):
        super().record_drop()
        self.note_sticky(0x2)

    def write(self, address: int, data: int):
        if self.address_map(address) == ("w1c", None, REG_STICKY):
            recent = 0
            for edge, bits in self.sticky_sets:
                if self.edge - edge <= LAG:
                    recent |= bits
            self.sticky_unsure = (self.sticky_unsure & ~data) | (recent & data)
            self.last_w1c = (self.edge, data & 0x7)
        super().write(address, data)

    def clear_counters(self):
        edge = self.edge
        for counter in (self.accepts, self.accepts_lost, self.evid_mismatch, self.timing_errors):
            counter.clear(edge)
        for link in self.links:
            in_flight = len(self.pending[link.index])
            link.events.clear(edge, in_flight)
            link.errors.clear(edge)
            link.raw_dropped.clear(edge, in_flight * self.config.channels)

    def predict_read(self, address: int):
        expectation = super().predict_read(address)
        if expectation is None or not self.sticky_unsure or self.address_map(address) != ("w1c", None, REG_STICKY):
            return expectation
        values, mask = expectation
        unsure = self.sticky_unsure
        return {(value & ~unsure) | bits for value in values for bits in subsets(unsure)}, mask


class Fragments:
    """Every fragment that the DAQ monitor takes, by event and link, passed on to the model."""

    def __init__(self, bench: Bench):
        self.bench = bench
        self.by_event = {}
        self.count = [0] * bench.config.links
        self.raw_dropped = [0] * bench.config.links
        bench.daq.on_fragment = self.take

    def take(self, words, edge):
        header = Header.unpack(words[0])
        self.by_event.setdefault((header.evid, header.bcid), {})[header.link] = (header, list(words))
        if header.link < len(self.count):
            self.count[header.link] += 1
            for word in words[1 : self.bench.config.fragment_words]:
                for half in (word, word >> 64):
                    self.raw_dropped[header.link] += bool((half >> 4) & CHANNEL_RAW_DROPPED)
        self.bench.on_fragment(words, edge)

    def restart(self):
        self.count = [0] * len(self.count)
        self.raw_dropped = [0] * len(self.raw_dropped)

    def of_accept(self, bench: Bench, evid: int, target: int) -> dict:
        return self.by_event.get((evid, bench.timing.bcid_of(target)), {})


class BusyCrossings:
    """Bounds on each link's BUSY_XINGS from link_busy_o and the strobes at the ports.

    The specification counts crossings with per-link busy high, without saying whether busy is
    sampled once a crossing or judged over the interval. An episode of busy that contains m strobes
    therefore counts m - 2 to m + 2 crossings, and one cut by a clear, a reset or a read m - 4 to m + 4.
    """

    SLACK = 2
    CUT_SLACK = 4

    def __init__(self, bench: Bench):
        self.bench = bench
        links = bench.config.links
        self.strobes = 0
        self.low = [0] * links
        self.high = [0] * links
        self.start = [None] * links
        self.cut = [False] * links
        self.fresh = True
        cocotb.start_soon(self.watch())

    def restart(self):
        for link in range(len(self.low)):
            self.low[link] = self.high[link] = 0
            if self.start[link] is not None:
                self.start[link] = self.strobes
                self.cut[link] = True

    def close(self, link: int):
        strobes = self.strobes - self.start[link]
        slack = self.CUT_SLACK if self.cut[link] else self.SLACK
        self.low[link] += max(0, strobes - slack)
        self.high[link] += strobes + slack
        self.start[link] = None
        self.cut[link] = False

    def bounds(self, link: int) -> tuple[int, int]:
        low, high = self.low[link], self.high[link]
        if self.start[link] is not None:
            strobes = self.strobes - self.start[link]
            low += max(0, strobes - self.CUT_SLACK)
            high += strobes + self.CUT_SLACK
        return low, high

    async def watch(self):
        bench = self.bench
        dut = bench.dut
        links = bench.config.links
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if bench.in_reset:
                self.low = [0] * links
                self.high = [0] * links
                self.start = [None] * links
                self.cut = [False] * links
                self.fresh = True
                continue
            busy = int(dut.link_busy_o.value)
            for link in range(links):
                high = busy >> link & 1
                if high and self.start[link] is None:
                    self.start[link] = self.strobes
                    self.cut[link] = self.fresh
                elif not high and self.start[link] is not None:
                    self.close(link)
            self.fresh = False
            self.strobes += int(dut.strobe_i.value)


def set_thresholds(bench: Bench, threshold: int, links):
    for bank in (0, 1):
        for (link, _), coef in bench.coefs[bank].items():
            if link in links:
                coef.threshold = threshold


async def settle(bench: Bench):
    """Wait for the next falling edge and for the testbench's work at it."""
    await FallingEdge(bench.dut.clk_i)
    await Timer(1, unit="ns")


async def idle_apb(bench: Bench):
    await settle(bench)
    while bench.apb.busy:
        await settle(bench)


async def quiet(bench: Bench, crossings: int = 4):
    """Wait until every fragment has left, and then for a few crossings more."""
    await bench.drain()
    await bench.run_until_crossing(bench.timing.crossing + crossings)


def plan_accept_at(bench: Bench, edge: int, back: int | None = None, evid: int | None = None) -> tuple[int, int]:
    """Request an accept that the timing driver issues at the given edge; returns its crossing and the crossing it names."""
    timing = bench.timing
    distance = edge - timing.strobe_cycle
    crossing = timing.crossing + distance // STROBE_PERIOD
    target = crossing - (bench.scenario.latency if back is None else back)
    timing.request(crossing, target=target, offset=distance % STROBE_PERIOD, evid=evid, force=True)
    return crossing, target


class Meeting:
    """An APB transfer whose setup cycle is placed a chosen number of cycles from an accept."""

    def __init__(self, shift: int, setup: int, transfer: ApbTransfer, accept: int | None, evid: int, target: int):
        self.shift = shift
        self.setup = setup
        self.done = transfer.edge
        self.read_data = transfer.read_data
        self.accept = accept
        self.evid = evid
        self.target = target

    @property
    def after(self) -> bool:
        return self.accept > self.done

    def describe(self) -> str:
        return f"accept at edge {self.accept}, transfer set up at {self.setup} and completed at {self.done}"


async def meet(bench: Bench, address: int, data: int | None, shift: int, back: int | None = None, jump: bool = False) -> Meeting:
    """Write a register, or read it when data is None, with an accept issued shift cycles from the setup cycle."""
    timing = bench.timing
    await idle_apb(bench)
    setup = bench.edge + LEAD
    evid = (timing.next_evid + 0x1000) & 0xFFFFFF if jump else timing.next_evid
    crossing, target = plan_accept_at(bench, setup + shift, back=back, evid=evid if jump else None)
    while bench.edge < setup - 1:
        await settle(bench)
    if bench.apb.busy:
        bench.error(f"APB busy at edge {bench.edge}, the timed transfer cannot start at {setup}")
    transfer = ApbTransfer(True, address, data, 0xF) if data is not None else ApbTransfer(False, address)
    bench.apb.queue.append(transfer)
    await settle(bench)
    if bench.apb.current is not transfer or bench.edge != setup:
        bench.error(f"the timed transfer was not set up at edge {setup}")
    await transfer.done.wait()
    await bench.run_until_crossing(crossing + 1)
    issued = [(cycle, issued_evid) for cycle, request, issued_evid in timing.issued if request.crossing == crossing]
    accept = issued[0][0] if issued else None
    if accept != setup + shift or not issued or issued[0][1] != evid:
        bench.error(f"the accept planned for edge {setup + shift} with evid 0x{evid:06x} was issued as {issued}")
    if transfer.error:
        bench.error(f"transfer to 0x{address:03x} set up at {setup} answered PSLVERR")
    return Meeting(shift, setup, transfer, accept, evid, target)


def judge_step(bench: Bench, name: str, results: list, early: int = 0) -> str:
    """Values ordered by the accept's position must be 0 or 1 and change once, from early to the other."""
    results = sorted(results, key=lambda item: item[0].shift)
    values = [value for _, value in results]
    if any(value not in (0, 1) for value in values):
        bench.error(f"{name}: values {values}, each must be 0 or 1")
    if values and (values[0] != early or values[-1] == early):
        bench.error(f"{name}: values {values}, the farthest accepts before and after the transfer must give {early} and {1 - early}")
    if any(later != earlier and later == early for earlier, later in zip(values, values[1:])):
        bench.error(f"{name}: values {values} change back as the accept moves later")
    changed = [meeting for meeting, value in results if value != early]
    if not changed:
        return f"{name}: never changed"
    first = changed[0]
    return f"{name}: changed from {early} with the accept {first.accept - first.setup:+d} from setup, {first.accept - first.done:+d} from completion"


async def read_counter(bench: Bench, address: int) -> tuple[int, int]:
    """Read through the testbench, which checks the value against the model; returns the value and the completing edge."""
    transfer = ApbTransfer(False, address)
    bench.apb.queue.append(transfer)
    await transfer.done.wait()
    if transfer.error:
        bench.error(f"read of 0x{address:03x} answered PSLVERR")
    return transfer.read_data, transfer.edge


async def check_counters(bench: Bench, fragments: Fragments, busy: BusyCrossings, accepts: int, jumps: int, strobes: int, what: str):
    """Every counter after the block is drained: the model's value, and the count taken from the stimulus and the DAQ."""
    model = bench.model
    config = bench.config
    values = {}
    for name, address in GLOBAL_COUNTERS:
        values[name], _ = await read_counter(bench, address)
        counter = {
            "ACCEPTS": model.accepts,
            "ACCEPTS_LOST": model.accepts_lost,
            "EVID_MISMATCH": model.evid_mismatch,
            "TIMING_ERRORS": model.timing_errors,
        }[name]
        if values[name] not in counter.values_since(model.edge):
            bench.error(f"{what}: {name} is {values[name]}, the model counted {counter.value}")
    if values["ACCEPTS"] + values["ACCEPTS_LOST"] != accepts:
        bench.error(f"{what}: ACCEPTS {values['ACCEPTS']} and ACCEPTS_LOST {values['ACCEPTS_LOST']} for {accepts} accepts while enabled")
    if values["EVID_MISMATCH"] != jumps:
        bench.error(f"{what}: EVID_MISMATCH is {values['EVID_MISMATCH']} for {jumps} queued accepts with a new event ID")
    if values["TIMING_ERRORS"] != strobes:
        bench.error(f"{what}: TIMING_ERRORS is {values['TIMING_ERRORS']} for {strobes} irregular strobes")

    per_link = {name: [] for name, _ in LINK_COUNTERS}
    per_link["BUSY_XINGS"] = []
    for link in range(config.links):
        state = model.links[link]
        for name, offset in LINK_COUNTERS:
            value, _ = await read_counter(bench, link_register(link, offset))
            per_link[name].append(value)
            counter = {"EVENTS": state.events, "ERRORS": state.errors, "RAW_DROPPED": state.raw_dropped}[name]
            if value not in counter.values_since(model.edge):
                bench.error(f"{what}: {name} of link {link} is {value}, the model counted {counter.value}")
        if per_link["EVENTS"][-1] != fragments.count[link]:
            bench.error(f"{what}: EVENTS of link {link} is {per_link['EVENTS'][-1]}, the DAQ took {fragments.count[link]} fragments")
        if per_link["RAW_DROPPED"][-1] != fragments.raw_dropped[link]:
            bench.error(f"{what}: RAW_DROPPED of link {link} is {per_link['RAW_DROPPED'][-1]}, its records flag {fragments.raw_dropped[link]}")
        value, _ = await read_counter(bench, link_register(link, REG_BUSY_XINGS))
        per_link["BUSY_XINGS"].append(value)
        low, high = busy.bounds(link)
        if not low <= value <= high:
            bench.error(f"{what}: BUSY_XINGS of link {link} is {value}, link_busy_o was high for {low} to {high} crossings")
    bench.dut._log.info(f"{what}: {values}, per link {per_link}")
    return values, per_link


@cocotb.test()
async def counters_after_errors(dut):
    """Every counter after traffic with link errors, lost accepts, event ID jumps and an irregular strobe, then a clear."""
    scenario = Scenario(seed=101, crossings=3200, honor_busy=False, ready_probability=0.7, raw_rate=1, raw_burst=160)
    bench = Bench(dut, scenario)
    bench.model = MeetModel(bench.config)
    fragments = Fragments(bench)
    busy = BusyCrossings(bench)
    bench.build_coefficients()
    hot_links = (0, 1)
    set_thresholds(bench, -32768, hot_links)
    await bench.bring_up()
    config = bench.config
    timing = bench.timing
    rng = bench.rng
    faulty = {2: LinkFaults(frame_error=0.05), 5: LinkFaults(bcid_slip=0.05), 9: LinkFaults(drop=0.03), 12: LinkFaults(double=0.05)}

    # errors, a queue overrun under a stalled DAQ, event ID jumps and one irregular strobe
    first = bench.plan_from()
    for link, faults in faulty.items():
        bench.links.faults[link] = faults
    bench.links.faults[14] = LinkFaults(erroring=[(first + 100, first + 130)])
    jump_crossings = [first + 200, first + 600, first + 700, first + 800]
    for crossing in jump_crossings:
        timing.request(crossing, evid=rng.randrange(1 << 24))
    for index in range(40):
        timing.request(first + 300 + index)
    timing.irregular(first + 500, period=12)
    timing.plan_poisson(1.0, first, first + 900)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 298)
    bench.daq.hold(bench.edge, bench.edge + 150 * STROBE_PERIOD)
    await bench.run_until_crossing(first + 920)
    for link in faulty:
        bench.links.faults[link] = LinkFaults()
    await quiet(bench, 8)

    values, per_link = await check_counters(bench, fragments, busy, len(timing.issued), len(jump_crossings), 1, "after errors")
    if not values["ACCEPTS_LOST"]:
        bench.error("no accept was lost, so ACCEPTS_LOST was not exercised")
    for link in faulty:
        if not per_link["ERRORS"][link]:
            bench.error(f"link {link} counted no errored crossings")
    for link in hot_links:
        if not per_link["RAW_DROPPED"][link]:
            bench.error(f"link {link} dropped no raw data although its credit is small")
    if not any(busy.bounds(link)[0] for link in range(config.links)):
        bench.error("no link was busy for long enough to exercise BUSY_XINGS")

    # clear, with the enable kept
    await idle_apb(bench)
    await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR)
    busy.restart()
    fragments.restart()
    issued_before = len(timing.issued)
    values, per_link = await check_counters(bench, fragments, busy, 0, 0, 0, "after the clear")
    left = [name for name, value in values.items() if value]
    left += [f"{name}[{link}]" for name, counts in per_link.items() for link, value in enumerate(counts) if value]
    if left:
        bench.error(f"counters not zero after the clear: {left}")

    # counting resumes from zero
    first = bench.plan_from(margin=2)
    bench.links.faults[2] = LinkFaults(frame_error=0.1)
    bench.links.faults[9] = LinkFaults(drop=0.05)
    timing.request(first + 50, evid=rng.randrange(1 << 24))
    timing.plan_poisson(0.8, first, first + 400)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 100)
    bench.daq.hold(bench.edge, bench.edge + 60 * STROBE_PERIOD)
    await bench.run_until_crossing(first + 420)
    bench.links.faults[2] = LinkFaults()
    bench.links.faults[9] = LinkFaults()
    await quiet(bench, 8)
    await check_counters(bench, fragments, busy, len(timing.issued) - issued_before, 1, 0, "after the clear and more traffic")

    # with a link busy level of zero every link is busy in every crossing
    await bench.write(REG_BUSY_LEVEL, 0x0C00)
    await bench.run_until_crossing(timing.crossing + 2)
    await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR)
    busy.restart()
    await bench.run_until_crossing(timing.crossing + 60)
    link_busy = await bench.read(REG_LINK_BUSY)
    if link_busy != (1 << config.links) - 1:
        bench.error(f"LINK_BUSY is 0x{link_busy:04x} with a link busy level of zero")
    for link in range(config.links):
        value, _ = await read_counter(bench, link_register(link, REG_BUSY_XINGS))
        low, high = busy.bounds(link)
        if not low <= value <= high or low < 50:
            bench.error(f"BUSY_XINGS of link {link} is {value} with busy always high, expected {low} to {high}")
    await bench.write(REG_BUSY_LEVEL, 0x0C0A)
    await bench.check_registers()
    bench.finish(minimum_fragments=config.links * 40)


@cocotb.test()
async def reads_meet_increments(dut):
    """Counters read back to back while they increment: no read goes back, none skips, and no increment is lost."""
    scenario = Scenario(seed=103, crossings=2600, ready_probability=0.8)
    bench = Bench(dut, scenario)
    bench.model = MeetModel(bench.config)
    busy = BusyCrossings(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    config = bench.config

    # link 3 errors in every crossing, so its ERRORS steps once every eight cycles
    first = bench.plan_from()
    erring = 3
    watched = 6
    errored = 900
    bench.links.faults[erring] = LinkFaults(erroring=[(first, first + errored)])
    timing.plan_poisson(2.5, first, first + 800)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 20)

    # reads three cycles apart sample every phase of the crossing in turn, each series with the
    # fewest cycles between two of its increments
    series = [
        ("ACCEPTS", REG_ACCEPTS, STROBE_PERIOD),
        ("ERRORS", link_register(erring, REG_ERRORS), STROBE_PERIOD),
        ("EVENTS", link_register(watched, REG_EVENTS), 1),
        ("BUSY_XINGS", link_register(watched, REG_BUSY_XINGS), STROBE_PERIOD),
    ]
    last = {}
    reads = 0
    while timing.crossing < first + 780:
        for name, address, spacing in series:
            for _ in range(60):
                value, edge = await read_counter(bench, address)
                reads += 1
                previous = last.get(name)
                if previous is not None and not 0 <= value - previous[0] <= 1 + (edge - previous[1]) // spacing:
                    bench.error(f"{name} read {value} at edge {edge} after {previous[0]} at edge {previous[1]}")
                last[name] = (value, edge)
                if name == "EVENTS":
                    counter = model.links[watched].events
                    low = min(counter.values_since(edge - LAG))
                    high = counter.value + len(model.pending[watched])
                    if not low <= value <= high:
                        bench.error(f"EVENTS of link {watched} read {value} at edge {edge}, the DAQ had taken {low} and {high - counter.value} were on the way")
                if name == "BUSY_XINGS":
                    low, high = busy.bounds(watched)
                    if not low <= value <= high:
                        bench.error(f"BUSY_XINGS of link {watched} read {value} at edge {edge}, expected {low} to {high}")
    await bench.run_until_crossing(first + errored + 20)
    await quiet(bench, 8)

    # the final values, after every increment has landed
    errors, _ = await read_counter(bench, link_register(erring, REG_ERRORS))
    accepts, _ = await read_counter(bench, REG_ACCEPTS)
    events, _ = await read_counter(bench, link_register(watched, REG_EVENTS))
    if errors != model.links[erring].errors.value or errors != errored:
        bench.error(f"ERRORS of link {erring} is {errors}, the model counted {model.links[erring].errors.value}, the link sent {errored} errored frames")
    if accepts != len(timing.issued) or events != model.links[watched].events.value:
        bench.error(f"ACCEPTS {accepts} for {len(timing.issued)} accepts, EVENTS {events} for {model.links[watched].events.value} fragments")

    # with a link busy level of zero, BUSY_XINGS steps in every crossing
    await bench.write(REG_BUSY_LEVEL, 0x0C00)
    previous = None
    for _ in range(300):
        value, edge = await read_counter(bench, link_register(watched, REG_BUSY_XINGS))
        reads += 1
        if previous is not None and not 0 <= value - previous[0] <= 1:
            bench.error(f"BUSY_XINGS read {value} at edge {edge} after {previous[0]} at edge {previous[1]}")
        low, high = busy.bounds(watched)
        if not low <= value <= high:
            bench.error(f"BUSY_XINGS of link {watched} read {value} at edge {edge}, expected {low} to {high}")
        previous = (value, edge)
    await bench.write(REG_BUSY_LEVEL, 0x0C0A)
    dut._log.info(f"{reads} counter reads, {errors} errored crossings, {accepts} accepts, {events} fragments of link {watched}")
    await bench.check_registers()
    bench.finish(minimum_fragments=config.links * 20)


@cocotb.test()
async def clear_meets_increment(dut):
    """A counter clear with an accept placed from 40 cycles before it to 40 after: each counter ends at 0 or 1, in one step."""
    scenario = Scenario(seed=107, crossings=1600, latency=24, window=(7, 9))
    bench = Bench(dut, scenario)
    bench.model = MeetModel(bench.config)
    fragments = Fragments(bench)
    await bench.bring_up()
    config = bench.config
    await bench.run_until_crossing(bench.plan_from())

    accepts = []
    mismatches = []
    for shift in [-40, -24] + list(range(-8, 9)) + [24, 40]:
        # earlier accepts leave every counter above one
        for _ in range(2):
            await idle_apb(bench)
            plan_accept_at(bench, bench.edge + 20, evid=(bench.timing.next_evid + 7) & 0xFFFFFF)
            await bench.run_until_crossing(bench.timing.crossing + 6)
        await quiet(bench)

        meeting = await meet(bench, REG_CTRL, CTRL_ENABLE | CTRL_CLEAR, shift, jump=True)
        await quiet(bench)
        value, _ = await read_counter(bench, REG_ACCEPTS)
        accepts.append((meeting, value))
        value, _ = await read_counter(bench, REG_EVID_MISMATCH)
        mismatches.append((meeting, value))

        # the fragments complete long after the clear
        present = fragments.of_accept(bench, meeting.evid, meeting.target)
        if len(present) != config.links:
            bench.error(f"{meeting.describe()}: {len(present)} fragments")
        for link in range(config.links):
            value, _ = await read_counter(bench, link_register(link, REG_EVENTS))
            if value != 1:
                bench.error(f"{meeting.describe()}: EVENTS of link {link} is {value}, one fragment completed after the clear")

    dut._log.info(judge_step(bench, "ACCEPTS after a clear", accepts))
    dut._log.info(judge_step(bench, "EVID_MISMATCH after a clear", mismatches))

    # a read with the accept around it returns the count with the accept or without it
    seen = []
    for shift in [-40, -24] + list(range(-8, 9)) + [24, 40]:
        await quiet(bench)
        before, _ = await read_counter(bench, REG_ACCEPTS)
        meeting = await meet(bench, REG_ACCEPTS, None, shift)
        seen.append((meeting, (meeting.read_data - before) & COUNTER_MASK))
    await quiet(bench)
    dut._log.info(judge_step(bench, "ACCEPTS read with an accept", seen, early=1))
    bench.finish(minimum_fragments=config.links * 60)


async def swap_meetings(bench: Bench, fragments: Fragments, shifts) -> list:
    """Arm the swap at the event ID of an accept placed around the SWAP_CTRL write."""
    timing = bench.timing
    positions = []
    for shift in shifts:
        await bench.run_until_crossing(timing.crossing + 2)
        await idle_apb(bench)
        bank = bench.model.active_bank
        evid = timing.next_evid
        await bench.write(REG_SWAP_EVID, evid)
        meeting = await meet(bench, REG_SWAP_CTRL, 1, shift)
        follow = timing.crossing + 6
        timing.request(follow, force=True)
        await bench.run_until_crossing(follow + 1)
        follow_evid = timing.issued[-1][2]
        follow_target = timing.issued[-1][1].target
        await quiet(bench)

        expected = bank ^ meeting.after
        banks = {header.bank for header, _ in fragments.of_accept(bench, meeting.evid, meeting.target).values()}
        if banks != {expected}:
            bench.error(f"SWAP_CTRL, {meeting.describe()}: the accept took banks {sorted(banks)}, the bank before the write was {bank}")
        following = {header.bank for header, _ in fragments.of_accept(bench, follow_evid, follow_target).values()}
        if following != {bank ^ 1}:
            bench.error(f"SWAP_CTRL, {meeting.describe()}: the next accept took banks {sorted(following)}, expected {bank ^ 1}")
        armed = await bench.read(REG_SWAP_CTRL)
        if armed & 1:
            bench.error(f"SWAP_CTRL, {meeting.describe()}: still armed after the swap")
        positions.append((meeting.accept - meeting.done, banks != {bank}))
    return positions


async def link_meetings(bench: Bench, fragments: Fragments, link: int, shifts) -> list:
    """Disable and enable a link with an accept placed around each LINK_CTRL write."""
    timing = bench.timing
    delay = bench.delays[link]
    address = link_register(link, REG_LINK_CTRL)
    positions = []
    for shift in shifts:
        # disable: an accept that sees the old state still gets the link's fragment
        await bench.run_until_crossing(timing.crossing + bench.scenario.latency + 12)
        meeting = await meet(bench, address, 0x4 | (delay << 8), shift)
        await quiet(bench)
        present = fragments.of_accept(bench, meeting.evid, meeting.target)
        sent = link in present
        marked = {header.live >> link & 1 for header, _ in present.values()}
        if sent == meeting.after or marked != {int(not meeting.after)}:
            bench.error(f"LINK_CTRL disable, {meeting.describe()}: fragment of link {link} {sent}, live bits {sorted(marked)}")
        positions.append(("disable", meeting.accept - meeting.done, sent))

        # enable, with the window of the accept's own crossing after the clean-since crossing
        meeting = await meet(bench, address, 0x5 | (delay << 8), shift, back=0)
        await quiet(bench)
        present = fragments.of_accept(bench, meeting.evid, meeting.target)
        sent = link in present
        marked = {header.live >> link & 1 for header, _ in present.values()}
        if sent != meeting.after or marked != {int(meeting.after)}:
            bench.error(f"LINK_CTRL enable, {meeting.describe()}: fragment of link {link} {sent}, live bits {sorted(marked)}")
        positions.append(("enable", meeting.accept - meeting.done, sent))
    return positions


@cocotb.test()
async def writes_meet_accepts(dut):
    """SWAP_CTRL, LINK_CTRL and STICKY writes with an accept in every cycle from before the setup cycle to after completion."""
    delays = [index % 4 for index in range(COMPACT.links)]
    link = 5
    delays[link] = 6
    scenario = Scenario(seed=109, crossings=4000, latency=24, window=(7, 9), delays=delays)
    bench = Bench(dut, scenario)
    bench.model = MeetModel(bench.config)
    fragments = Fragments(bench)
    await bench.bring_up()
    await bench.run_until_crossing(bench.plan_from())
    shifts = [-12] + list(range(-2, 5)) + [12]

    swaps = await swap_meetings(bench, fragments, shifts)
    dut._log.info(f"SWAP_CTRL, accept from completion and whether it took the other bank: {swaps}")
    links = await link_meetings(bench, fragments, link, shifts)
    dut._log.info(f"LINK_CTRL, accept from completion and whether link {link} sent a fragment: {links}")

    # sticky event ID jump: cleared when the jump comes well before the write, set when it comes after
    results = []
    for shift in [-40, -24] + list(range(-8, 9)) + [24, 40]:
        meeting = await meet(bench, REG_STICKY, STICKY_EVID_JUMP, shift, jump=True)
        await quiet(bench)
        value, _ = await read_counter(bench, REG_STICKY)
        results.append((meeting, value >> 2 & 1))
    dut._log.info(judge_step(bench, "STICKY event ID jump", results))
    bench.finish(minimum_fragments=bench.config.links * 40)


@cocotb.test()
async def strobe_meets_accept(dut):
    """Accepts in the strobe's cycle naming the crossing that it opens, and two accepts in a row naming one crossing."""
    scenario = Scenario(seed=113, crossings=1800, latency=24, window=(7, 9), ready_probability=0.9)
    bench = Bench(dut, scenario)
    bench.model = MeetModel(bench.config)
    fragments = Fragments(bench)
    await bench.bring_up()
    config = bench.config
    timing = bench.timing
    rng = bench.rng

    # an accept in the crossing before moves the announced event ID, so a comparison with the
    # strobe before the accept's own would flag a jump
    crossing = bench.plan_from()
    at_strobe = []
    for index in range(15):
        timing.request(crossing, offset=rng.randrange(1, 8))
        timing.request(crossing + 1, target=crossing + 1 - index % 3, offset=0)
        at_strobe.append((crossing + 1, crossing + 1 - index % 3))
        crossing += 24
    twins = []
    for index in range(10):
        target = crossing - scenario.latency
        timing.request(crossing, target=target, offset=rng.randrange(8))
        timing.request(crossing + 1, target=target, offset=rng.randrange(8))
        twins.append((crossing, crossing + 1))
        crossing += 24
    bench.plan_pulses()
    await bench.run_until_crossing(crossing + 4)
    await quiet(bench)

    issued = {request.crossing: (cycle, request, evid) for cycle, request, evid in timing.issued}
    for accepted, target in at_strobe:
        _, _, evid = issued[accepted]
        present = fragments.of_accept(bench, evid, target)
        if len(present) != config.links:
            bench.error(f"accept at the strobe of crossing {accepted} naming crossing {target}: {len(present)} fragments")
        for header, _ in present.values():
            if header.flags & (EV_EVID_JUMP | EV_WINDOW_LOST):
                bench.error(f"link {header.link} accept at the strobe of crossing {accepted}: flags 0x{header.flags:02x}")
    for pair in twins:
        found = [fragments.of_accept(bench, issued[accepted][2], issued[accepted][1].target) for accepted in pair]
        if any(len(present) != config.links for present in found):
            bench.error(f"accepts of crossings {pair} naming one crossing: {[len(present) for present in found]} fragments")
            continue
        for link in range(config.links):
            (first_header, first_words), (second_header, second_words) = found[0][link], found[1][link]
            first_records = [word & ~RAW_FLAGS for word in first_words[1 : config.fragment_words]]
            second_records = [word & ~RAW_FLAGS for word in second_words[1 : config.fragment_words]]
            if first_records != second_records or first_header.evid == second_header.evid:
                bench.error(f"link {link} accepts of crossings {pair} naming one crossing differ in their records or share an event ID")
    bench.finish(minimum_fragments=config.links * 50)


async def load_through_reset(bench: Bench, into: int, edges: int) -> None:
    """A load from the idle bank 1, with reset asserted the given number of cycles after the load's setup cycle."""
    link, channel = 3, 2
    expected = staging_from_coef(bench.coefs[1][(link, channel)])
    for index in range(len(expected)):
        await bench.write(REG_STAGING + 4 * index, 0xA5A5A5A5 ^ index)
    await idle_apb(bench)
    setup = bench.edge + 1
    transfer = ApbTransfer(True, REG_COEF_CMD, 2 | (1 << 4) | (link << 8) | (channel << 12), 0xF)
    bench.apb.queue.append(transfer)
    while bench.edge < setup + into - 1:
        await settle(bench)
    if transfer.done.is_set():
        bench.error(f"the load completed at edge {transfer.edge}, before the reset planned for edge {setup + into}")
    bench.assert_reset(edges)
    await transfer.done.wait()
    if transfer.error or bench.release_edge is None or transfer.edge <= bench.release_edge:
        bench.error(f"load held through reset: PSLVERR {int(transfer.error)}, completed at edge {transfer.edge}, reset released at {bench.release_edge}")
    for index, word in enumerate(expected):
        value = await bench.read(REG_STAGING + 4 * index)
        if value != word:
            bench.error(f"load held through reset: staging word {index} is 0x{value:08x}, bank 1 holds 0x{word:08x}")


@cocotb.test()
async def resets_in_traffic(dut):
    """Resets of one cycle and longer at random points of traffic, three of them during a coefficient load, each followed by a reload."""
    scenario = Scenario(seed=127, crossings=6000, latency=40, ready_probability=0.7)
    bench = Bench(dut, scenario)
    await bench.bring_up()
    timing = bench.timing
    rng = random.Random(127)

    # an undisturbed load shows how long a load holds PREADY
    await idle_apb(bench)
    setup = bench.edge + 1
    transfer = ApbTransfer(True, REG_COEF_CMD, 2 | (1 << 4) | (3 << 8) | (2 << 12), 0xF)
    bench.apb.queue.append(transfer)
    await transfer.done.wait()
    span = transfer.edge - setup
    dut._log.info(f"a load completes {span} cycles after its setup cycle")

    plan = [(1, None), (rng.randrange(2, 12), 1), (1, None), (rng.randrange(2, 40), max(1, span // 2)), (1, span - 1)]
    for round_index, (edges, into) in enumerate(plan):
        first = bench.plan_from()
        length = rng.randrange(300, 500)
        timing.plan_poisson(2.0, first, first + length)
        bench.plan_pulses()
        await bench.run_until_crossing(first + rng.randrange(250, length))
        await bench.wait_edges(rng.randrange(8))
        before = bench.model.fragments_seen
        if before < bench.config.links * 4:
            bench.error(f"only {before} fragments arrived before reset {round_index}")
        if into is None:
            await settle(bench)
            bench.assert_reset(edges)
            await bench.wait_until(lambda: not bench.in_reset, 200, "the end of reset")
        else:
            await load_through_reset(bench, into, edges)
        dut._log.info(f"reset {round_index}: {edges} cycles at edge {bench.edge}, load {into}, {before} fragments before")
        await bench.check_registers()
        await bench.configure()
    first = bench.plan_from()
    timing.plan_poisson(2.0, first, first + 600)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 620)
    await quiet(bench)
    await bench.check_registers()
    bench.finish(minimum_fragments=bench.config.links * 10)


@cocotb.test()
async def swap_seven_to_nine(dut):
    """A swap from W = 7 to W = 9 and back at 1.5 MHz with every link live, each fragment's bank and W checked by event ID."""
    scenario = Scenario(seed=131, crossings=3400, window=(7, 9), ready_probability=0.8)
    bench = Bench(dut, scenario)
    fragments = Fragments(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(1.5, first, first + 2600)
    bench.plan_pulses()
    named = []
    for at, bank in ((first + 300, 1), (first + 1500, 0)):
        await bench.run_until_crossing(at)
        evid = (timing.next_evid + 5) & 0xFFFFFF
        await bench.write(REG_SWAP_EVID, evid)
        await bench.write(REG_SWAP_CTRL, 1)
        named.append(evid)
        await bench.wait_until(lambda: model.active_bank == bank, 8 * 2000, f"the swap to bank {bank}")
    await bench.run_until_crossing(first + 2620)
    await quiet(bench)
    await bench.check_registers()

    def after(evid: int, swap: int) -> bool:
        return (evid - swap) % (1 << 24) < 1 << 23

    counts = [0, 0]
    for event in model.events:
        if event.queued is not True:
            continue
        bank = int(after(event.evid, named[0]) and not after(event.evid, named[1]))
        present = fragments.by_event.get((event.evid, event.bcid), {})
        if len(present) != bench.config.links:
            bench.error(f"{event.describe()}: {len(present)} fragments, every link is live")
        for header, _ in present.values():
            if header.bank != bank or header.window != (7, 9)[bank]:
                bench.error(f"{event.describe()} link {header.link}: bank {header.bank} W {header.window}, expected bank {bank} W {(7, 9)[bank]}")
        counts[bank] += 1
    dut._log.info(f"{counts[0]} events on bank 0 with W = 7, {counts[1]} on bank 1 with W = 9")
    if min(counts) < 20:
        bench.error(f"too few events on one bank: {counts}")
    bench.finish(minimum_fragments=bench.config.links * 60)


def run_counters(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_counters",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_counters_after_errors():
    run_counters(DEFAULT, "counters_after_errors", 101)


def test_reads_meet_increments():
    run_counters(DEFAULT, "reads_meet_increments", 103)


def test_clear_meets_increment():
    run_counters(COMPACT, "clear_meets_increment", 107)


def test_writes_meet_accepts():
    run_counters(COMPACT, "writes_meet_accepts", 109)


def test_strobe_meets_accept():
    run_counters(COMPACT, "strobe_meets_accept", 113)


def test_resets_in_traffic():
    run_counters(DEFAULT, "resets_in_traffic", 127)


def test_swap_seven_to_nine():
    run_counters(COMPACT, "swap_seven_to_nine", 131)
