from collections import deque
from dataclasses import dataclass

from model.filter_model import Coef, reconstruct

XING_MOD = 1 << 16
EVID_MOD = 1 << 24
WORD_MASK = (1 << 128) - 1
COUNTER_MASK = 0xFFFFFFFF

RING_REACH = 510
QUEUE_DEPTH = 16
DERAND_EVENTS = 8
JOIN_SPAN = 1024
STROBE_ERROR_SPAN = 512
STROBE_PERIOD = 8
HEADER_MARKER = 0xA5
AXI_BITS = 128
STAGING_WORDS = 20

# event flags, header bits 103:96
EV_FRAME_ERROR = 1 << 0
EV_BCID_MISMATCH = 1 << 1
EV_MISSING = 1 << 2
EV_WINDOW_LOST = 1 << 3
EV_EVID_JUMP = 1 << 4
EV_ACCEPTS_LOST = 1 << 5
EV_RAW_DROPPED = 1 << 6
EV_STROBE_ERROR = 1 << 7
ROW_FLAGS = EV_FRAME_ERROR | EV_BCID_MISMATCH | EV_MISSING

# channel flags, record bits 11:4
CH_RAW_SENT = 1 << 6
CH_RAW_DROPPED = 1 << 7

# global registers
REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_ORBIT = 0x00C
REG_AMP_MIN = 0x010
REG_BUSY_LEVEL = 0x014
REG_SWAP_EVID = 0x018
REG_SWAP_CTRL = 0x01C
REG_STATUS = 0x020
REG_STICKY = 0x024
REG_LIVE = 0x028
REG_LINK_BUSY = 0x02C
REG_BANK_COUNT = 0x030
REG_BANK_WINDOW = (0x040, 0x044)
REG_COEF_CMD = 0x050
REG_STAGING = 0x080
REG_ACCEPTS = 0x100
REG_ACCEPTS_LOST = 0x104
REG_EVID_MISMATCH = 0x108
REG_TIMING_ERRORS = 0x10C

# per-link registers, at LINK_BASE + LINK_STRIDE * link
LINK_BASE = 0x400
LINK_STRIDE = 0x40
REG_LINK_CTRL = 0x00
REG_LINK_HEALTH = 0x04
REG_LINK_STUCK = 0x08
REG_LINK_SCHED = 0x0C
REG_LINK_RAW = 0x10
REG_LINK_STATUS = 0x14
REG_LINK_CLEAN = 0x18
REG_EVENTS = 0x20
REG_ERRORS = 0x24
REG_BUSY_XINGS = 0x28
REG_RAW_DROPPED = 0x2C

ID_VALUE = 0x53434844
COEF_STORE = 1
COEF_LOAD = 2

# an accept up to one interval before a health change, or a few cycles after it, may see either
# state, because the specification fixes the crossing of a score update but not its cycle
HEALTH_SLACK_BEFORE = STROBE_PERIOD + 1
HEALTH_SLACK_AFTER = 4
# a delay write holds off a rejoin by a strobe in its completing cycle or the two cycles before it
DELAY_REJOIN_HOLD = 2

# cycles that a register read may lag the event that changes it
READ_LAG = 16

# cycles after a write of CTRL or BUSY_LEVEL in which the rise of busy after an accept is not judged
BUSY_SETTLE = 24

# the shortest orbit that ORBIT takes
ORBIT_MIN = 16

# cycles that the idle state of a bank may lag a change of the enable or the arm
IDLE_LAG = 4

# strobes kept to judge the window-lost outcome of copies that met a strobe closer than the period
FAST_STROBES_KEPT = 4096


def sdiff16(a: int, b: int) -> int:
    return ((a - b + (XING_MOD >> 1)) % XING_MOD) - (XING_MOD >> 1)


def to_signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def popcount(value: int) -> int:
    return bin(value).count("1")


def tri_and(*values):
    if any(value is False for value in values):
        return False
    if all(value is True for value in values):
        return True
    return None


def tri_or(*values):
    if any(value is True for value in values):
        return True
    if all(value is False for value in values):
        return False
    return None


@dataclass(frozen=True)
class BuildConfig:
    links: int = 16
    channels: int = 12
    max_window: int = 9
    sample_width: int = 10
    pipelines: int = 2
    record_fifo_depth: int = 64
    raw_fifo_depth: int = 64

    @property
    def frame_width(self) -> int:
        return self.channels * self.sample_width + 8

    @property
    def record_words(self) -> int:
        return (self.channels + 1) // 2

    @property
    def fragment_words(self) -> int:
        return 1 + self.record_words

    @property
    def sample_mask(self) -> int:
        return (1 << self.sample_width) - 1

    def parameters(self) -> dict:
        return {
            "LINKS": self.links,
            "CHANNELS": self.channels,
            "MAX_WINDOW": self.max_window,
            "SAMPLE_W": self.sample_width,
            "PIPES": self.pipelines,
            "REC_DEPTH": self.record_fifo_depth,
            "RAW_DEPTH": self.raw_fifo_depth,
        }


def coef_from_halfwords(values: list[int]) -> Coef:
    signed = [to_signed(value, 16) for value in values]
    return Coef(
        a=signed[0:9],
        b=signed[9:18],
        g=signed[18:27],
        h=signed[27:36],
        k1=signed[36],
        k2=signed[37],
        calib=values[38] & 0xFFFF,
        threshold=signed[39],
    )


def halfwords_from_coef(coef: Coef) -> list[int]:
    values = list(coef.a) + list(coef.b) + list(coef.g) + list(coef.h)
    values += [coef.k1, coef.k2, coef.calib, coef.threshold]
    return [value & 0xFFFF for value in values]


def staging_from_coef(coef: Coef) -> list[int]:
    values = halfwords_from_coef(coef)
    return [values[2 * word] | (values[2 * word + 1] << 16) for word in range(STAGING_WORDS)]


def pack_samples(samples: list[list[int]], sample_width: int) -> list[int]:
    stream = 0
    position = 0
    for channel_samples in samples:
        for sample in channel_samples:
            stream |= sample << position
            position += sample_width
    words = (position + AXI_BITS - 1) // AXI_BITS
    return [(stream >> (AXI_BITS * word)) & WORD_MASK for word in range(words)]


