import cocotb
from cocotb.triggers import FallingEdge

from model.filter_model import FLAG_PHASE_INVALID, to_signed
from model.rod_model import (
    DERAND_EVENTS,
    EV_ACCEPTS_LOST,
    EV_STROBE_ERROR,
    EV_WINDOW_LOST,
    EVID_MOD,
    LINK_BASE,
    LINK_STRIDE,
    QUEUE_DEPTH,
    RING_REACH,
    REG_ACCEPTS,
    REG_ACCEPTS_LOST,
    REG_BANK_WINDOW,
    REG_COEF_CMD,
    REG_ERRORS,
    REG_LINK_CTRL,
    REG_LINK_HEALTH,
    REG_LINK_STATUS,
    REG_STAGING,
    REG_STICKY,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    REG_TIMING_ERRORS,
    BuildConfig,
    Header,
    RodModel,
    staging_from_coef,
)
from tb.bench import Bench, Scenario, random_coef
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

# cycles allowed between TREADY release and the last stalled fragment, beyond one cycle a word
RELEASE_SLACK = 1000


class StallModel(RodModel):
    """Reference model for long stalls.

    A window may be lost once it is older than the ring's reach in unwrapped crossings,
    which the 16-bit difference misses past 32,768 crossings. With keep_rows, every ring
    row stays known, so that events read before a stall of more than 4,096 crossings can
    still be computed. The busy expectation is only recomputed when its inputs change,
    because it dominates the cycle time while many events wait.
    """

    def __init__(self, config, keep_rows: bool = False):
        self.keep_rows = keep_rows
        super().__init__(config)
        self.busy_key = None
        self.busy_value = None

    def reset_state(self):
        super().reset_state()
        self.archive = [{} for _ in self.links]

    def lost_bounds(self, event, link):
        may, must = super().lost_bounds(event, link)
        return may or self.crossing - event.start > RING_REACH, must

    def close_interval(self, link):
        super().close_interval(link)
        if self.keep_rows:
            crossing = self.crossing - link.delay
            self.archive[link.index][crossing] = link.rows[crossing]

    def window_samples(self, event, link_index, lost):
        link = self.links[link_index]
        recent = link.rows
        if self.keep_rows:
            link.rows = self.archive[link_index]
        try:
            return super().window_samples(event, link_index, lost)
        finally:
            link.rows = recent

    def busy_expectation(self):
        idle = self.idle()
        key = (
            self.in_reset,
            self.crossing,
            len(self.events),
            self.fragments_seen,
            self.enable,
            self.link_busy_level,
            self.queue_busy_level,
            tuple(link.active for link in self.links),
            self.edge if idle else None,
        )
        if key != self.busy_key:
            self.busy_key = key
            self.busy_value = super().busy_expectation()
        return self.busy_value


class Recorder:
    """Keeps the arrival edge, header and words of every fragment that the DAQ monitor takes."""

    def __init__(self, bench: Bench):
        self.bench = bench
        self.fragments = []
        self.by_event = {}
        bench.daq.on_fragment = self.take

    def take(self, words, edge):
        header = Header.unpack(words[0])
        entry = (edge, header, list(words))
        self.fragments.append(entry)
        self.by_event.setdefault((header.evid, header.bcid), {})[header.link] = entry
        self.bench.on_fragment(words, edge)

    def of_event(self, event) -> dict:
        return self.by_event.get((event.evid, event.bcid), {})


def clear_requests(bench: Bench, first: int, last: int):
    for crossing in range(first, last):
        bench.timing.requests.pop(crossing, None)


def events_of(bench: Bench, evids) -> list:
    wanted = set(evids)
    return [event for event in bench.model.events if event.evid in wanted]


def issued_evids(bench: Bench) -> list:
    return [evid for _, _, evid in bench.timing.issued]


async def after_strobe(bench: Bench):
    """Return one edge after a strobe, so that a short APB transfer ends inside the interval."""
    while bench.timing.strobe_cycle is None or bench.edge != bench.timing.strobe_cycle + 1:
        await FallingEdge(bench.dut.clk_i)


