from collections import deque

import cocotb
from cocotb.triggers import Timer

from model.rod_model import (
    CH_RAW_DROPPED,
    EV_BCID_MISMATCH,
    EV_FRAME_ERROR,
    EV_MISSING,
    EV_RAW_DROPPED,
    EV_WINDOW_LOST,
    LINK_BASE,
    LINK_STRIDE,
    REG_ACCEPTS_LOST,
    REG_BUSY_LEVEL,
    REG_BUSY_XINGS,
    REG_CTRL,
    REG_ERRORS,
    REG_LINK_BUSY,
    REG_LINK_CLEAN,
    REG_LINK_CTRL,
    REG_LINK_HEALTH,
    REG_LINK_RAW,
    REG_LINK_SCHED,
    REG_LINK_STATUS,
    REG_LIVE,
    REG_RAW_DROPPED,
    REG_STICKY,
    ROW_FLAGS,
    XING_MOD,
    BuildConfig,
    Header,
    RodModel,
    sdiff16,
)
from tb.bench import BUSY_LAG, CLOCK_NS, Bench, Scenario, config_from_dut
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)
TWELVE_ONE_PIPE = BuildConfig(links=12, channels=8, max_window=6, sample_width=12, pipelines=1)

CYCLES_PER_CROSSING = 8

# the bench counts the first strobe after reset as crossing 0, the block as crossing 1
FIRST_CROSSING = 1

# link status bits
STATUS_ACTIVE = 1 << 0
STATUS_QUARANTINED = 1 << 1
STATUS_JOINING = 1 << 2
STATUS_BUSY = 1 << 3
STATUS_FORCED = 1 << 4
STATUS_STUCK = 1 << 5
STATUS_SCORE = 1 << 6

# outstanding events that every link must hold for a fragment to count towards the pipeline shares
SATURATED = 6
SHARE_TOLERANCE = 0.05


# reference model that also keeps each change of a link's active state, and each event's live mask at its accept
class HealthModel(RodModel):

    def reset_state(self):
        super().reset_state()
        self.changes = []

    def note_change(self, link, was_active: bool):
        if self.enable and link.active != was_active:
            self.changes.append((self.edge, self.crossing, link.index, link.active, link.clean_since))

    def close_interval(self, link):
        was_active = link.active
        super().close_interval(link)
        self.note_change(link, was_active)

    def write_link(self, link, offset, data):
        was_active = link.active
        super().write_link(link, offset, data)
        self.note_change(link, was_active)

    def on_accept(self, bcid, evid):
        count = len(self.events)
        super().on_accept(bcid, evid)
        if len(self.events) > count:
            self.events[-1].live_at_accept = list(self.events[-1].live)

    def changes_of(self, link: int) -> list:
        return [change for change in self.changes if change[2] == link]


class HealthBench(Bench):

    def __init__(self, dut, scenario: Scenario, model_class=HealthModel):
        super().__init__(dut, scenario)
        self.model = model_class(
            self.config, prompt_read=scenario.prompt_read, raw_drop_allowed=scenario.raw_drop_allowed
        )
        self.fragments = []
        self.by_event = {}

    def on_fragment(self, words, edge):
        header = Header.unpack(words[0])
        entry = (edge, header, list(words))
        self.fragments.append(entry)
        self.by_event.setdefault((header.evid, header.bcid), {})[header.link] = entry
        super().on_fragment(words, edge)

    def fragments_of(self, event) -> dict:
        return self.by_event.get((event.evid, event.bcid), {})


# counts, per crossing, the cycles with each busy output high, and the cycles judged against each expectation. it
# also keeps link_busy_o in the cycles around each strobe, from one before the strobe is sampled to one after.
class BusyBench(HealthBench):

    def __init__(self, dut, scenario: Scenario, model_class=HealthModel):
        super().__init__(dut, scenario, model_class)
        self.busy_cycles = {}
        self.judged = {}
        self.recent = deque(maxlen=3)
        self.strobe_busy = {}

    def check_busy(self, busy: int, link_busy: int):
        super().check_busy(busy, link_busy)
        for name, (expected, streak) in self.busy_streaks.items():
            if expected is not None and streak >= BUSY_LAG:
                self.judged[(name, expected)] = self.judged.get((name, expected), 0) + 1
        crossing = self.timing.crossing
        self.recent.append(link_busy)
        if crossing not in self.busy_cycles and len(self.recent) == 3:
            first, second, third = self.recent
            self.strobe_busy[crossing] = (first & second & third, first | second | third)
        counts = self.busy_cycles.get(crossing)
        if counts is None:
            counts = self.busy_cycles[crossing] = [0, [0] * self.config.links, 0]
        counts[0] += busy
        for link in range(self.config.links):
            counts[1][link] += link_busy >> link & 1
        counts[2] += 1


def link_register(link: int, offset: int) -> int:
    return LINK_BASE + LINK_STRIDE * link + offset