@dataclass
class Header:
    marker: int
    link: int
    window: int
    channels: int
    bank: int
    reserved_hi: int
    flags: int
    evid: int
    bcid: int
    raw_mask: int
    raw_words: int
    reserved_lo: int
    live: int

    @classmethod
    def unpack(cls, word: int) -> "Header":
        return cls(
            marker=(word >> 120) & 0xFF,
            link=(word >> 116) & 0xF,
            window=(word >> 112) & 0xF,
            channels=(word >> 108) & 0xF,
            bank=(word >> 107) & 0x1,
            reserved_hi=(word >> 104) & 0x7,
            flags=(word >> 96) & 0xFF,
            evid=(word >> 72) & 0xFFFFFF,
            bcid=(word >> 60) & 0xFFF,
            raw_mask=(word >> 48) & 0xFFF,
            raw_words=(word >> 40) & 0xFF,
            reserved_lo=(word >> 16) & 0xFFFFFF,
            live=word & 0xFFFF,
        )


def pack_record(energy: int, phase: int, quality: int, flags: int, channel: int) -> int:
    return (
        ((energy & 0xFFFFF) << 44)
        | ((phase & 0xFFFF) << 28)
        | ((quality & 0xFFFF) << 12)
        | ((flags & 0xFF) << 4)
        | (channel & 0xF)
    )


# keeps its recent values, because a register read may lag the increment
class Counter:

    def __init__(self):
        self.history = [(-1, 0)]

    @property
    def value(self) -> int:
        return self.history[-1][1]

    def add(self, edge: int, amount: int = 1):
        self.history.append((edge, (self.value + amount) & COUNTER_MASK))
        if len(self.history) > 256:
            del self.history[:128]

    def set(self, edge: int, value: int):
        self.history.append((edge, value))

    def values_since(self, edge: int) -> set:
        values = set()
        for changed, value in reversed(self.history):
            values.add(value)
            if changed <= edge:
                break
        return values


class LinkModel:
    def __init__(self, index: int):
        self.index = index
        self.rows = {}
        self.reset()

    def reset(self):
        self.enable = False
        self.force = False
        self.auto_rejoin = True
        self.delay = 0
        self.error_weight = 0x10
        self.error_limit = 0x100
        self.stuck_limit = 0x40
        self.rejoin_count = 0x100
        self.weight = 1
        self.raw_rate = 4
        self.raw_burst = 0x800
        self.clear_health()
        self.frames = []
        self.rows = {}
        self.status = Counter()
        self.clean = Counter()
        self.events = Counter()
        self.errors = Counter()
        self.raw_dropped = Counter()
        self.raw_gain_quarters = 0
        self.raw_burst_max = self.raw_burst
        self.raw_shipped_bits = 0
        self.raw_channels_shipped = 0
        self.raw_channels_dropped = 0
        self.lost_windows = 0
        self.uncertain_until = -1
        self.health_changes = []
        self.first_row = 0

    def clear_health(self):
        self.quarantined = False
        self.cause_forced = False
        self.cause_stuck = False
        self.cause_score = False
        self.score = 0
        self.clean_run = 0
        self.missing_run = 0
        self.joining = False
        self.clean_since = 0
        self.rejoin_undo = None

    @property
    def active(self) -> bool:
        return self.enable and not self.quarantined

    def status_value(self) -> int:
        return (
            int(self.active)
            | (int(self.quarantined) << 1)
            | (int(self.joining) << 2)
            | (int(self.cause_forced) << 4)
            | (int(self.cause_stuck) << 5)
            | (int(self.cause_score) << 6)
            | (self.score << 16)
        )

    def ctrl_value(self) -> int:
        return int(self.enable) | (int(self.force) << 1) | (int(self.auto_rejoin) << 2) | (self.delay << 8)


class Event:
    def __init__(self, number: int):
        self.number = number
        self.edge = 0
        self.crossing = 0
        self.evid = 0
        self.bcid = 0
        self.start = 0
        self.window = 7
        self.offset = -3
        self.bank = 0
        self.coefs = {}
        self.amp_mins = set()
        self.live = []
        self.delays = []
        self.first_rows = []
        self.numbering = 0
        self.queued = None
        self.evid_jump = False
        self.strobe_error = False
        self.early = False
        self.split_links = set()
        self.seen = {}
        self.absent = set()
        self.mask_resolved = False

    def live_mask(self) -> int:
        return sum(1 << link for link, live in enumerate(self.live) if live)

    def describe(self) -> str:
        return f"event {self.number} (evid 0x{self.evid:06x}, bcid {self.bcid}, edge {self.edge})"