async def read_checked(bench: Bench, address: int, expected: int, mask: int, what: str) -> int:
    value = await bench.read(address)
    if (value ^ expected) & mask:
        bench.error(f"{what}: read 0x{value:08x}, the specification gives 0x{expected & mask:08x} under mask 0x{mask:08x}")
    return value


def link_register(link: int, offset: int) -> int:
    return LINK_BASE + LINK_STRIDE * link + offset


# long DAQ stall
async def stalled_batch(bench: Bench, recorder: Recorder, accepts: int, stall_crossings: int):
    """Queue accepts on adjacent crossings while TREADY is low for the given number of crossings."""
    timing = bench.timing
    config = bench.config
    first = bench.plan_from()
    for index in range(accepts):
        timing.request(first + index, force=True)
    timing.plan_poisson(0.5, first + stall_crossings + 20, first + stall_crossings + 200)
    bench.plan_pulses()

    await bench.run_until_crossing(first - 4)
    release = bench.edge + 8 * stall_crossings
    bench.daq.hold(bench.edge, release)
    await bench.run_until_crossing(first + accepts + 2)
    batch = issued_evids(bench)[-accepts:]
    if len(batch) != accepts:
        bench.error(f"{len(batch)} of the {accepts} stalled accepts were issued")
    await bench.wait_until(lambda: bench.edge >= release, 8 * stall_crossings + 64, "the end of the stall")
    await bench.run_until_crossing(first + stall_crossings + 220)
    await bench.drain()

    # window lost where the stalled buffers cannot hold the event
    capacity = bench.model.link_capacity()
    events = events_of(bench, batch)
    lost_count = 0
    for event in events:
        if len(recorder.of_event(event)) != config.links:
            bench.error(f"{event.describe()}: {len(recorder.of_event(event))} fragments, the queue had room and every link is live")
    for link in range(config.links):
        order = [event for event in events if link in recorder.of_event(event)]
        for index, event in enumerate(order):
            entry = recorder.of_event(event)[link]
            lost = bool(entry[1].flags & EV_WINDOW_LOST)
            lost_count += lost
            if index >= capacity and not lost:
                bench.error(f"link {link} {event.describe()}: stalled entry {index} waited past the ring's reach but is not window-lost")
            if index < DERAND_EVENTS and lost:
                bench.error(f"link {link} {event.describe()}: entry {index} had a free derandomizer slot but is window-lost")
    if lost_count < (accepts - capacity) * config.links:
        bench.error(f"{lost_count} window-lost fragments, at least {(accepts - capacity) * config.links} expected")

    # the stalled fragments leave at the output rate once TREADY rises
    stalled = [entry for event in events for entry in recorder.of_event(event).values()]
    if stalled:
        last_edge = max(edge for edge, _, _ in stalled)
        words = sum(len(words) for edge, _, words in recorder.fragments if release <= edge <= last_edge)
        took = last_edge - release
        bench.dut._log.info(f"{len(stalled)} stalled fragments, last one {took} cycles after release, {words} words in between")
        if took > words + RELEASE_SLACK:
            bench.error(f"last stalled fragment left {took} cycles after TREADY rose, for {words} words")


@cocotb.test()
async def long_stall(dut):
    """TREADY low for 700 crossings with 20 accepts queued at its start."""
    bench = Bench(dut, Scenario(seed=51, crossings=2000))
    bench.model = StallModel(bench.config)
    recorder = Recorder(bench)
    await bench.bring_up()
    await stalled_batch(bench, recorder, accepts=20, stall_crossings=700)
    await bench.check_registers()
    bench.finish(minimum_fragments=bench.config.links * 20)


@cocotb.test()
async def stall_past_counter_half(dut):
    """TREADY low for 40,000 crossings, so that the 16-bit age of the waiting entries wraps."""
    bench = Bench(dut, Scenario(seed=53, crossings=41000, window=(5, 5), out_of_time=0.0))
    bench.model = StallModel(bench.config, keep_rows=True)
    recorder = Recorder(bench)
    await bench.bring_up()
    await stalled_batch(bench, recorder, accepts=24, stall_crossings=40000)
    bench.finish(minimum_fragments=bench.config.links * 24)