async def run_to(bench: Bench, crossing: int):
    # one timer across most of the span, so that only the bench loop wakes every cycle
    while bench.timing.crossing < crossing - 2:
        await Timer(CYCLES_PER_CROSSING * CLOCK_NS * (crossing - 1 - bench.timing.crossing), "ns")
    await bench.run_until_crossing(crossing)


async def read_expect(bench: Bench, address: int, expected: int, mask: int, what: str) -> int:
    value = await bench.read(address)
    if (value ^ expected) & mask:
        bench.error(f"{what}: read 0x{value:08x}, expected 0x{expected & mask:08x} under mask 0x{mask:08x}")
    return value


def queued_events(bench: Bench) -> list:
    return [event for event in bench.model.events if event.queued is True]


def span_flags(faults: LinkFaults, first_row: int, window: int) -> int:
    flags = 0
    for row in range(first_row, first_row + window):
        if faults.in_spans(faults.dead, row):
            flags |= EV_MISSING
            continue
        if faults.in_spans(faults.erroring, row):
            flags |= EV_FRAME_ERROR
        if faults.in_spans(faults.slipping, row):
            flags |= EV_BCID_MISMATCH
    return flags


def check_row_flags(bench: HealthBench, links) -> int:
    judged = 0
    for event in queued_events(bench):
        for link, (_, header, _) in bench.fragments_of(event).items():
            if link not in links or header.flags & EV_WINDOW_LOST:
                continue
            expected = span_flags(bench.links.faults[link], event.start, event.window)
            if header.flags & ROW_FLAGS != expected:
                bench.error(
                    f"link {link} {event.describe()} window {event.start} to {event.start + event.window - 1}: "
                    f"row flags 0x{header.flags & ROW_FLAGS:02x}, the link's faults give 0x{expected:02x}"
                )
            judged += 1
    return judged


def check_live(bench: HealthBench, link: int) -> tuple[int, int]:
    included = excluded = 0
    for event in queued_events(bench):
        expected = event.live_at_accept[link]
        if expected is None:
            continue
        fragments = bench.fragments_of(event)
        if (link in fragments) != expected:
            bench.error(f"{event.describe()}: link {link} fragment {link in fragments}, live at the accept {expected}")
        for other, (_, header, _) in fragments.items():
            if bool(header.live >> link & 1) != expected:
                bench.error(f"{event.describe()}: live mask 0x{header.live:04x} of link {other} has bit {link} wrong")
        included += expected
        excluded += not expected
    return included, excluded


# quarantine edge, rejoin edge or None, and clean-since crossing of each quarantine
def quarantine_spans(bench: HealthBench, link: int) -> list:
    spans = []
    for edge, crossing, _, active, clean_since in bench.model.changes_of(link):
        if not active:
            spans.append([edge, None, None])
        elif spans and spans[-1][1] is None:
            spans[-1][1] = edge
            spans[-1][2] = clean_since
    return spans


def check_quarantine(bench: HealthBench, link: int, minimum: int) -> int:
    during = after = 0
    spans = quarantine_spans(bench, link)
    if not spans:
        bench.error(f"link {link} was never quarantined")
    slack = 3 * CYCLES_PER_CROSSING
    for quarantined, rejoined, clean_since in spans:
        for event in queued_events(bench):
            has = link in bench.fragments_of(event)
            if quarantined + slack < event.edge and (rejoined is None or event.edge < rejoined - slack):
                during += 1
                if has:
                    bench.error(f"link {link} sent a fragment for {event.describe()}, accepted while quarantined")
                continue
            if rejoined is None or event.edge < rejoined + slack or sdiff16(event.start, clean_since) < 0:
                continue
            later = [span for span in spans if span[0] > rejoined]
            if later and event.edge > later[0][0] - slack:
                continue
            after += 1
            if not has:
                bench.error(f"link {link} sent no fragment for {event.describe()}, whose window follows its rejoin")
    if during < minimum:
        bench.error(f"only {during} accepts fell while link {link} was quarantined, the test needs {minimum}")
    return after