class RodModel:
    def __init__(self, config: BuildConfig, prompt_read: bool = False, raw_drop_allowed: bool = True):
        self.config = config
        self.prompt_read = prompt_read
        self.raw_drop_allowed = raw_drop_allowed
        self.links = [LinkModel(link) for link in range(config.links)]
        self.errors = []
        self.edge = 0
        self.crossing = -1
        self.version = 0
        self.reset_state()

    # reset
    def reset_state(self):
        for link in self.links:
            link.reset()
        self.in_reset = False
        self.started = False
        self.strobe_edge = None
        self.strobe_bcid = 0
        self.announced_evid = 0
        self.irregular_crossing = None
        self.numbering = 0
        self.enable = False
        self.orbit = 3564
        self.amp_min = 8
        self.bank_min = [{8}, {8}]
        self.bank_min_behind = [False, False]
        self.idle_drop = None
        self.fast_strobes = deque(maxlen=FAST_STROBES_KEPT)
        self.link_busy_level = 10
        self.queue_busy_level = 12
        self.busy_write_edge = None
        self.busy_rise = None
        self.swap_evid = 0
        self.swap_armed = False
        self.active_bank = 0
        default_window = min(7, self.config.max_window)
        self.bank_window = [(default_window, -3), (default_window, -3)]
        self.coef_cmd = 0
        self.staging = [0] * STAGING_WORDS
        self.staging_known = [True] * STAGING_WORDS
        self.banks = [{}, {}]
        self.sticky = Counter()
        self.accepts = Counter()
        self.accepts_lost = Counter()
        self.evid_mismatch = Counter()
        self.timing_errors = Counter()
        self.active_bank_history = Counter()
        self.events = []
        self.pending = [deque() for _ in self.links]
        self.fragments_seen = 0
        self.live_unjudged = 0
        self.lost_unjudged = 0

    # called for every edge at which the block is held in reset
    def reset(self, edge: int):
        self.version += 1
        if not self.in_reset:
            self.reset_state()
        self.in_reset = True
        self.edge = edge

    def leave_reset(self):
        self.in_reset = False

    def error(self, message: str):
        self.errors.append(f"edge {self.edge}: {message}")

    # cycle
    # inputs sampled at one rising edge, frames as (link, data, error)
    def step(self, edge, strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid, frames):
        self.edge = edge
        if self.in_reset:
            return
        if strobe or accept:
            self.version += 1
        if strobe:
            self.on_strobe(strobe_bcid, strobe_evid)
        if frames and self.started:
            for link, data, error in frames:
                self.links[link].frames.append((data, error))
        if accept:
            self.on_accept(accept_bcid, accept_evid)

    def on_strobe(self, bcid: int, evid: int):
        edge = self.edge
        if self.started:
            irregular = edge - self.strobe_edge != STROBE_PERIOD or bcid != (self.strobe_bcid + 1) % self.orbit
            if edge - self.strobe_edge < STROBE_PERIOD:
                self.fast_strobes.append((edge, self.crossing + 1))
            for link in self.links:
                self.close_interval(link)
            self.crossing += 1
            if irregular:
                self.irregular_crossing = self.crossing
                self.numbering += 1
                self.timing_errors.add(edge)
                self.mark_spanning_windows()
                self.sticky.set(edge, self.sticky.value | 1)
        else:
            self.started = True
            self.crossing += 1
            for link in self.links:
                link.frames = []
        self.strobe_edge = edge
        self.strobe_bcid = bcid
        self.announced_evid = evid

        for link in self.links:
            if link.joining and sdiff16(self.crossing, link.clean_since) >= JOIN_SPAN:
                link.joining = False
                link.status.set(edge, link.status_value())
            link.raw_gain_quarters += link.raw_rate

    # a queued window was found in the old numbering, and the rows of link l from R - D_l on are
    # written from frames that arrive after the irregular strobe
    def mark_spanning_windows(self):
        for link, queue in enumerate(self.pending):
            delay = self.links[link].delay
            for event in queue:
                if event.early:
                    continue
                if event.queued is not False and sdiff16(event.start + event.window - 1 + delay, self.crossing) >= 0:
                    event.split_links.add(link)

    def strobe_error_of(self, event: Event, link: int) -> bool:
        return event.strobe_error or link in event.split_links

    def close_interval(self, link: LinkModel):
        config = self.config
        crossing = self.crossing - link.delay
        frames = link.frames
        link.frames = []
        if frames:
            data, error = frames[0]
            expected_byte = (self.strobe_bcid - link.delay) % self.orbit & 0xFF
            bcid_byte = (data >> (config.channels * config.sample_width)) & 0xFF
            status = int(bool(error)) | (int(bcid_byte != expected_byte) << 1)
        else:
            data = None
            status = EV_MISSING
        link.rows[crossing] = (data, status, self.numbering)
        stale = crossing - 4096
        if stale in link.rows:
            del link.rows[stale]

        if not link.enable:
            return
        errored = status != 0 or len(frames) > 1
        was_active = link.active
        edge = self.edge
        if errored:
            link.errors.add(edge)
            link.score = min(link.score + link.error_weight, link.error_limit)
            link.clean_run = 0
        else:
            link.score = max(link.score - 1, 0)
            link.clean_run = min(link.clean_run + 1, 0xFFFF)

        # the clamp to the limit applies at every crossing, so a lowered limit takes the score down
        link.score = min(link.score, link.error_limit)
        link.missing_run = link.missing_run + 1 if status & EV_MISSING else 0

        score_cause = link.error_limit != 0 and link.score >= link.error_limit
        stuck_cause = link.stuck_limit != 0 and link.missing_run >= link.stuck_limit
        if score_cause or stuck_cause or link.force:
            link.quarantined = True
            link.cause_score |= score_cause
            link.cause_stuck |= stuck_cause
            link.cause_forced |= link.force
        elif link.quarantined and link.auto_rejoin and link.clean_run >= max(link.rejoin_count, 1):
            link.rejoin_undo = (edge, link.score, link.cause_forced, link.cause_stuck, link.cause_score, link.joining, link.clean_since)
            link.quarantined = False
            link.cause_forced = link.cause_stuck = link.cause_score = False
            link.score = 0
            link.clean_since = crossing - link.clean_run + 1

            # K - S after this strobe is the clean run plus the delay, so a run of 1,024 or more
            # leaves the joining bit clear, also past the range of a 16-bit difference
            link.joining = link.clean_run + link.delay < JOIN_SPAN
        link.status.set(edge, link.status_value())
        link.clean.set(edge, self.clean_value(link))
        if link.active != was_active:
            self.health_changed(link)

    def clean_value(self, link: LinkModel) -> int:
        return (link.clean_run & 0xFFFF) | ((link.clean_since % XING_MOD) << 16)

    def health_changed(self, link: LinkModel, until: int | None = None, look_back: bool = True):
        edge = self.edge
        link.uncertain_until = max(link.uncertain_until, until if until is not None else edge + HEALTH_SLACK_AFTER)
        if not look_back:
            return
        for event in reversed(self.events):
            if event.edge < edge - HEALTH_SLACK_BEFORE:
                break
            if link.index not in event.seen and event.live[link.index] is not None:
                self.make_live_unknown(event, link.index)

    def make_live_unknown(self, event: Event, link: int):
        self.live_unjudged += 1
        was_pending = event.live[link] is True
        event.live[link] = None
        if not was_pending and event.queued is not False:
            self.insert_pending(link, event)

    def insert_pending(self, link: int, event: Event):
        queue = self.pending[link]
        position = len(queue)
        while position > 0 and queue[position - 1].number > event.number:
            position -= 1
        queue.insert(position, event)

    # accepts
    def on_accept(self, bcid: int, evid: int):
        if not self.enable:
            return
        edge = self.edge
        event = Event(len(self.events))
        event.edge = edge
        event.early = not self.started
        event.crossing = self.crossing
        event.evid = evid
        event.bcid = bcid
        self.follow_amp_min()

        distance = self.strobe_bcid - bcid
        if distance < 0:
            distance += self.orbit
        accepted = self.crossing - distance

        # queue space
        upper, lower = self.queue_bounds()
        if lower >= QUEUE_DEPTH:
            event.queued = False
        elif upper < QUEUE_DEPTH:
            event.queued = True
        else:
            event.queued = None

        # bank and swap
        bank = self.active_bank
        if self.swap_armed and (evid - self.swap_evid) % EVID_MOD < EVID_MOD // 2:
            if event.queued is None:
                self.error("a swap is armed while the queue may be full; the model cannot follow it")
            if event.queued is not False:
                bank ^= 1
                self.active_bank = bank
                self.swap_armed = False
                self.active_bank_history.set(edge, bank)
        event.bank = bank
        event.amp_mins = set(self.bank_min[bank])
        event.window, event.offset = self.bank_window[bank]
        event.coefs = self.banks[bank]
        event.start = accepted + event.offset

        # before the first strobe there is no crossing, so the event is lost and nothing is compared
        event.numbering = self.numbering
        event.evid_jump = evid != self.announced_evid and not event.early
        event.strobe_error = (
            not event.early
            and self.irregular_crossing is not None
            and self.crossing - self.irregular_crossing < STROBE_ERROR_SPAN
            and sdiff16(event.start, self.irregular_crossing) < 0
        )

        # live mask
        for link in self.links:
            live = link.active and (event.early or not link.joining or sdiff16(event.start, link.clean_since) >= 0)
            if edge <= link.uncertain_until:
                event.live.append(None)
                self.live_unjudged += 1
            else:
                event.live.append(live)
            event.delays.append(link.delay)
            event.first_rows.append(link.first_row)
        self.events.append(event)

        # only queued accepts are compared
        if event.evid_jump and event.queued is not False:
            self.evid_mismatch.add(edge)
            self.sticky.set(edge, self.sticky.value | 4)
        if event.queued is False:
            self.record_drop()
        elif event.queued is True:
            self.accepts.add(edge)
        if event.queued is not False:
            for link, live in enumerate(event.live):
                if live is not False:
                    self.pending[link].append(event)
        self.busy_rise = self.rise_after_accept()
        self.follow_amp_min()

    def record_drop(self):
        self.accepts_lost.add(self.edge)
        self.sticky.set(self.edge, self.sticky.value | 2)

    def outstanding_events(self) -> list:
        numbers = set()
        for queue in self.pending:
            for event in queue:
                numbers.add(event.number)
        return [self.events[number] for number in sorted(numbers)]

    # an event that no link is live for still holds its entry until every link has passed it,
    # so the upper bound counts every event from the oldest outstanding one, or else those of
    # the last few crossings.
    def queue_bounds(self) -> tuple[int, int]:
        outstanding = self.outstanding_events()
        if outstanding:
            oldest = outstanding[0].number
        else:
            oldest = len(self.events)
            while oldest > 0 and self.events[oldest - 1].edge >= self.edge - 4 * STROBE_PERIOD:
                oldest -= 1
        upper = sum(1 for event in self.events[oldest:] if event.queued is not False)
        capacity = self.link_capacity()
        held = set()
        for link, queue in enumerate(self.pending):
            certain = [event for event in queue if event.live[link] is True and event.queued is True]
            for position, event in enumerate(certain):
                if position >= capacity or not self.window_written(event, link):
                    held.add(event.number)
        held.update(event.number for event in self.unpassed_events())
        return upper, len(held)

    # Entries leave the queue in order once every link has passed them, and no link passes a live
    # entry before its window is written, so every queued event from the oldest such entry on is
    # still in the queue.
    def unpassed_events(self) -> list:
        oldest = None
        for link, queue in enumerate(self.pending):
            waiting = self.first_unwritten(link, queue)
            if waiting is not None and (oldest is None or waiting < oldest):
                oldest = waiting
        if oldest is None:
            return []
        return [event for event in self.events[oldest:] if event.queued is True]

    def first_unwritten(self, link: int, queue) -> int | None:
        for event in queue:
            if event.live[link] is True and event.queued is True and not self.window_written(event, link):
                return event.number
        return None

    # events that the link has certainly not passed, which count in its occupancy
    def link_floor(self, link: int) -> int:
        queue = self.pending[link]
        waiting = self.first_unwritten(link, queue)
        if waiting is None:
            return 0
        return sum(
            1 for event in queue if event.number >= waiting and event.live[link] is True and event.queued is True
        )

    # (cycle, queue entries, links) in which busy_o and those bits of link_busy_o must be high,
    # because the accept just taken brought the queue or an active link's occupancy to its level
    def rise_after_accept(self):
        if not self.enable or self.in_reset:
            return None
        if self.busy_write_edge is not None and self.edge - self.busy_write_edge < BUSY_SETTLE:
            return None
        links = set()
        if self.link_busy_level:
            for index, link in enumerate(self.links):
                if link.active and self.edge > link.uncertain_until and self.link_floor(index) >= self.link_busy_level:
                    links.add(index)
        entries = len(self.unpassed_events())
        if not links and entries < self.queue_busy_level:
            return None
        return self.edge + 1, entries, links

    # events of one link that can have left both its derandomizer and the accept queue
    def link_capacity(self) -> int:
        config = self.config
        return DERAND_EVENTS + config.record_fifo_depth // config.fragment_words + config.pipelines

    def window_written(self, event: Event, link: int) -> bool:
        if self.must_lose(event, link):
            return True
        last_row = event.start + event.window - 1
        return self.crossing - 1 - event.delays[link] >= last_row

    def must_lose(self, event: Event, link: int) -> bool:
        if event.early or self.strobe_error_of(event, link):
            return True
        return event.crossing - 2 - event.delays[link] - event.start > RING_REACH

    # bank state
    def bank_count_bounds(self, bank: int) -> tuple[int, int]:
        upper = 0
        lower = 0
        for link, queue in enumerate(self.pending):
            for event in queue:
                if event.bank != bank or event.queued is False:
                    continue
                upper += 1
                if event.live[link] is True and event.queued is True and not self.window_written(event, link):
                    lower += 1
        return upper, lower

    def bank_idle(self, bank: int):
        counts = [self.bank_count_bounds(index) for index in (0, 1)]
        zero = [True if upper == 0 else (False if lower > 0 else None) for upper, lower in counts]
        disabled_and_drained = tri_and(not self.enable, zero[0], zero[1])
        unused = tri_and(bank != self.active_bank, not self.swap_armed, zero[bank])
        return tri_or(disabled_and_drained, unused)

    # A bank takes AMP_MIN in every cycle in which it is idle. The model settles it wherever the
    # idle state can change, and keeps every value that a bank may have taken while it is unsure.
    def follow_amp_min(self):
        for bank in (0, 1):
            if not self.bank_min_behind[bank]:
                continue
            idle = self.bank_idle(bank)
            if idle is False and self.idle_drop is not None:
                edge, before = self.idle_drop
                if self.edge - edge <= IDLE_LAG and before[bank] is not False:
                    idle = None
            if idle is True:
                self.bank_min[bank] = {self.amp_min}
                self.bank_min_behind[bank] = False
            elif idle is None:
                self.bank_min[bank] = self.bank_min[bank] | {self.amp_min}

    # the minimums of the event that reproduce every record of the fragment, or all of them if none does
    def settle_amp_min(self, event: Event, channel_samples: list, words: list, link: int) -> int:
        config = self.config
        matching = []
        for amp_min in sorted(event.amp_mins):
            same = True
            for channel in range(config.channels):
                coef = event.coefs[(link, channel)]
                result = reconstruct(channel_samples[channel], event.window, config.sample_width, coef, amp_min)
                expected = pack_record(result.energy, result.phase, result.quality, result.flags, channel)
                word = words[1 + channel // 2] if 1 + channel // 2 < len(words) else 0
                seen = (word >> (64 * (channel % 2))) & ((1 << 64) - 1)
                if (seen ^ expected) & ~((CH_RAW_SENT | CH_RAW_DROPPED) << 4):
                    same = False
                    break
            if same:
                matching.append(amp_min)
        if matching:
            event.amp_mins = set(matching)
        return matching[0] if matching else min(event.amp_mins)

    # fragments
    def check_fragment(self, words: list[int], edge: int) -> bool:
        self.edge = edge
        self.version += 1
        config = self.config
        header = Header.unpack(words[0])
        name = f"fragment of link {header.link} evid 0x{header.evid:06x}"
        if header.marker != HEADER_MARKER:
            self.error(f"{name}: marker 0x{header.marker:02x}")
            return False
        if header.link >= config.links:
            self.error(f"{name}: link number out of range")
            return False
        self.fragments_seen += 1

        event = self.match_event(header)
        if event is None:
            return False
        link = self.links[header.link]
        event.seen[header.link] = edge
        if event.queued is None:
            self.accepts.add(edge)
        event.queued = True
        event.live[header.link] = True
        self.resolve_mask(event, header)

        ok = True
        expected_words = config.fragment_words + header.raw_words
        if len(words) != expected_words:
            self.error(f"{name}: {len(words)} words, header and records need {expected_words}")
            ok = False
        for field_name, seen, expected in (
            ("window", header.window, event.window),
            ("channels", header.channels, config.channels),
            ("bank", header.bank, event.bank),
            ("bcid", header.bcid, event.bcid),
            ("reserved bits 106:104", header.reserved_hi, 0),
            ("reserved bits 39:16", header.reserved_lo, 0),
        ):
            if seen != expected:
                self.error(f"{name}: {field_name} {seen}, expected {expected}")
                ok = False

        # window lost
        lost = bool(header.flags & EV_WINDOW_LOST)
        may_lose, must_lose = self.lost_bounds(event, header.link)
        self.lost_unjudged += int(may_lose and not must_lose)
        if lost and not may_lose:
            self.error(f"{name}: window lost although the window was at most {RING_REACH} crossings old when it left")
            ok = False
        if not lost and must_lose:
            self.error(f"{name}: window lost flag missing")
            ok = False

        samples = self.window_samples(event, header.link, lost)
        if samples is None:
            return False
        channel_samples, row_flags = samples

        # expected header flags
        expected_flags = row_flags
        care = 0xFF & ~(EV_RAW_DROPPED | EV_WINDOW_LOST)
        if event.evid_jump:
            expected_flags |= EV_EVID_JUMP
        if self.strobe_error_of(event, header.link):
            expected_flags |= EV_STROBE_ERROR
        accepts_lost = self.accepts_lost_flag(event)
        if accepts_lost is None:
            care &= ~EV_ACCEPTS_LOST
        elif accepts_lost:
            expected_flags |= EV_ACCEPTS_LOST
        if (header.flags ^ expected_flags) & care:
            self.error(f"{name}: flags 0x{header.flags:02x}, expected 0x{expected_flags:02x} under mask 0x{care:02x}")
            ok = False

        # records
        for channel in range(config.channels):
            if (header.link, channel) not in event.coefs:
                self.error(f"{name}: bank {event.bank} has no coefficients loaded for channel {channel}")
                return False
        amp_min = self.settle_amp_min(event, channel_samples, words, header.link)
        results = []
        for channel in range(config.channels):
            coef = event.coefs[(header.link, channel)]
            results.append(reconstruct(channel_samples[channel], event.window, config.sample_width, coef, amp_min))

        requested = 0
        for channel, result in enumerate(results):
            if result.raw_request:
                requested |= 1 << channel
        if header.raw_mask & ~requested:
            self.error(f"{name}: raw mask 0x{header.raw_mask:03x} ships channels without a raw request (0x{requested:03x})")
            ok = False
        dropped = requested & ~header.raw_mask
        if dropped and not self.raw_drop_allowed:
            self.error(f"{name}: raw data of channels 0x{dropped:03x} dropped although credit and buffer room were ample")
            ok = False
        if bool(header.flags & EV_RAW_DROPPED) != bool(dropped):
            self.error(f"{name}: raw-dropped header flag disagrees with the records (dropped mask 0x{dropped:03x})")
            ok = False

        for channel, result in enumerate(results):
            flags = result.flags
            if header.raw_mask >> channel & 1:
                flags |= CH_RAW_SENT
            if dropped >> channel & 1:
                flags |= CH_RAW_DROPPED
            expected = pack_record(result.energy, result.phase, result.quality, flags, channel)
            word = words[1 + channel // 2] if 1 + channel // 2 < len(words) else 0
            seen = (word >> (64 * (channel % 2))) & ((1 << 64) - 1)
            if seen != expected:
                self.error(
                    f"{name}: channel {channel} record 0x{seen:016x}, expected 0x{expected:016x} "
                    f"(samples {channel_samples[channel][:event.window]})"
                )
                ok = False
        if config.channels % 2 and len(words) > config.record_words:
            if words[config.record_words] >> 64:
                self.error(f"{name}: upper half of the last record word is not zero")
                ok = False

        # raw words
        shipped = [
            channel_samples[channel][: event.window] for channel in range(config.channels) if header.raw_mask >> channel & 1
        ]
        raw_expected = pack_samples(shipped, config.sample_width)
        if header.raw_words != len(raw_expected):
            self.error(f"{name}: raw word count {header.raw_words}, the raw mask needs {len(raw_expected)}")
            ok = False
        raw_seen = words[config.fragment_words :]
        for index, (seen, expected) in enumerate(zip(raw_seen, raw_expected)):
            if seen != expected:
                self.error(f"{name}: raw word {index} 0x{seen:032x}, expected 0x{expected:032x}")
                ok = False

        # raw credit
        link.raw_shipped_bits += len(shipped) * event.window * config.sample_width
        allowance = 4 * link.raw_burst_max + link.raw_gain_quarters
        if 4 * link.raw_shipped_bits > allowance:
            self.error(f"{name}: link shipped {link.raw_shipped_bits} raw bits, its credit allows {allowance / 4:.0f}")
            ok = False
        link.raw_channels_shipped += len(shipped)
        link.raw_channels_dropped += popcount(dropped)
        link.lost_windows += int(lost)
        if dropped:
            link.raw_dropped.add(edge, popcount(dropped))
        link.events.add(edge)
        self.follow_amp_min()
        return ok

    def match_event(self, header: Header):
        queue = self.pending[header.link]
        name = f"fragment of link {header.link} evid 0x{header.evid:06x}"
        skipped = []
        while queue:
            event = queue[0]
            if event.queued is False:
                queue.popleft()
                continue
            if event.evid == header.evid and event.bcid == header.bcid:
                queue.popleft()
                for missed in skipped:
                    self.error(f"{name}: arrived before the fragment of {missed.describe()}")
                return event
            queue.popleft()
            if event.live[header.link] is True and event.queued is True:
                skipped.append(event)
                continue
            event.absent.add(header.link)
            if event.live[header.link] is True:
                self.resolve_dropped(event)
            elif event.queued is True:
                event.live[header.link] = False
        for missed in skipped:
            self.insert_pending(header.link, missed)
        self.error(f"{name}: no outstanding event of this link matches it")
        return None

    def resolve_dropped(self, event: Event):
        if event.seen:
            self.error(f"{event.describe()}: fragments of some links arrived, none of link {sorted(event.absent)}")
            return
        event.queued = False
        self.record_drop()

    def resolve_mask(self, event: Event, header: Header):
        name = f"fragment of link {header.link} evid 0x{header.evid:06x}"
        if header.live >> self.config.links:
            self.error(f"{name}: live mask 0x{header.live:04x} names links that are not built")
        if event.mask_resolved:
            if header.live != event.live_mask():
                self.error(f"{name}: live mask 0x{header.live:04x}, earlier fragments gave 0x{event.live_mask():04x}")
            return
        for link in range(self.config.links):
            bit = bool(header.live >> link & 1)
            live = event.live[link]
            if live is None:
                if bit and link in event.absent:
                    self.error(f"{name}: live mask names link {link}, whose fragment was passed over")
                event.live[link] = bit
                if not bit and event in self.pending[link]:
                    self.pending[link].remove(event)
            elif live != bit:
                self.error(f"{name}: live bit of link {link} is {int(bit)}, expected {int(live)}")
                event.live[link] = bit
                if not bit and event in self.pending[link]:
                    self.pending[link].remove(event)
                if bit and link not in event.seen and event not in self.pending[link]:
                    self.insert_pending(link, event)
        event.mask_resolved = True

    def accepts_lost_flag(self, event: Event):
        if event.number == 0:
            return False
        previous = self.events[event.number - 1]
        if previous.queued is None:
            return None
        return not previous.queued

    # whether the window may be lost, and whether it must be, judged at the current crossing
    def lost_bounds(self, event: Event, link: int) -> tuple[bool, bool]:
        must = self.must_lose(event, link)
        may = must or sdiff16(self.crossing, event.start) > RING_REACH
        if self.prompt_read and not must:
            ready = max(event.crossing, event.start + event.window + event.delays[link])
            may = may and ready + 4 - event.start > RING_REACH

        # a strobe closer than the period after the accept and the last row's strobe leaves it open
        last_row_strobe = event.start + event.window + event.delays[link]
        may = may or any(edge >= event.edge and crossing >= last_row_strobe for edge, crossing in self.fast_strobes)
        return may, must

    def window_samples(self, event: Event, link_index: int, lost: bool):
        config = self.config
        window = event.window
        if lost:
            return [[0] * window for _ in range(config.channels)], 0
        link = self.links[link_index]
        samples = [[] for _ in range(config.channels)]
        flags = 0
        for crossing in range(event.start, event.start + window):
            row = link.rows.get(crossing)
            if row is None:
                if crossing > self.crossing - 1 - link.delay:
                    self.error(f"link {link_index} {event.describe()}: fragment left before row {crossing} was written")
                else:
                    self.error(f"link {link_index} {event.describe()}: row of crossing {crossing} is unknown to the model")
                return None
            data, status, numbering = row
            flags |= status
            if numbering != event.numbering:
                self.error(
                    f"link {link_index} {event.describe()}: row {crossing} was written across an irregular strobe "
                    f"from the accept, and the window is not lost"
                )
            if crossing < event.first_rows[link_index]:
                self.error(
                    f"link {link_index} {event.describe()}: the window reaches row {crossing}, written before the "
                    f"link's enable or delay change (first row {event.first_rows[link_index]})"
                )
            for channel in range(config.channels):
                if data is None:
                    samples[channel].append(0)
                else:
                    samples[channel].append((data >> (channel * config.sample_width)) & config.sample_mask)
        return samples, flags

    # end of test
    def outstanding(self) -> list[str]:
        missing = []
        for link, queue in enumerate(self.pending):
            for event in queue:
                if event.live[link] is True and event.queued is True:
                    missing.append(f"link {link} {event.describe()}")
        return missing

    def idle(self) -> bool:
        return not any(self.pending)

    # busy
    # True must be high, False must be low, None leaves the port free
    def busy_expectation(self):
        links = self.config.links
        if self.in_reset:
            return True, [True] * links
        upper, lower = self.queue_bounds()
        capacity = self.config.record_fifo_depth // self.config.fragment_words + self.config.pipelines
        link_busy = []
        for index in range(links):
            certain = sum(1 for event in self.pending[index] if event.live[index] is True and event.queued is True)
            floor = max(certain - capacity, self.link_floor(index))
            if upper < self.link_busy_level:
                link_busy.append(False)
            elif self.link_busy_level and floor >= self.link_busy_level:
                link_busy.append(True)
            else:
                link_busy.append(None)
        if not self.enable:
            combined = True
        elif any(busy and link.active for busy, link in zip(link_busy, self.links)):
            combined = True
        elif lower >= self.queue_busy_level:
            combined = True
        elif upper < self.queue_busy_level and all(busy is False for busy in link_busy):
            combined = False
        else:
            combined = None
        return combined, link_busy

    # registers
    def address_map(self, address: int):
        address &= 0xFFC
        if address >= LINK_BASE:
            link, offset = divmod(address - LINK_BASE, LINK_STRIDE)
            if link >= self.config.links:
                return None
            if offset in (REG_LINK_CTRL, REG_LINK_HEALTH, REG_LINK_STUCK, REG_LINK_SCHED, REG_LINK_RAW):
                return "rw", link, offset
            if offset in (REG_LINK_STATUS, REG_LINK_CLEAN, REG_EVENTS, REG_ERRORS, REG_BUSY_XINGS, REG_RAW_DROPPED):
                return "ro", link, offset
            return None
        if REG_STAGING <= address < REG_STAGING + 4 * STAGING_WORDS:
            return "rw", None, address
        if address in (REG_CTRL, REG_ORBIT, REG_AMP_MIN, REG_BUSY_LEVEL, REG_SWAP_EVID, REG_SWAP_CTRL, REG_COEF_CMD):
            return "rw", None, address
        if address in REG_BANK_WINDOW:
            return "rw", None, address
        if address == REG_STICKY:
            return "w1c", None, address
        if address in (
            REG_ID,
            REG_BUILD,
            REG_STATUS,
            REG_LIVE,
            REG_LINK_BUSY,
            REG_BANK_COUNT,
            REG_ACCEPTS,
            REG_ACCEPTS_LOST,
            REG_EVID_MISMATCH,
            REG_TIMING_ERRORS,
        ):
            return "ro", None, address
        return None

    # None when the answer depends on timing that the ports do not show
    def predict_error(self, write: bool, address: int, data: int, strobe: int):
        mapped = self.address_map(address)
        if mapped is None:
            return True
        kind, link, offset = mapped
        if not write:
            return False
        if kind == "ro" or strobe != 0xF:
            return True
        if link is not None:
            if offset == REG_LINK_CTRL and (data >> 8) & 0xF != self.links[link].delay:
                return self.delay_write_refused(link)
            return False
        if offset == REG_ORBIT:
            return (data & 0xFFF) < ORBIT_MIN
        if offset in REG_BANK_WINDOW:
            window = data & 0xF
            if not 5 <= window <= self.config.max_window:
                return True
            return self.negate(self.bank_idle(REG_BANK_WINDOW.index(offset)))
        if offset == REG_COEF_CMD:
            command = data & 0x3
            if command not in (COEF_STORE, COEF_LOAD):
                return True
            if (data >> 8) & 0xF >= self.config.links or (data >> 12) & 0xF >= self.config.channels:
                return True
            return self.negate(self.bank_idle((data >> 4) & 1))
        return False

    # A delay write waits until the link is inactive and its builder has read the window of every
    # event that it is live in. The read is certain to be pending while the window's last row is
    # unwritten, or while the event sits behind more events than the derandomizer and the record
    # FIFO reservations hold, and certain to be done once every fragment has left.
    def delay_write_refused(self, index: int):
        link = self.links[index]
        active = None if self.edge <= link.uncertain_until else link.active
        waiting = [
            event for event in self.pending[index] if event.live[index] is not False and event.queued is not False
        ]
        if not waiting:
            return active
        certain = [event for event in waiting if event.live[index] is True and event.queued is True]
        capacity = self.link_capacity()
        for position, event in enumerate(certain):
            if position >= capacity or not self.window_written(event, index):
                return True
        return tri_or(active, None)

    @staticmethod
    def negate(value):
        return None if value is None else not value

    def write(self, address: int, data: int):
        kind, link, offset = self.address_map(address)
        edge = self.edge
        self.version += 1
        if link is not None:
            self.write_link(self.links[link], offset, data)
            return
        if offset in (REG_CTRL, REG_SWAP_CTRL):
            self.follow_amp_min()
            self.idle_drop = (edge, [self.bank_idle(bank) for bank in (0, 1)])
        if offset in (REG_CTRL, REG_BUSY_LEVEL):
            self.busy_write_edge = edge
        if offset == REG_CTRL:
            enable = bool(data & 1)
            self.enable = enable
            if data & 2:
                self.clear_counters()
        elif offset == REG_ORBIT:
            self.orbit = data & 0xFFF
        elif offset == REG_AMP_MIN:
            self.amp_min = data & 0xFFFF
            self.bank_min_behind = [True, True]
        elif offset == REG_BUSY_LEVEL:
            self.link_busy_level = data & 0xF
            self.queue_busy_level = (data >> 8) & 0x1F
        elif offset == REG_SWAP_EVID:
            self.swap_evid = data & 0xFFFFFF
        elif offset == REG_SWAP_CTRL:
            if data & 1:
                self.swap_armed = True
        elif offset == REG_STICKY:
            self.sticky.set(edge, self.sticky.value & ~data & 0x7)
        elif offset in REG_BANK_WINDOW:
            self.bank_window[REG_BANK_WINDOW.index(offset)] = (data & 0xF, to_signed(data >> 8, 8))
        elif offset == REG_COEF_CMD:
            self.coef_cmd = data & 0xFF13
            self.coef_command(data)
        elif REG_STAGING <= offset < REG_STAGING + 4 * STAGING_WORDS:
            word = (offset - REG_STAGING) // 4
            self.staging[word] = data
            self.staging_known[word] = True
        self.follow_amp_min()

    def coef_command(self, data: int):
        bank = (data >> 4) & 1
        key = ((data >> 8) & 0xF, (data >> 12) & 0xF)
        if data & 0x3 == COEF_STORE:
            halfwords = []
            for word in self.staging:
                halfwords += [word & 0xFFFF, word >> 16 & 0xFFFF]
            contents = dict(self.banks[bank])
            if all(self.staging_known):
                contents[key] = coef_from_halfwords(halfwords)
            else:
                contents.pop(key, None)
            self.banks[bank] = contents
        else:
            coef = self.banks[bank].get(key)
            if coef is None:
                self.staging_known = [False] * STAGING_WORDS
            else:
                self.staging = staging_from_coef(coef)
                self.staging_known = [True] * STAGING_WORDS

    def write_link(self, link: LinkModel, offset: int, data: int):
        edge = self.edge
        if offset == REG_LINK_CTRL:
            if (data >> 8) & 0xF != link.delay:
                self.undo_rejoin(link)
            was_quarantined = link.quarantined
            enable = bool(data & 1)
            force = bool(data & 2)
            delay = (data >> 8) & 0xF
            if delay != link.delay:
                link.clean_run = 0
                link.first_row = self.crossing - delay
            link.delay = delay
            link.auto_rejoin = bool(data & 4)
            if enable and not link.enable:
                link.clear_health()
                link.joining = True
                link.clean_since = self.crossing + 1 - delay
                link.first_row = link.clean_since
            elif not enable:
                link.clear_health()
            link.enable = enable
            if force and enable and not link.quarantined:
                link.quarantined = True
                link.cause_forced = True
            forced = link.quarantined and not was_quarantined
            link.force = force
            link.status.set(edge, link.status_value())
            link.clean.set(edge, self.clean_value(link))

            # enable and disable apply from the next accept, but a forced quarantine may wait for a
            # crossing close that the specification leaves open, so accepts up to the next close are
            # not judged. a rejoin that this write allows is made only by a later strobe.
            if forced:
                self.health_changed(link, until=edge + 2 * STROBE_PERIOD + HEALTH_SLACK_AFTER, look_back=False)
        elif offset == REG_LINK_HEALTH:
            link.error_weight = data & 0xFF
            link.error_limit = (data >> 16) & 0xFFFF
        elif offset == REG_LINK_STUCK:
            link.stuck_limit = data & 0xFFFF
            link.rejoin_count = (data >> 16) & 0xFFFF
        elif offset == REG_LINK_SCHED:
            link.weight = data & 0xF
        elif offset == REG_LINK_RAW:
            link.raw_rate = data & 0xFF
            link.raw_burst = (data >> 16) & 0xFFFF
            link.raw_burst_max = max(link.raw_burst_max, link.raw_burst)

    # The model closes the strobes of the completing cycle and the two before it ahead of the write,
    # so a rejoin that one of them made is taken back here.
    def undo_rejoin(self, link: LinkModel):
        undo = link.rejoin_undo
        link.rejoin_undo = None
        if undo is None or undo[0] < self.edge - DELAY_REJOIN_HOLD or not link.enable:
            return
        _, link.score, link.cause_forced, link.cause_stuck, link.cause_score, link.joining, link.clean_since = undo
        link.quarantined = True
        self.health_changed(link)

    def clear_counters(self):
        edge = self.edge
        for counter in (self.accepts, self.accepts_lost, self.evid_mismatch, self.timing_errors):
            counter.set(edge, 0)
        for link in self.links:
            for counter in (link.events, link.errors, link.raw_dropped):
                counter.set(edge, 0)

    # (acceptable values, mask of checked bits), or None when the read is not judged
    def predict_read(self, address: int):
        mapped = self.address_map(address)
        if mapped is None:
            return None
        kind, link_index, offset = mapped
        since = self.edge - READ_LAG
        config = self.config
        if link_index is not None:
            link = self.links[link_index]
            if offset == REG_LINK_CTRL:
                return {link.ctrl_value()}, 0xF07
            if offset == REG_LINK_HEALTH:
                return {link.error_weight | (link.error_limit << 16)}, 0xFFFF00FF
            if offset == REG_LINK_STUCK:
                return {link.stuck_limit | (link.rejoin_count << 16)}, 0xFFFFFFFF
            if offset == REG_LINK_SCHED:
                return {link.weight}, 0xF
            if offset == REG_LINK_RAW:
                return {link.raw_rate | (link.raw_burst << 16)}, 0xFFFF00FF
            if offset == REG_LINK_STATUS:
                return link.status.values_since(since), 0xFFFF0077
            if offset == REG_LINK_CLEAN:
                return {value & 0xFFFF for value in link.clean.values_since(since)}, 0xFFFF
            if offset == REG_ERRORS:
                return link.errors.values_since(since), COUNTER_MASK
            if offset in (REG_EVENTS, REG_RAW_DROPPED):
                counter = link.events if offset == REG_EVENTS else link.raw_dropped
                if self.idle():
                    return counter.values_since(since), COUNTER_MASK
                return None
            return None
        if offset == REG_ID:
            return {ID_VALUE}, COUNTER_MASK
        if offset == REG_BUILD:
            value = config.links | (config.channels << 8) | (config.max_window << 12)
            value |= (config.sample_width << 16) | (config.pipelines << 20)
            return {value}, COUNTER_MASK
        if offset == REG_CTRL:
            return {int(self.enable)}, COUNTER_MASK
        if offset == REG_ORBIT:
            return {self.orbit}, COUNTER_MASK
        if offset == REG_AMP_MIN:
            return {self.amp_min}, COUNTER_MASK
        if offset == REG_BUSY_LEVEL:
            return {self.link_busy_level | (self.queue_busy_level << 8)}, COUNTER_MASK
        if offset == REG_SWAP_EVID:
            return {self.swap_evid}, COUNTER_MASK
        if offset == REG_SWAP_CTRL:
            return {int(self.swap_armed)}, COUNTER_MASK
        if offset == REG_STATUS:
            values = {bank | (int(self.swap_armed) << 1) for bank in self.active_bank_history.values_since(since)}
            mask = 0x3
            if self.idle():
                idle = [self.bank_idle(bank) for bank in (0, 1)]
                if None not in idle:
                    values = {value | (int(idle[0]) << 2) | (int(idle[1]) << 3) for value in values}
                    mask |= 0x1F000C
            return values, mask
        if offset == REG_STICKY:
            values = self.sticky.values_since(since)
            if any(event.queued is None for event in self.events):
                values |= {value | 2 for value in values}
            return values, COUNTER_MASK
        if offset == REG_LIVE:
            if any(self.edge <= link.uncertain_until + READ_LAG for link in self.links):
                return None
            return {sum(1 << link.index for link in self.links if link.active)}, COUNTER_MASK
        if offset == REG_BANK_COUNT:
            if self.idle():
                return {0}, COUNTER_MASK
            return None
        if offset in REG_BANK_WINDOW:
            window, window_offset = self.bank_window[REG_BANK_WINDOW.index(offset)]
            return {window | ((window_offset & 0xFF) << 8)}, 0xFF0F
        if offset == REG_COEF_CMD:
            return {self.coef_cmd}, 0xFF13
        if REG_STAGING <= offset < REG_STAGING + 4 * STAGING_WORDS:
            word = (offset - REG_STAGING) // 4
            if not self.staging_known[word]:
                return None
            return {self.staging[word]}, COUNTER_MASK
        counters = {
            REG_ACCEPTS: self.accepts,
            REG_ACCEPTS_LOST: self.accepts_lost,
            REG_EVID_MISMATCH: self.evid_mismatch,
            REG_TIMING_ERRORS: self.timing_errors,
        }
        if offset in counters:
            values = counters[offset].values_since(since)
            if offset in (REG_ACCEPTS, REG_ACCEPTS_LOST):
                unresolved = sum(1 for event in self.events if event.queued is None)
                values = {(value + extra) & COUNTER_MASK for value in values for extra in range(unresolved + 1)}
            return values, COUNTER_MASK
        return None