# enable with a new delay
@cocotb.test()
async def enable_with_new_delay(dut):
    """A disabled link set to delay 5 is enabled with delay 3 in one write."""
    link = 5
    delays = [(3 * index) % 4 for index in range(DEFAULT.links)]
    delays[link] = 3
    enabled = [index != link for index in range(DEFAULT.links)]
    scenario = Scenario(
        seed=57,
        crossings=2400,
        delays=delays,
        links_enabled=enabled,
        extra_writes=[(link_register(link, REG_LINK_CTRL), 0x4 | (5 << 8))],
    )
    bench = Bench(dut, scenario)
    recorder = Recorder(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(0.5, first, first + 150)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 160)

    # one write sets the delay and the enable
    await after_strobe(bench)
    await bench.write(link_register(link, REG_LINK_CTRL), 0x5 | (3 << 8), expect_error=False)
    write_edge = bench.edge
    since = timing.crossing + 1 - 3
    if model.links[link].clean_since != since:
        bench.error(f"model clean-since {model.links[link].clean_since}, the specification gives {since}")

    # windows from 8 crossings before S to 8 after it, in order of their start
    now = timing.crossing
    clear_requests(bench, now, now + 200)
    for index, shift in enumerate(range(-8, 9)):
        timing.request(now + 12 + index, target=since + 3 + shift)
    timing.plan_poisson(1.0, now + 200, now + 900)
    bench.plan_pulses()
    await bench.run_until_crossing(now + 900)
    await bench.drain()
    await bench.check_registers()

    included = excluded = 0
    for event in model.events:
        if event.queued is not True:
            continue
        expected = event.edge > write_edge and (event.start - since) >= 0
        fragments = recorder.of_event(event)
        has_fragment = link in fragments
        mask_bits = {header.live >> link & 1 for _, header, _ in fragments.values()}
        if has_fragment != expected or mask_bits != {int(expected)}:
            bench.error(
                f"{event.describe()} with window start {event.start - since} from S: link {link} fragment {has_fragment}, "
                f"live bits {sorted(mask_bits)}, expected {int(expected)}"
            )
        included += expected
        excluded += event.edge > write_edge and not expected
    if included < 20 or excluded < 8:
        bench.error(f"{included} events after the enable included the link and {excluded} left it out")
    bench.finish(minimum_fragments=bench.config.links * 20)


# lost and extra strobes
def strobe_window_accepts(bench: Bench, irregular: int):
    """Accepts just after an irregular strobe whose windows start from 12 crossings before it to 12 after."""
    for index, shift in enumerate(range(-12, 13, 2)):
        bench.timing.request(irregular + 3 + index, target=irregular + 3 + shift)


def judge_strobe_events(bench: Bench, recorder: Recorder, irregular: int, first_crossing: int, last_crossing: int):
    flagged = clean = 0
    for event in bench.model.events:
        if event.queued is not True or not first_crossing <= event.crossing < last_crossing:
            continue
        before = event.start - irregular < 0 and event.crossing - irregular < 512
        for link, (_, header, _) in recorder.of_event(event).items():
            both = EV_WINDOW_LOST | EV_STROBE_ERROR
            if before and header.flags & both != both:
                bench.error(f"link {link} {event.describe()}: window starts before the irregular strobe, flags 0x{header.flags:02x}")
            if not before and header.flags & both:
                bench.error(f"link {link} {event.describe()}: window after the irregular strobe, flags 0x{header.flags:02x}")
        flagged += before
        clean += not before
    return flagged, clean