# link failing mid-event
@cocotb.test()
async def link_fails_mid_event(dut):
    # three links fail inside the windows of six accepts, and a fourth drops two frames of one window
    scenario = Scenario(seed=101, crossings=2200, rejoin_count=64, ready_probability=0.8)
    bench = HealthBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    failure = first + 60
    outage = failure + 120
    faults = {
        4: LinkFaults(dead=[(failure, failure + 200)]),
        7: LinkFaults(erroring=[(failure, failure + 200)]),
        10: LinkFaults(slipping=[(failure, failure + 200)]),
        13: LinkFaults(dead=[(outage, outage + 2)]),
    }
    for link, fault in faults.items():
        bench.links.faults[link] = fault

    # accepts that name their own crossing, so that the link fails after the accept and before its window is written
    straddling = list(range(failure - 3, failure + 3))
    for crossing in straddling + [outage + 1]:
        timing.request(crossing, target=crossing)
    for crossing in range(failure + 30, failure + 250, 25):
        if crossing not in timing.requests:
            timing.request(crossing)
    timing.plan_poisson(1.0, first, failure + 700)
    bench.plan_pulses()

    await run_to(bench, failure + 40)
    for link in (4, 7, 10):
        address = link_register(link, REG_LINK_STATUS)
        await read_expect(bench, address, STATUS_QUARANTINED | STATUS_SCORE, 0x73, f"LINK_STATUS of link {link}")
    await run_to(bench, failure + 700)
    await bench.drain()
    await bench.check_registers()

    # every directed event has a fragment of every link, the failing ones flagged
    expected_flags = {4: EV_MISSING, 7: EV_FRAME_ERROR, 10: EV_BCID_MISMATCH}
    directed = [event for event in queued_events(bench) if event.crossing in straddling]
    if len(directed) != len(straddling):
        bench.error(f"{len(directed)} of the {len(straddling)} straddling accepts were queued")
    for event in directed:
        fragments = bench.fragments_of(event)
        for link in range(bench.config.links):
            if link not in fragments:
                bench.error(f"{event.describe()}: no fragment of link {link}, which was live at the accept")
                continue
            flags = fragments[link][1].flags & ROW_FLAGS
            expected = expected_flags.get(link, 0)
            if flags != expected:
                bench.error(f"link {link} {event.describe()}: row flags 0x{flags:02x}, expected 0x{expected:02x}")
    short = [event for event in queued_events(bench) if event.crossing == outage + 1]
    fragment = bench.fragments_of(short[0]).get(13) if short else None
    if fragment is None or fragment[1].flags & ROW_FLAGS != EV_MISSING:
        bench.error("the event around the two dropped frames of link 13 has no fragment of it with the missing flag")

    # the healthy links never left any event, and every window carries exactly its own faults
    healthy = [link for link in range(bench.config.links) if link not in (4, 7, 10)]
    for link in healthy:
        _, excluded = check_live(bench, link)
        if excluded:
            bench.error(f"healthy link {link} was left out of {excluded} events")
    judged = check_row_flags(bench, range(bench.config.links))
    for link in (4, 7, 10):
        after = check_quarantine(bench, link, minimum=8)
        if after < 5:
            bench.error(f"link {link}: only {after} events after its rejoin")
    changes = [change for change in model.changes if change[2] in (4, 7, 10) and not change[3]]
    for edge, crossing, link, _, _ in changes:
        # the sixteenth errored row reaches the limit of 256 at weight 16, when the interval of its crossing closes
        expected = failure + 15 + bench.delays[link]
        if crossing != expected:
            bench.error(f"link {link} quarantined at crossing {crossing}, the score reaches its limit at {expected}")
    dut._log.info(f"{judged} fragments checked against the row faults of their windows")
    bench.finish(minimum_fragments=bench.config.links * 25)


# quarantine and rejoin by each cause
@cocotb.test()
async def quarantine_and_rejoin(dut):
    # one link leaves by its error score, one by missing frames and one by software, and each rejoins clean
    scored, stuck, forced = 2, 5, 11
    scenario = Scenario(
        seed=103,
        crossings=2400,
        stuck_limit=32,
        rejoin_count=64,
        ready_probability=0.9,
        extra_writes=[(link_register(stuck, REG_LINK_HEALTH), 0x10)],
    )
    bench = HealthBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    delays = bench.delays

    # the stuck link has an error limit of zero, so only its missing frames count
    first = bench.plan_from()
    flood = (first + 40, first + 80)
    dead = (first + 220, first + 320)
    force_at, release_at = first + 450, first + 500
    burst = (first + 470, first + 473)
    bench.links.faults[scored] = LinkFaults(erroring=[flood])
    bench.links.faults[stuck] = LinkFaults(dead=[dead])
    bench.links.faults[forced] = LinkFaults(erroring=[burst])
    clean_since = {scored: flood[1], stuck: dead[1], forced: burst[1]}

    def rejoin_crossing(link: int) -> int:
        return clean_since[link] + scenario.rejoin_count + delays[link]

    # accepts just after each rejoin, whose windows start around the clean-since crossing in increasing order, then
    # one well before it, which is not live because the joining bit holds for 1,024 crossings
    shifts = (-3, -2, -1, 0, 1, 2, -6)
    directed = {}
    for link, since in clean_since.items():
        for index, shift in enumerate(shifts):
            crossing = rejoin_crossing(link) + 2 + index
            timing.request(crossing, target=since + shift + 3, force=True)
            directed[crossing] = (link, shift)

    # a few accepts while each link is out and after it is back
    starts = (flood[0] + 20, dead[0] + 40, force_at + 4) + tuple(since + 130 for since in clean_since.values())
    for start in starts:
        for crossing in range(start, start + 100, 25):
            if crossing not in timing.requests:
                timing.request(crossing, force=True)
    timing.plan_poisson(0.5, first, first + 900)
    bench.plan_pulses()

    offsets = {}

    async def status_is(link: int, value: int, mask: int, when: str):
        address = link_register(link, REG_LINK_STATUS)
        await read_expect(bench, address, value, mask, f"LINK_STATUS of link {link} {when}")

    async def after_rejoin(link: int):
        await run_to(bench, rejoin_crossing(link) + 12)
        await status_is(link, STATUS_ACTIVE, 0x73, "after its rejoin")
        value = await bench.read(link_register(link, REG_LINK_CLEAN))
        offsets[link] = ((value >> 16) - clean_since[link]) % XING_MOD

    # score, saturated at the limit of 256
    await run_to(bench, flood[0] + 30)
    await status_is(scored, STATUS_QUARANTINED | STATUS_SCORE | (256 << 16), 0xFFFF0073, "in its error flood")
    await after_rejoin(scored)

    # stuck
    await run_to(bench, dead[0] + 60)
    await status_is(stuck, STATUS_QUARANTINED | STATUS_STUCK, 0x73, "without frames")
    await after_rejoin(stuck)

    # forced, with three errored rows while forced
    await run_to(bench, force_at)
    await bench.write(link_register(forced, REG_LINK_CTRL), 0x7 | (delays[forced] << 8))
    await run_to(bench, burst[1] + 4)
    await status_is(forced, STATUS_QUARANTINED | STATUS_FORCED, 0x73, "while forced")
    await run_to(bench, release_at)
    await bench.write(link_register(forced, REG_LINK_CTRL), 0x5 | (delays[forced] << 8))
    await status_is(forced, STATUS_QUARANTINED | STATUS_FORCED, 0x73, "released before its clean run is long enough")
    await after_rejoin(forced)
    if set(offsets.values()) != {FIRST_CROSSING}:
        bench.error(f"LINK_CLEAN clean-since crossings less the first clean row: {offsets}, expected {FIRST_CROSSING}")

    await run_to(bench, first + 900)
    await bench.drain()
    await bench.check_registers()

    # errored crossings counted from the stimulus
    errored = {scored: flood[1] - flood[0], stuck: dead[1] - dead[0], forced: burst[1] - burst[0]}
    for link in range(bench.config.links):
        address = link_register(link, REG_ERRORS)
        await read_expect(bench, address, errored.get(link, 0), 0xFFFFFFFF, f"ERRORS of link {link}")

    # rejoins close the interval of the last row of the clean run
    for link, since in clean_since.items():
        rejoins = [change for change in model.changes_of(link) if change[3]]
        expected = rejoin_crossing(link) - 1
        if [change[1] for change in rejoins] != [expected] or rejoins[0][4] != since:
            seen = [change[1:] for change in rejoins]
            bench.error(f"link {link} rejoined at {seen}, expected at crossing {expected} from {since}")

    # directed windows around the clean-since crossing
    for event in queued_events(bench):
        if event.crossing not in directed:
            continue
        link, shift = directed.pop(event.crossing)
        has = link in bench.fragments_of(event)
        if has != (shift >= 0):
            bench.error(f"{event.describe()} starts {shift} crossings from S: link {link} fragment {has}")
    if directed:
        bench.error(f"directed accepts of crossings {sorted(directed)} were not queued")

    for link in clean_since:
        after = check_quarantine(bench, link, minimum=3)
        if after < 5:
            bench.error(f"link {link}: only {after} events after its rejoin")
    for link in range(bench.config.links):
        check_live(bench, link)
    check_row_flags(bench, range(bench.config.links))
    bench.finish(minimum_fragments=bench.config.links * 20)


# error floods on several links
@cocotb.test()
async def error_floods(dut):
    # five links flood errors of every kind at once for 600 crossings, and link 8 goes dead in the middle
    flooded = (1, 4, 6, 9, 14)
    dead_link = 8
    scenario = Scenario(seed=107, crossings=2600, rejoin_count=128, ready_probability=0.7)
    bench = HealthBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    flood = (first + 60, first + 660)
    for link in flooded:
        start = [(flood[0], flood[0] + 4)]
        bench.links.faults[link] = LinkFaults(frame_error=0.3, bcid_slip=0.3, drop=0.15, double=0.2, erroring=start)
    bench.links.faults[dead_link] = LinkFaults(dead=[(flood[0] + 200, flood[0] + 260)])
    for crossing in range(flood[0] + 210, flood[0] + 300, 15):
        timing.request(crossing)
    timing.plan_poisson(1.0, first, flood[1] + 600)
    bench.plan_pulses()

    await run_to(bench, flood[0] + 300)
    for link in flooded:
        address = link_register(link, REG_LINK_STATUS)
        await read_expect(bench, address, STATUS_QUARANTINED | STATUS_SCORE, 0x43, f"LINK_STATUS of link {link}")

    # the faults end for every flooded link at once
    await run_to(bench, flood[1] - 10)
    for link in flooded:
        bench.links.faults[link] = LinkFaults()
    await run_to(bench, flood[1] + 600)
    await bench.drain()
    await bench.check_registers()

    clean = [link for link in range(bench.config.links) if link not in flooded and link != dead_link]
    for link in clean:
        _, excluded = check_live(bench, link)
        changes = len(model.changes_of(link))
        if excluded or changes:
            bench.error(f"clean link {link} left {excluded} events and changed state {changes} times")
        await read_expect(bench, link_register(link, REG_ERRORS), 0, 0xFFFFFFFF, f"ERRORS of clean link {link}")
    for event in queued_events(bench):
        for link, (_, header, _) in bench.fragments_of(event).items():
            if link in clean and header.flags & ROW_FLAGS:
                bench.error(f"clean link {link} {event.describe()}: row flags 0x{header.flags & ROW_FLAGS:02x}")
    for link in flooded + (dead_link,):
        after = check_quarantine(bench, link, minimum=5)
        if after < 5:
            bench.error(f"link {link}: only {after} events after its rejoin")
    errors = sum(model.links[link].errors.value for link in flooded)
    dut._log.info(f"flooded links counted {errors} errored crossings")
    bench.finish(minimum_fragments=bench.config.links * 20)