@cocotb.test()
async def lost_and_extra_strobe(dut):
    """One strobe is lost (16 cycles, BCID + 2), and later an extra strobe comes half way through an interval."""
    bench = Bench(dut, Scenario(seed=59, crossings=2600, ready_probability=0.9))
    recorder = Recorder(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # the strobe of crossing lost_at comes 16 cycles after the previous one
    first = bench.plan_from()
    lost_at = first + 150
    timing.irregular(lost_at - 1, period=16, bcid_step=2)
    strobe_window_accepts(bench, lost_at)

    # two strobes four cycles apart: the second of them is the last irregular one
    extra_at = lost_at + 700
    timing.irregular(extra_at - 2, period=4)
    timing.irregular(extra_at - 1, period=4)
    strobe_window_accepts(bench, extra_at)

    for irregular in (lost_at, extra_at):
        clear_requests(bench, irregular - 40, irregular - 2)
    timing.plan_poisson(0.6, first, first + 1500)
    bench.plan_pulses()

    await bench.run_until_crossing(lost_at + 60)
    await read_checked(bench, REG_TIMING_ERRORS, 1, 0xFFFFFFFF, "TIMING_ERRORS after the lost strobe")
    await read_checked(bench, REG_STICKY, 1, 0x1, "STICKY timing error")
    await bench.write(REG_STICKY, 0x1)
    await read_checked(bench, REG_STICKY, 0, 0x1, "STICKY after its timing error bit was cleared")

    await bench.run_until_crossing(extra_at + 60)
    await read_checked(bench, REG_TIMING_ERRORS, 3, 0xFFFFFFFF, "TIMING_ERRORS after the extra strobe")
    await read_checked(bench, REG_STICKY, 1, 0x1, "STICKY timing error after the extra strobe")
    await bench.run_until_crossing(first + 1500)
    await bench.drain()
    await bench.check_registers()

    if model.timing_errors.value != 3:
        bench.error(f"the model counted {model.timing_errors.value} irregular strobes, the test makes 3")
    for irregular, last in ((lost_at, extra_at - 2), (extra_at, first + 1500)):
        flagged, clean = judge_strobe_events(bench, recorder, irregular, irregular, last)
        if flagged < 6 or clean < 7:
            bench.error(f"after crossing {irregular}: {flagged} strobe-error events and {clean} normal ones")
    bench.finish(minimum_fragments=bench.config.links * 40)


# error score saturation and rejoin
@cocotb.test()
async def error_flood_rejoin(dut):
    """A link errors for 1,000 crossings at weight 10 and limit 100, then rejoins after 64 clean crossings."""
    link = 6
    scenario = Scenario(
        seed=61,
        crossings=3400,
        rejoin_count=64,
        extra_writes=[(link_register(link, REG_LINK_HEALTH), 10 | (100 << 16))],
        ready_probability=0.9,
    )
    bench = Bench(dut, scenario)
    recorder = Recorder(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    delay = bench.delays[link]

    first = bench.plan_from()
    flood = first + 60
    clean_since = flood + 1000
    bench.links.faults[link] = LinkFaults(erroring=[(flood, clean_since)])

    # the row of clean_since + 63 is written when the interval of that crossing plus the delay closes
    rejoin = clean_since + 64 + delay
    directed = [(crossing, clean_since + 5, False) for crossing in (rejoin - 8, rejoin - 6, rejoin - 4)]
    for index, shift in enumerate((-4, -2, -1, 0, 1, 3)):
        directed.append((rejoin + 3 + index, clean_since + shift, shift >= 0))
    last = rejoin + 900
    timing.plan_poisson(0.5, first, rejoin - 60)
    for crossing, start, _ in directed:
        timing.request(crossing, target=start + 3)
    timing.plan_poisson(0.5, rejoin + 120, last)
    bench.plan_pulses()

    # saturated score while the errors go on
    await bench.run_until_crossing(flood + 500)
    status = await bench.read(link_register(link, REG_LINK_STATUS))
    if status & 0x43 != 0x42 or status >> 16 != 100:
        bench.error(f"LINK_STATUS 0x{status:08x} in the error flood, expected quarantined by score with a score of 100")

    await bench.run_until_crossing(rejoin - 10)
    status = await bench.read(link_register(link, REG_LINK_STATUS))
    if not status & 0x2:
        bench.error(f"LINK_STATUS 0x{status:08x} {rejoin - 10 - clean_since} crossings after the errors stopped, expected quarantined")
    await bench.run_until_crossing(rejoin + 2)
    status = await bench.read(link_register(link, REG_LINK_STATUS))
    if status & 0x73 != 0x1:
        bench.error(f"LINK_STATUS 0x{status:08x} after 64 clean crossings, expected active with no cause")

    await bench.run_until_crossing(last)
    await bench.drain()
    await bench.check_registers()
    await read_checked(bench, link_register(link, REG_ERRORS), 1000, 0xFFFFFFFF, f"ERRORS of link {link}")

    # live bits of the directed accepts and of everything after them
    by_crossing = {event.crossing: event for event in model.events if event.queued is True}
    for crossing, start, expected in directed:
        event = by_crossing.get(crossing)
        if event is None:
            bench.error(f"the directed accept of crossing {crossing} was not queued")
            continue
        has_fragment = link in recorder.of_event(event)
        if has_fragment != expected:
            bench.error(
                f"{event.describe()}, accepted {crossing - rejoin} crossings from the rejoin, window start "
                f"{start - clean_since} from the first clean crossing: link {link} fragment {has_fragment}, expected {expected}"
            )
    later = [event for event in model.events if event.queued is True and event.crossing > rejoin + 3 + 6]
    missing = [event for event in later if link not in recorder.of_event(event)]
    if len(later) < 10 or missing:
        bench.error(f"{len(missing)} of the {len(later)} events after the rejoin have no fragment of link {link}")
    during = [event for event in model.events if event.queued is True and flood + 12 + delay < event.crossing < rejoin - 2]
    if len(during) < 5 or any(link in recorder.of_event(event) for event in during):
        bench.error(f"link {link} sent a fragment while it was quarantined, or too few events ({len(during)}) fell in that time")
    bench.finish(minimum_fragments=bench.config.links * 20)


# negative and near-zero amplitudes
def small_amplitudes(rng, shape):
    kind = rng.random(shape)
    amplitude = rng.uniform(-40.0, 0.0, shape)
    amplitude = amplitude + (kind > 0.4) * rng.uniform(40.0, 60.0, shape)
    amplitude = amplitude + (kind > 0.85) * rng.uniform(0.0, 400.0, shape)
    return amplitude


@cocotb.test()
async def negative_and_small_pulses(dut):
    """Pulses of -40 to +20 counts, with some large ones, through the whole block."""
    scenario = Scenario(seed=67, crossings=1600, random_channels=0, amp_min=16, ready_probability=0.8)
    bench = Bench(dut, scenario)
    recorder = Recorder(bench)
    await bench.bring_up()

    first = bench.plan_from()
    bench.timing.plan_poisson(1.0, first, first + 600)
    bench.plan_pulses(amplitudes=small_amplitudes)
    await bench.run_until_crossing(first + 600)
    await bench.drain()
    await bench.check_registers()

    config = bench.config
    negative = invalid_positive = valid = 0
    for _, header, words in recorder.fragments:
        for channel in range(config.channels):
            if 1 + channel // 2 >= len(words):
                break
            record = (words[1 + channel // 2] >> (64 * (channel % 2))) & ((1 << 64) - 1)
            energy = to_signed(record >> 44, 20)
            phase = to_signed(record >> 28, 16)
            flags = (record >> 4) & 0xFF
            invalid = bool(flags & FLAG_PHASE_INVALID)
            if invalid and phase != 0:
                bench.error(f"link {header.link} evid 0x{header.evid:06x} channel {channel}: phase {phase} with the phase-invalid flag")
            if energy < 0 and not invalid:
                bench.error(f"link {header.link} evid 0x{header.evid:06x} channel {channel}: energy {energy} with a valid phase")
            negative += energy < 0
            invalid_positive += invalid and energy > 0
            valid += not invalid
    dut._log.info(f"{negative} negative energies, {invalid_positive} positive ones below the minimum, {valid} valid phases")
    if negative < 200 or invalid_positive < 50 or valid < 200:
        bench.error(f"too few cases: {negative} negative, {invalid_positive} small positive, {valid} valid")
    bench.finish(minimum_fragments=config.links * 10)


# bank swap under traffic
async def arm_swap(bench: Bench, ahead: int) -> int:
    evid = (bench.timing.next_evid + ahead) % EVID_MOD
    await bench.write(REG_SWAP_EVID, evid, expect_error=False)
    await bench.write(REG_SWAP_CTRL, 1, expect_error=False)
    await read_checked(bench, REG_SWAP_CTRL, 1, 0x1, "SWAP_CTRL after arming")
    return evid


def after_evid(evid: int, named: int) -> bool:
    return (evid - named) % EVID_MOD < EVID_MOD // 2


@cocotb.test()
async def bank_swap_in_traffic(dut):
    """Swap from W = 7 to W = 9 at a named event ID, store to the idle bank in traffic, and swap back to W = 8."""
    config = DEFAULT
    scenario = Scenario(seed=71, crossings=3600, window=(7, 9), ready_probability=0.8)
    bench = Bench(dut, scenario)
    recorder = Recorder(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(1.0, first, first + 2800)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 150)

    # while armed towards bank 1, both banks refuse stores, loads and window writes
    swap_to_one = await arm_swap(bench, 8)
    wild = random_coef(bench.rng, config)
    for bank in (0, 1):
        await bench.store_record(bank, 2, 4, wild, expect_error=True)
        await bench.write(REG_COEF_CMD, 2 | (bank << 4) | (2 << 8) | (4 << 12), expect_error=True)
        await bench.write(REG_BANK_WINDOW[bank], 0xFD07, expect_error=True)
    await bench.wait_until(lambda: model.active_bank == 1, 8 * 3000, "the swap to bank 1")

    # bank 1 is in use: a store is refused, and the fragments prove that nothing was written
    await bench.store_record(1, 3, 5, wild, expect_error=True)
    await bench.store_record(1, 11, 0, wild, expect_error=True)

    # bank 0 drains and takes new records and W = 8 while bank 1 carries the traffic
    await bench.wait_until(lambda: model.bank_idle(0) is True, 8 * 3000, "bank 0 to drain")
    stored = {}
    for link, channel in ((0, 0), (5, 11), (15, 3), (9, 7), (3, 4)):
        coef = random_coef(bench.rng, config)
        if not await bench.store_record(0, link, channel, coef, expect_error=False):
            stored[(link, channel)] = coef
    await bench.write(REG_BANK_WINDOW[0], 8 | (0xFC << 8), expect_error=False)

    # a load returns the stored record
    for index in range(20):
        await bench.write(REG_STAGING + 4 * index, 0x5A5A0000 | index)
    await bench.write(REG_COEF_CMD, 2 | (0 << 4) | (3 << 8) | (4 << 12), expect_error=False)
    if (3, 4) in stored:
        for index, word in enumerate(staging_from_coef(stored[(3, 4)])):
            await read_checked(bench, REG_STAGING + 4 * index, word, 0xFFFFFFFF, f"STAGING{index} after a load")

    await bench.run_until_crossing(first + 1400)
    swap_to_zero = await arm_swap(bench, 8)
    await bench.wait_until(lambda: model.active_bank == 0, 8 * 3000, "the swap back to bank 0")
    await bench.run_until_crossing(first + 2800)
    await bench.drain()
    await bench.check_registers()

    # one bank an event, switched at the named event IDs
    window_of = {1: 9}
    banks_seen = set()
    for event in model.events:
        if event.queued is not True:
            continue
        fragments = recorder.of_event(event)
        expected = 1 if after_evid(event.evid, swap_to_one) and not after_evid(event.evid, swap_to_zero) else 0
        banks = {header.bank for _, header, _ in fragments.values()}
        windows = {header.window for _, header, _ in fragments.values()}
        if banks and banks != {expected}:
            bench.error(f"{event.describe()}: banks {sorted(banks)} in its fragments, expected {expected}")
        expected_window = window_of.get(expected, 8 if after_evid(event.evid, swap_to_zero) else 7)
        if windows and windows != {expected_window}:
            bench.error(f"{event.describe()}: windows {sorted(windows)}, expected {expected_window}")
        banks_seen |= banks
    if banks_seen != {0, 1}:
        bench.error(f"fragments used banks {sorted(banks_seen)}, the test needs both")
    bench.finish(minimum_fragments=config.links * 40)


# busy ignored, accepts lost
@cocotb.test()
async def accepts_lost(dut):
    """A trigger that ignores busy overruns the accept queue while TREADY is low."""
    bench = Bench(dut, Scenario(seed=73, crossings=1500, honor_busy=False))
    recorder = Recorder(bench)
    await bench.bring_up()
    timing = bench.timing

    first = bench.plan_from()
    burst = 48
    for index in range(burst):
        timing.request(first + index)
    for index in range(12):
        timing.request(first + 240 + 5 * index)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 2)
    hold_first = timing.crossing
    bench.daq.hold(bench.edge, bench.edge + 8 * 200)
    await bench.run_until_crossing(first + 320)
    await bench.drain()

    # which accepts were queued, seen from the fragments
    issued = [evid for _, _, evid in timing.issued]
    seen = {}
    for _, header, _ in recorder.fragments:
        seen.setdefault(header.evid, []).append(header)
    lost = [evid for evid in issued if evid not in seen]

    # every link empties its share of the queue into its own derandomizer, whose windows are all written
    queued = [index for index, evid in enumerate(issued[:burst]) if evid in seen]
    dut._log.info(f"accepts of the burst that were queued: {queued}")
    if len(queued) < QUEUE_DEPTH + DERAND_EVENTS:
        bench.error(f"{len(queued)} of {burst} back-to-back accepts were queued, the queue and the derandomizers hold {QUEUE_DEPTH + DERAND_EVENTS}")
    for evid, headers in seen.items():
        if len(headers) != bench.config.links:
            bench.error(f"evid 0x{evid:06x} has {len(headers)} fragments, every link is live")
    for previous, evid in zip([None] + issued, issued):
        if evid not in seen:
            continue
        expected = previous is not None and previous not in seen
        for header in seen[evid]:
            if bool(header.flags & EV_ACCEPTS_LOST) != expected:
                bench.error(f"link {header.link} evid 0x{evid:06x}: accepts-lost flag {int(not expected)}, expected {int(expected)}")

    dut._log.info(f"{len(issued)} accepts, {len(lost)} lost")
    if not lost:
        bench.error("no accept was lost")
    await read_checked(bench, REG_ACCEPTS_LOST, len(lost), 0xFFFFFFFF, "ACCEPTS_LOST")
    await read_checked(bench, REG_ACCEPTS, len(issued) - len(lost), 0xFFFFFFFF, "ACCEPTS")
    await read_checked(bench, REG_STICKY, 0x2, 0x2, "STICKY accept lost")
    await bench.write(REG_STICKY, 0x2)
    await read_checked(bench, REG_STICKY, 0x0, 0x2, "STICKY after its accept-lost bit was cleared")
    await bench.check_registers()

    stalled = range(hold_first, hold_first + 200)
    if not any(timing.busy_seen.get(crossing) for crossing in stalled):
        bench.error("busy_o never rose while the queue overflowed")
    quiet = [link for link, cycles in enumerate(bench.link_busy_seen) if not cycles]
    if quiet:
        bench.error(f"link_busy_o never rose for links {quiet}")
    bench.finish(minimum_fragments=bench.config.links * 20)


def run_review(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_review",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_long_stall():
    run_review(DEFAULT, "long_stall", 51)


def test_stall_past_counter_half():
    run_review(SMALLEST, "stall_past_counter_half", 53)


def test_enable_with_new_delay():
    run_review(DEFAULT, "enable_with_new_delay", 57)


def test_lost_and_extra_strobe():
    run_review(DEFAULT, "lost_and_extra_strobe", 59)


def test_error_flood_rejoin():
    run_review(DEFAULT, "error_flood_rejoin", 61)


def test_negative_and_small_pulses():
    run_review(DEFAULT, "negative_and_small_pulses", 67)


def test_bank_swap_in_traffic():
    run_review(DEFAULT, "bank_swap_in_traffic", 71)


def test_accepts_lost():
    run_review(DEFAULT, "accepts_lost", 73)