# rejoined links past the wrap of the crossing counter
@cocotb.test()
async def rejoin_live_past_wrap(dut):
    # links 1 and 3 rejoin early and must stay in every live mask for more than 65,536 crossings
    forced, dead_link = 1, 3
    span = 66_400
    scenario = Scenario(seed=109, crossings=span + 600, window=(5, 5), rejoin_count=64)
    bench = HealthBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    delays = bench.delays

    # one link is forced out and has three errored rows, the other goes dead until its score quarantines it
    first = bench.plan_from()
    burst = (first + 10, first + 13)
    dead = (first + 150, first + 250)
    bench.links.faults[forced] = LinkFaults(erroring=[burst])
    bench.links.faults[dead_link] = LinkFaults(dead=[dead])

    # the joining bits clear 1,024 crossings after each link's clean-since crossing, whatever the accepts, and no
    # accept comes in that span after the other link's clean-since crossing
    timing.request(first + 130)
    crossing = dead[1] + 1100
    while crossing < first + span:
        timing.request(crossing)
        crossing += bench.rng.randrange(200, 400)
    bench.plan_pulses()

    async def status_is(link: int, value: int, when: str):
        address = link_register(link, REG_LINK_STATUS)
        await read_expect(bench, address, value, 0x77, f"LINK_STATUS of link {link} {when}")

    await bench.write(link_register(forced, REG_LINK_CTRL), 0x7 | (delays[forced] << 8))
    await run_to(bench, first + 40)
    await bench.write(link_register(forced, REG_LINK_CTRL), 0x5 | (delays[forced] << 8))
    await run_to(bench, first + 200)
    await status_is(forced, STATUS_ACTIVE | STATUS_JOINING, "after the first accept that includes it")
    await run_to(bench, dead[1] + 600)
    await status_is(dead_link, STATUS_ACTIVE | STATUS_JOINING, "after its rejoin")
    await run_to(bench, dead[1] + 1050)
    await status_is(dead_link, STATUS_ACTIVE, "1,024 crossings after its clean-since crossing")

    # live state in each quarter of the counter's range
    for quarter in range(1, 5):
        await run_to(bench, first + quarter * span // 4)
        await bench.read(REG_LIVE)
        for link in (forced, dead_link):
            await status_is(link, STATUS_ACTIVE, f"in quarter {quarter}")
    await bench.drain()

    rejoins = {link: [change for change in model.changes_of(link) if change[3]] for link in (forced, dead_link)}
    last_rejoin = max(changes[-1][0] for changes in rejoins.values() if changes)
    late = [event for event in queued_events(bench) if event.edge > last_rejoin + 3 * CYCLES_PER_CROSSING]
    for event in late:
        fragments = bench.fragments_of(event)
        masks = {header.live for _, header, _ in fragments.values()}
        if len(fragments) != bench.config.links or masks != {(1 << bench.config.links) - 1}:
            bench.error(f"{event.describe()}: {len(fragments)} fragments with live masks {sorted(masks)}")
    traffic = late[-1].crossing - rejoins[dead_link][-1][1] if late and rejoins[dead_link] else 0
    dut._log.info(f"{len(late)} events over {traffic} crossings after the last rejoin")
    if traffic <= 1 << 16 or len(late) < 150:
        bench.error(f"{len(late)} events over {traffic} crossings after the rejoin, the test needs over 65,536")
    bench.finish(minimum_fragments=bench.config.links * 150)


# scheduler weights with the pipeline as the bottleneck
async def measure_weights(dut, seed: int, bursts: int, length: int):
    # bursts of back-to-back accepts keep one pipeline busy while link 0 has weight 2 and the others 1
    config = config_from_dut(dut)
    links = config.links
    weights = [2] + [1] * (links - 1)
    period = length * links * max(config.channels, 5) // CYCLES_PER_CROSSING + 40
    scenario = Scenario(
        seed=seed,
        crossings=bursts * period + 600,
        window=(5, 5),
        extra_writes=[(link_register(link, REG_LINK_SCHED), weight) for link, weight in enumerate(weights)],
    )
    bench = HealthBench(dut, scenario)
    await bench.bring_up()
    model = bench.model

    # the accepts ignore busy, because a burst fits in the accept queue and the derandomizers
    first = bench.plan_from()
    for burst in range(bursts):
        for index in range(length):
            bench.timing.request(first + burst * period + index, force=True)
    bench.plan_pulses()

    # a fragment counts when every link still had enough events outstanding to keep its derandomizer from running dry.
    # only whole rounds count, because a partial round favours the links served first, and the first two rounds of a
    # burst are left out, because links with a longer arrival delay join them late
    runs = [[]]
    taken = bench.on_fragment

    def on_fragment(words, edge):
        outstanding = [
            sum(1 for event in model.pending[link] if event.queued is not False and event.live[link] is not False)
            for link in range(links)
        ]
        if min(outstanding) >= SATURATED:
            runs[-1].append((edge, Header.unpack(words[0]).link))
        elif runs[-1]:
            runs.append([])
        taken(words, edge)

    bench.daq.on_fragment = on_fragment
    await run_to(bench, first + bursts * period)
    await bench.drain()
    await bench.check_registers()

    round_length = sum(weights)
    counts = [0] * links
    cycles = gaps = 0
    for run in runs:
        rounds = len(run) // round_length - 3
        whole = run[2 * round_length : (2 + rounds) * round_length] if rounds > 0 else []
        for _, link in whole:
            counts[link] += 1
        if whole:
            cycles += whole[-1][0] - whole[0][0]
            gaps += len(whole) - 1
    total = sum(counts)

    # the pipeline takes one link event every max(C, W) cycles when it is the bottleneck
    spacing = cycles / max(gaps, 1)
    dut._log.info(f"{total} fragments in whole saturated rounds, one every {spacing:.2f} cycles")
    if spacing > 1.05 * max(config.channels, 5):
        bench.error(f"saturated fragments left every {spacing:.2f} cycles, so the pipeline was not the bottleneck")
    for link in range(links):
        expected = weights[link] / sum(weights)
        share = counts[link] / total if total else 0.0
        dut._log.info(
            f"link {link} weight {weights[link]}: {counts[link]} of {total} fragments, "
            f"share {share:.4f}, expected {expected:.4f}"
        )
        if abs(share - expected) > SHARE_TOLERANCE * expected:
            bench.error(f"link {link} took {share:.4f} of the saturated pipeline, its weight gives {expected:.4f}")
    if total < 300:
        bench.error(f"only {total} fragments left while the pipeline was saturated")
    bench.finish(minimum_fragments=links * bursts * length)


@cocotb.test()
async def scheduler_weights(dut):
    await measure_weights(dut, seed=113, bursts=20, length=28)


@cocotb.test()
async def scheduler_weights_twelve_links(dut):
    await measure_weights(dut, seed=117, bursts=8, length=22)


# busy per link and combined
class BusyModel(HealthModel):
    # events whose windows are not yet written wait in the accept queue, so they bound a link's occupancy from below.
    # the events that have not left the block, plus recent entries that are not live for the link and may not yet be
    # skipped, bound it from above.
    def busy_expectation(self):
        combined, per_link = super().busy_expectation()
        if self.in_reset:
            return combined, per_link
        per_link = list(per_link)
        since = self.edge - 4 * CYCLES_PER_CROSSING
        recent = [event for event in self.events[-8:] if event.queued is not False and event.edge >= since]
        for index in range(self.config.links):
            outstanding = [
                event for event in self.pending[index] if event.queued is not False and event.live[index] is not False
            ]
            waiting = sum(
                1
                for event in outstanding
                if event.queued is True and event.live[index] is True and not self.window_written(event, index)
            )
            skipped = sum(1 for event in recent if event.live[index] is not True)
            if self.link_busy_level and waiting >= self.link_busy_level:
                if per_link[index] is False:
                    self.error(f"link {index}: {waiting} events wait for their windows, but the busy bounds disagree")
                per_link[index] = True
            elif len(outstanding) + skipped < self.link_busy_level:
                per_link[index] = False
        active = [index for index, link in enumerate(self.links) if link.active]
        upper, _ = self.queue_bounds()
        if combined is None and any(per_link[index] is True for index in active):
            combined = True
        if combined is None and self.enable and upper < self.queue_busy_level:
            if all(per_link[index] is False for index in active):
                combined = False
        return combined, per_link


# crossings from first to last with the link's busy high in every cycle, and in some cycle
def busy_crossings(bench: BusyBench, link: int, first: int, last: int) -> tuple[int, int]:
    always = sometimes = 0
    for crossing in range(first, last):
        counts = bench.busy_cycles.get(crossing)
        if counts is None:
            continue
        always += counts[1][link] == counts[2]
        sometimes += counts[1][link] > 0
    return always, sometimes


def judged_busy(bench: Bench, name: str, value: bool) -> bool:
    expected, streak = bench.busy_streaks.get(name, (None, 0))
    return expected is value and streak >= BUSY_LAG


@cocotb.test()
async def busy_levels(dut):
    # link 2 at the longest arrival delay holds its accepts back, first against the link level, then the queue level
    config = DEFAULT
    slow = 2
    enabled = [link in (0, slow) for link in range(config.links)]
    delays = [0] * config.links
    delays[slow] = 15
    scenario = Scenario(seed=127, crossings=2200, links_enabled=enabled, delays=delays, window=(7, 7), offset=(-6, -6))
    bench = BusyBench(dut, scenario, model_class=BusyModel)
    await bench.bring_up()
    timing = bench.timing

    # accepts name their own crossing, whose row link 2 writes 16 crossings later
    first = bench.plan_from()
    phase = 240
    for index in range(0, phase - 40, 2):
        timing.request(first + index, target=first + index)
        timing.request(first + phase + index, target=first + phase + index)
    flood = first + 2 * phase + 20
    for index in range(40):
        timing.request(flood + index)
    timing.plan_poisson(1.0, flood + 200, flood + 600)
    bench.plan_pulses()

    # per-link busy at level 6, with the queue level out of reach
    await run_to(bench, first - 4)
    await bench.write(REG_BUSY_LEVEL, 0x1F06)
    await bench.write(REG_CTRL, 0x3)
    cleared = timing.crossing
    bench.judged = {}

    def slow_only() -> bool:
        return judged_busy(bench, f"link_busy_o[{slow}]", True) and judged_busy(bench, "link_busy_o[0]", False)

    for _ in range(4):
        await bench.wait_until(slow_only, CYCLES_PER_CROSSING * phase, f"link {slow} busy while link 0 is not")
        link_busy = await bench.read(REG_LINK_BUSY)
        status = await bench.read(link_register(slow, REG_LINK_STATUS))
        if slow_only():
            break
    if link_busy & ((1 << config.links) - 1) != 1 << slow or not status & STATUS_BUSY:
        bench.error(f"LINK_BUSY 0x{link_busy:08x} and LINK_STATUS 0x{status:08x} while only link {slow} must be busy")
    await run_to(bench, first + phase - 8)

    # combined busy at queue level 6, with the link level out of reach
    await bench.write(REG_BUSY_LEVEL, 0x060F)
    await run_to(bench, first + 2 * phase)

    # strobes with busy high since the clear, allowing one strobe at either end
    async def check_busy_crossings():
        for link in (0, slow, 5):
            value = await bench.read(link_register(link, REG_BUSY_XINGS))
            strobes = [bench.strobe_busy[crossing] for crossing in bench.strobe_busy if crossing > cleared]
            always = sum(every >> link & 1 for every, _ in strobes)
            sometimes = sum(some >> link & 1 for _, some in strobes)
            dut._log.info(f"link {link}: BUSY_XINGS {value}, link_busy_o high at {always} to {sometimes} strobes")
            if not always - 1 <= value <= sometimes + 1:
                bench.error(f"BUSY_XINGS of link {link} is {value}, outside {always} to {sometimes}")

    await check_busy_crossings()

    # a trigger that ignores busy while TREADY is low overruns the accept queue
    await bench.write(REG_BUSY_LEVEL, 0x0C0A)
    timing.honor_busy = False
    await run_to(bench, flood - 2)
    bench.daq.hold(bench.edge, bench.edge + 150 * CYCLES_PER_CROSSING)
    await run_to(bench, flood + 160)
    timing.honor_busy = True
    await run_to(bench, flood + 600)
    await bench.drain()
    await bench.check_registers()
    await check_busy_crossings()
    issued = [evid for _, _, evid in timing.issued]
    seen = {header.evid for _, header, _ in bench.fragments}
    lost = [evid for evid in issued if evid not in seen]
    await read_expect(bench, REG_ACCEPTS_LOST, len(lost), 0xFFFFFFFF, "ACCEPTS_LOST")
    await read_expect(bench, REG_STICKY, 0x2, 0x2, "STICKY accept lost")

    link_phase = [busy_crossings(bench, link, first, first + phase) for link in range(config.links)]
    queue_phase = [busy_crossings(bench, link, first + phase, first + 2 * phase) for link in range(config.links)]
    queue_busy = sum(bench.busy_cycles[crossing][0] > 0 for crossing in range(first + phase, first + 2 * phase))
    queue_link_busy = max(sometimes for _, sometimes in queue_phase)
    dut._log.info(
        f"link level: link {slow} busy in {link_phase[slow][1]} crossings, link 0 in {link_phase[0][1]}; "
        f"queue level: busy in {queue_busy} crossings, a link busy in {queue_link_busy}; {len(lost)} accepts lost"
    )
    dut._log.info(f"cycles judged against each busy expectation: {bench.judged}")
    if link_phase[slow][0] < 10 or any(sometimes for link, (_, sometimes) in enumerate(link_phase) if link != slow):
        bench.error(f"at link level 6, link_busy_o was high in {[sometimes for _, sometimes in link_phase]} crossings")
    if queue_busy < 10 or any(sometimes for _, sometimes in queue_phase):
        bench.error(f"at queue level 6, busy_o was high in {queue_busy} crossings and link_busy_o in {queue_phase}")
    for name, value in ((f"link_busy_o[{slow}]", True), ("link_busy_o[0]", False), ("busy_o", True), ("busy_o", False)):
        if bench.judged.get((name, value), 0) < 100:
            bench.error(f"only {bench.judged.get((name, value), 0)} cycles judged {name} against {int(value)}")
    if not lost or not timing.vetoed:
        bench.error(f"{len(lost)} accepts were lost and {len(timing.vetoed)} held back by busy, the test needs both")
    later = [event for event in queued_events(bench) if event.crossing > flood + 200]
    if len(later) < 5 or any(len(bench.fragments_of(event)) != 2 for event in later):
        bench.error("the traffic after the overflow did not come through whole")
    bench.finish(minimum_fragments=2 * 80)


# raw credits
@cocotb.test()
async def raw_credit_hot_link(dut):
    # every channel of link 5 requests raw data at the default credit, and channel 3 of every other link at ample credit
    config = DEFAULT
    hot = 5
    ample = 0xFF | (0xFFFF << 16)
    scenario = Scenario(
        seed=131,
        crossings=2400,
        ready_probability=0.8,
        extra_writes=[(link_register(link, REG_LINK_RAW), ample) for link in range(config.links) if link != hot],
    )
    bench = HealthBench(dut, scenario)
    bench.build_coefficients()
    for bank in (0, 1):
        for (link, channel), coef in bench.coefs[bank].items():
            if link == hot or channel == 3:
                coef.threshold = -32768
    await bench.bring_up()
    model = bench.model

    first = bench.plan_from()
    bench.timing.plan_poisson(1.0, first, first + 1600)
    bench.plan_pulses()
    await run_to(bench, first + 1600)
    await bench.drain()
    await bench.check_registers()

    # the hot link ships its burst and then what the rate earns, and every other link ships every request
    hot_fragments = [(edge, header) for edge, header, _ in bench.fragments if header.link == hot]
    dropped = shipped = 0
    for edge, header, words in bench.fragments:
        records = [words[1 + channel // 2] >> (64 * (channel % 2)) for channel in range(config.channels)]
        if header.link == hot:
            dropped += sum(record >> 4 & CH_RAW_DROPPED != 0 for record in records)
            shipped += bin(header.raw_mask).count("1")
        elif header.flags & EV_RAW_DROPPED or not header.raw_mask >> 3 & 1:
            name = f"link {header.link} evid 0x{header.evid:06x}"
            bench.error(f"{name}: raw mask 0x{header.raw_mask:03x}, flags 0x{header.flags:02x}")
    await read_expect(bench, link_register(hot, REG_RAW_DROPPED), dropped, 0xFFFFFFFF, "RAW_DROPPED of the hot link")
    for link in range(config.links):
        if link != hot:
            await read_expect(bench, link_register(link, REG_RAW_DROPPED), 0, 0xFFFFFFFF, f"RAW_DROPPED of link {link}")

    window_bits = bench.bank_window[0][0] * config.sample_width
    if len(hot_fragments) >= 2:
        earned = (hot_fragments[-1][0] - hot_fragments[0][0]) // CYCLES_PER_CROSSING
        floor = 0x800 + earned - 2 * window_bits - 16
        shipped_bits = model.links[hot].raw_shipped_bits
        dut._log.info(f"hot link shipped {shipped} channels ({shipped_bits} bits, at least {floor}), dropped {dropped}")
        if shipped_bits < floor:
            bench.error(f"the hot link shipped {shipped_bits} raw bits, its credit allows at least {floor}")
    flagged = sum(1 for _, header in hot_fragments if header.flags & EV_RAW_DROPPED)
    if dropped < 100 or flagged < 20:
        bench.error(f"the hot link dropped {dropped} channels in {flagged} fragments, its credit never ran out")
    bench.finish(minimum_fragments=config.links * 30)


def run_health(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_health",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_link_fails_mid_event():
    run_health(DEFAULT, "link_fails_mid_event", 101)


def test_quarantine_and_rejoin():
    run_health(DEFAULT, "quarantine_and_rejoin", 103)


def test_error_floods():
    run_health(DEFAULT, "error_floods", 107)


def test_rejoin_live_past_wrap():
    run_health(SMALLEST, "rejoin_live_past_wrap", 109)


def test_scheduler_weights():
    run_health(SMALLEST, "scheduler_weights", 113)


def test_scheduler_weights_twelve_links():
    run_health(TWELVE_ONE_PIPE, "scheduler_weights_twelve_links", 117)


def test_busy_levels():
    run_health(DEFAULT, "busy_levels", 127)


def test_raw_credit_hot_link():
    run_health(DEFAULT, "raw_credit_hot_link", 131)
