from collections import deque
from dataclasses import dataclass

from jtp.model import jtp_algo
from jtp.model.jtp_algo import BankSettings, Row

XING_MOD = 1 << 16

# the join distance G counts no further, which is past every alignment latency
JOIN_DISTANCE_MAX = 16
WORD_MASK = (1 << 128) - 1
COUNTER_MASK = 0xFFFFFFFF

ROWS = 12
TOWER_BITS = 10
RING_DEPTH = 512
EXPIRE_AGE = 504
QUEUE_DEPTH = 16
BANK_DRAIN = 32
STROBE_PERIOD = 8
RECORD_WORDS = 4
MARKER = 0x5A
ID_VALUE = 0x534A5450

# cycles within which a counter, a sticky bit or a status field follows its event
SETTLE = 4

# a cycle that never comes
NEVER = 1 << 62

# words the output can hold beyond the FIFO, in its read and output registers
OUTPUT_SLACK = 4

# the readout takes an entry within this many cycles of the first cycle it could, after the
# reads of the previous fragment, which wait at most two cycles a word
TAKE_WITHIN = 16
READ_CYCLES_A_WORD = 3

# row status, tower word bits 123:120
ST_FRAME_ERROR = 1 << 0
ST_BCID_MISMATCH = 1 << 1
ST_MISSING = 1 << 2
ST_SECOND = 1 << 3

# fragment flags, header bits 79:72
FL_EXPIRED = 1 << 0
FL_LOST = 1 << 1
FL_JUMP = 1 << 2
FL_TOWERS = 1 << 3

# global registers
REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_ORBIT = 0x00C
REG_ALIGN = 0x010
REG_BUSY_LEVEL = 0x014
REG_SWAP_BCID = 0x018
REG_SWAP_CTRL = 0x01C
REG_STATUS = 0x020
REG_STICKY = 0x024
REG_LIVE = 0x028

CTRL_ENABLE = 1 << 0
CTRL_CLEAR = 1 << 1
CTRL_TOWERS = 1 << 2

STICKY_TIMING = 0
STICKY_LOST = 1
STICKY_JUMP = 2

# counters
REG_PROCESSED = 0x100
REG_INVALID = 0x104
REG_JET_OVERFLOWS = 0x108
REG_CLUSTER_OVERFLOWS = 0x10C
REG_ACCEPTS = 0x110
REG_ACCEPTS_LOST = 0x114
REG_EXPIRED = 0x118
REG_FRAGMENTS = 0x11C
REG_BUSY_XINGS = 0x120
REG_TIMING_ERRORS = 0x124
REG_EVID_MISMATCH = 0x128
COUNTERS = {
    REG_PROCESSED: "processed",
    REG_INVALID: "invalid",
    REG_JET_OVERFLOWS: "jet_overflows",
    REG_CLUSTER_OVERFLOWS: "cluster_overflows",
    REG_ACCEPTS: "accepts",
    REG_ACCEPTS_LOST: "accepts_lost",
    REG_EXPIRED: "expired",
    REG_FRAGMENTS: "fragments",
    REG_BUSY_XINGS: "busy_crossings",
    REG_TIMING_ERRORS: "timing_errors",
    REG_EVID_MISMATCH: "evid_mismatch",
}

# banks
BANK_BASE = 0x200
BANK_STRIDE = 0x80
TABLE_BASE = 0x800
TABLE_STRIDE = 0x400
TABLE_LINK_STRIDE = 0x30
BANK_OFFSETS = [0x00, 0x04, 0x08] + [0x20 + 4 * i for i in range(8)] + [0x40 + 4 * i for i in range(8)]
BANK_FIELD_MASK = {0x00: 0x3FF, 0x04: 0x7FFF, 0x08: 0x3FFF00FF}
BANK_FIELD_MASK.update({0x20 + 4 * i: 0x7FFF for i in range(8)})
BANK_FIELD_MASK.update({0x40 + 4 * i: 0x80003FFF for i in range(8)})
TABLE_FIELD_MASK = 0x103FF

# per-link registers
LINK_BASE = 0x400
LINK_STRIDE = 0x40
LINK_CTRL = 0x00
LINK_HEALTH = 0x04
LINK_STUCK = 0x08
LINK_STATUS = 0x0C
LINK_CLEAN = 0x10
LINK_FRAMES = 0x20
LINK_ERRORS = 0x24
LINK_QUARANTINES = 0x28

LINK_CTRL_MASK = 0x707
LINK_HEALTH_MASK = 0xFFFF00FF
LINK_CTRL_RESET = 0x4
LINK_HEALTH_RESET = 0x01000010
LINK_STUCK_RESET = 0x01000040

RW_GLOBAL = {
    REG_CTRL: (0, 0x5),
    REG_ORBIT: (3564, 0xFFF),
    REG_ALIGN: (4, 0xF),
    REG_BUSY_LEVEL: (0x0040000C, 0x01FF001F),
    REG_SWAP_BCID: (0, 0xFFF),
}


def wrap(value: int) -> int:
    return value % XING_MOD


def signed(value: int) -> int:
    value %= XING_MOD
    return value - XING_MOD if value >= XING_MOD // 2 else value


def before(a: int, b: int) -> bool:
    return signed(a - b) < 0


def row_status(row: Row) -> int:
    return (
        int(row.frame_error) * ST_FRAME_ERROR
        | int(row.bcid_mismatch) * ST_BCID_MISMATCH
        | int(row.missing) * ST_MISSING
        | int(row.second_frame) * ST_SECOND
    )


def frame_towers(data: int) -> tuple:
    return tuple((data >> (TOWER_BITS * r)) & 0x3FF for r in range(ROWS))


def tower_word(link: int, row: Row | None) -> int:
    word = link << 124
    if row is not None:
        for r, value in enumerate(row.towers):
            word |= value << (TOWER_BITS * r)
        word |= row_status(row) << 120
    return word


def header_word(evid: int, bcid: int, flags: int, words: int, links: int, top_k: int) -> int:
    return MARKER << 120 | evid << 96 | bcid << 84 | flags << 72 | words << 64 | top_k << 12 | links


@dataclass
class BuildConfig:
    links: int = 16
    top_k: int = 6
    out_fifo_depth: int = 64

    @property
    def pairs(self) -> int:
        return self.links // 2

    @property
    def rt_latency(self) -> int:
        return self.links // 2 + 16

    def parameters(self) -> dict:
        return {"LINKS": self.links, "TOP_K": self.top_k}


class Counter:
    # each event has a window of cycles in which it happened, and its increment shows 1 to
    # SETTLE cycles later

    def __init__(self):
        self.events = []
        self.clear = None

    def add(self, first: int, last: int | None = None, optional: bool = False):
        self.events.append((first, first if last is None else last, optional))

    def bounds(self, cycle: int) -> tuple[int, int]:
        low = high = 0
        for first, last, optional in self.events:
            if self.clear is not None:
                if last + SETTLE < self.clear + 2:
                    continue
                certain = first + 1 >= self.clear + 2 and last + SETTLE <= cycle
            else:
                certain = last + SETTLE <= cycle
            low += certain and not optional
            high += first + 1 <= cycle
        return low, high

    def exact(self) -> int:
        low, high = self.bounds(1 << 62)
        return low if low == high else -1


class Sticky:

    def __init__(self):
        self.sets = []
        self.clears = []

    def values(self, cycle: int) -> set:
        clear = max((c for c in self.clears if c < cycle), default=None)
        possible = set()
        certain = False
        for first, last, *optional in self.sets:
            if first + 1 > cycle:
                continue
            if clear is not None and last + SETTLE < clear:
                continue
            possible.add(1)
            if last + SETTLE <= cycle and (clear is None or first >= clear) and not any(optional):
                certain = True
        if not certain:
            possible.add(0)
        return possible


@dataclass
class LinkState:
    enable: bool = False
    force: bool = False
    auto_rejoin: bool = True
    delay: int = 0
    weight: int = 0x10
    limit: int = 0x100
    stuck_limit: int = 0x40
    rejoin_count: int = 0x100

    quarantined: bool = False
    joining: bool = False
    cause_forced: bool = False
    cause_stuck: bool = False
    cause_score: bool = False
    score: int = 0
    clean_run: int = 0
    missing_run: int = 0
    first: int = 0
    run_start: int = 0
    join_distance: int = 0
    join_cycle: int | None = None

    frames_in_interval: int = 0
    first_frame: tuple | None = None

    @property
    def active(self) -> bool:
        return self.enable and not self.quarantined

    @property
    def used(self) -> bool:
        return self.active and not self.joining

    def ctrl_word(self) -> int:
        return int(self.enable) | int(self.force) << 1 | int(self.auto_rejoin) << 2 | self.delay << 8

    def status_word(self) -> int:
        return (
            int(self.active)
            | int(self.quarantined) << 1
            | int(self.joining) << 2
            | int(self.cause_forced) << 3
            | int(self.cause_stuck) << 4
            | int(self.cause_score) << 5
            | (self.score & 0xFFFF) << 16
        )

    def clean_word(self) -> int:
        return (self.clean_run & 0xFFFF) | wrap(self.first) << 16


@dataclass
class Processing:
    start: int
    crossing: int
    bcid: int
    bank: int
    valid: bool
    record: object
    rows: list
    used: int
    cut: bool = False


@dataclass
class Entry:
    index: int
    cycle: int
    evid: int
    bcid: int
    crossing: int
    towers: bool
    lost: bool
    jump: bool
    expired_cycle: int | None = None
    certain_expiry: bool = False
    record_cycle: int | None = None
    processing: Processing | None = None
    seen: int | None = None
    outcome: str | None = None
    words: int = 0
    last_cycle: int | None = None
    maybe: bool = False
    lost_maybe: bool = False
    previous: object = None
    words_before: int = 0
    expiry_event: int | None = None

    def describe(self) -> str:
        return f"accept {self.index} (cycle {self.cycle}, crossing {self.crossing}, BCID {self.bcid}, event ID 0x{self.evid:06x})"


class JtpModel:

    def __init__(self, config: BuildConfig):
        self.config = config
        self.errors = []
        self.old_entries = []
        self.records = []
        self.rt_expected = {}
        self.rings = [[None] * RING_DEPTH for _ in range(config.links)]
        self.transfers = []
        self.fragments_seen = 0
        self.status_log = deque(maxlen=64)
        self.busy_log = deque(maxlen=64)
        self.counters = {name: Counter() for name in COUNTERS.values()}
        self.link_counters = [{name: Counter() for name in ("frames", "frames_after_strobe", "errors", "quarantines")} for _ in range(config.links)]
        self.sticky = [Sticky() for _ in range(3)]
        self.settings_words = [{}, {}]
        self.table_words = [{}, {}]
        self.bank_cache = [None, None]
        self.cycle = -1
        self.in_reset = True
        self.reset_state()

    # state after reset
    def reset_state(self):
        config = self.config
        self.ctrl = 0
        self.orbit = 3564
        self.align = 4
        self.busy_level = 12
        self.age_margin = 64
        self.swap_bcid = 0
        self.armed = False
        self.active_bank = 0
        self.swap_cycle = None
        self.swapped_from = None
        self.links = [LinkState() for _ in range(config.links)]
        self.judge_active = [False] * config.links
        self.crossing = 0
        self.bcid = 0
        self.strobes = 0
        self.last_strobe = None
        self.last_strobe_bcid = None
        self.short_strobes = deque(maxlen=256)
        self.announced = None
        self.first_processed = None
        self.past_first = False
        self.last_started = None
        # the latest started crossing counted in strobes since reset, never wrapped
        self.last_number = None
        self.skipped = 0
        self.current = None
        self.in_flight = []
        self.lost_pending = False
        self.lost_maybe = False
        self.queue = []
        self.written = {}
        self.entries = []
        self.transfers = []
        self.open_entries = []
        self.done_words = 0
        self.last_seen = None
        self.suppressed = 0
        self.undecided = 0
        self.last_queued = None
        self.busy_setting = None
        self.level_held = None

    @property
    def enable(self) -> bool:
        return bool(self.ctrl & CTRL_ENABLE)

    @property
    def towers_on(self) -> bool:
        return bool(self.ctrl & CTRL_TOWERS)

    def error(self, message: str):
        self.errors.append(f"cycle {self.cycle}: {message}")

    # reset
    def reset(self, cycle: int):
        # rst_ni low from this cycle: records and real-time words of later cycles never happen
        if not self.in_reset:
            self.in_flight = []
            self.rt_expected = {c: word for c, word in self.rt_expected.items() if c <= cycle}
            for entry in self.queue + self.open_entries:
                if entry.outcome is None:
                    entry.outcome = "reset"
                entry.expiry_event = None
            self.old_entries += self.entries
            self.entries = []
            self.queue = []
            self.rings = [[None] * RING_DEPTH for _ in range(self.config.links)]
        self.in_reset = True
        self.cycle = cycle

    def leave_reset(self, cycle: int):
        self.in_reset = False
        self.settings_words = [{}, {}]
        self.table_words = [{}, {}]
        self.bank_cache = [None, None]
        self.reset_state()
        self.reset_cycle = cycle
        for counter in self.counters.values():
            counter.events = []
            counter.clear = None
        for counters in self.link_counters:
            for counter in counters.values():
                counter.events = []
                counter.clear = None
        self.sticky = [Sticky() for _ in range(3)]
        self.log_status(cycle - 1)

    # one cycle of port inputs
    def step(self, cycle, strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid, frames, write=None, next_write=None):
        self.cycle = cycle
        if self.in_reset:
            return
        changed = False

        accepted_strobe = False
        if strobe:
            if self.last_strobe is not None and cycle - self.last_strobe == 1:
                self.counters["timing_errors"].add(cycle)
                self.sticky[STICKY_TIMING].sets.append((cycle, cycle))
            else:
                accepted_strobe = True

        if write is not None:
            changed |= self.complete_write(write, accepted_strobe)

        self.judge_active = [link.active for link in self.links]
        suppressed = self.suppressed_rejoins(next_write)

        if accepted_strobe:
            self.on_strobe(cycle, strobe_bcid, strobe_evid, suppressed)
            changed = True

        if frames:
            for link, data, error in frames:
                self.on_frame(link, data, error)

        if accept:
            self.on_accept(cycle, accept_bcid, accept_evid)
            changed = True

        for processing in [p for p in self.in_flight if p.start + self.config.rt_latency == cycle]:
            self.write_record(processing)
            changed = True

        if changed:
            self.log_status(cycle)

    # registers
    def decode(self, address: int):
        address &= 0xFFC
        config = self.config
        if address in (REG_ID, REG_BUILD, REG_STATUS, REG_LIVE):
            return ("ro", address)
        if address in RW_GLOBAL or address == REG_SWAP_CTRL:
            return ("rw", address)
        if address == REG_STICKY:
            return ("w1c", address)
        if address in COUNTERS:
            return ("counter", address)
        if BANK_BASE <= address < BANK_BASE + 2 * BANK_STRIDE:
            bank, offset = divmod(address - BANK_BASE, BANK_STRIDE)
            if offset in BANK_OFFSETS:
                return ("bank", bank, offset)
            return None
        if LINK_BASE <= address < LINK_BASE + 16 * LINK_STRIDE:
            link, offset = divmod(address - LINK_BASE, LINK_STRIDE)
            if link >= config.links:
                return None
            if offset in (LINK_CTRL, LINK_HEALTH, LINK_STUCK):
                return ("link", link, offset)
            if offset in (LINK_STATUS, LINK_CLEAN, LINK_FRAMES, LINK_ERRORS, LINK_QUARANTINES):
                return ("link_ro", link, offset)
            return None
        if TABLE_BASE <= address < TABLE_BASE + 2 * TABLE_STRIDE:
            bank, offset = divmod(address - TABLE_BASE, TABLE_STRIDE)
            link, rest = divmod(offset, TABLE_LINK_STRIDE)
            if link < config.links:
                return ("table", bank, offset)
            return None
        return None

    def bank_writable(self, bank: int, cycle: int) -> bool:
        if bank == self.active_bank or self.armed:
            return False
        if self.swap_cycle is not None and self.swapped_from == bank and cycle < self.swap_cycle + BANK_DRAIN:
            return False
        return True

    def predict_error(self, write: bool, address: int, data: int, strobe: int) -> bool:
        kind = self.decode(address)
        if kind is None:
            return True
        if not write:
            return False
        if strobe != 0xF:
            return True
        if kind[0] in ("ro", "counter", "link_ro"):
            return True
        data &= 0xFFFFFFFF
        if kind[0] in ("bank", "table"):
            return not self.bank_writable(kind[1], self.cycle)
        if kind[0] == "rw":
            address = kind[1]
            if address == REG_ORBIT:
                return (data & 0xFFF) < 16
            if address == REG_ALIGN:
                align = data & 0xF
                if self.enable or align == 0:
                    return True
                return any(link.enable and link.delay >= align for link in self.links)
            return False
        if kind[0] == "link":
            link_index, offset = kind[1], kind[2]
            link = self.links[link_index]
            if offset == LINK_CTRL:
                enable = bool(data & 1)
                delay = (data >> 8) & 0x7
                if enable and delay >= self.align:
                    return True
                if delay != link.delay and self.judge_active[link_index]:
                    return True
            return False
        return False

    def complete_write(self, transfer, accepted_strobe: bool) -> bool:
        # judged against the state before this cycle's strobe, taking effect before it
        address = transfer.address & 0xFFC
        expected = self.predict_error(True, address, transfer.data, transfer.strobe)
        if expected != transfer.error:
            self.error(f"write 0x{transfer.data:08x} to 0x{address:03x} answered PSLVERR={int(transfer.error)}, expected {int(expected)}")
        if expected:
            return False
        self.write(address, transfer.data & 0xFFFFFFFF, accepted_strobe)
        return True

    def write(self, address: int, data: int, accepted_strobe: bool = False):
        cycle = self.cycle
        kind = self.decode(address)
        if kind[0] == "rw":
            if address == REG_CTRL:
                self.busy_setting = cycle
                was = self.enable
                if data & CTRL_CLEAR:
                    for counter in self.counters.values():
                        counter.clear = cycle
                    for counters in self.link_counters:
                        for counter in counters.values():
                            counter.clear = cycle
                self.ctrl = data & (CTRL_ENABLE | CTRL_TOWERS)
                if was and not self.enable:
                    self.expire_unstarted(cycle)
                if not was and self.enable:
                    self.first_processed = None
                    self.past_first = False
            elif address == REG_ORBIT:
                self.orbit = data & 0xFFF
            elif address == REG_ALIGN:
                self.align = data & 0xF
            elif address == REG_BUSY_LEVEL:
                self.busy_setting = cycle
                self.busy_level = data & 0x1F
                self.age_margin = (data >> 16) & 0x1FF
            elif address == REG_SWAP_BCID:
                self.swap_bcid = data & 0xFFF
            elif address == REG_SWAP_CTRL:
                if data & 1:
                    self.armed = True
        elif kind[0] == "w1c":
            for bit in range(3):
                if data >> bit & 1:
                    self.sticky[bit].clears.append(cycle)
        elif kind[0] == "bank":
            bank, offset = kind[1], kind[2]
            self.settings_words[bank][offset] = data & BANK_FIELD_MASK[offset]
            self.bank_cache[bank] = None
        elif kind[0] == "table":
            bank, offset = kind[1], kind[2]
            self.table_words[bank][offset] = data & TABLE_FIELD_MASK
            self.bank_cache[bank] = None
        elif kind[0] == "link":
            self.write_link(kind[1], kind[2], data, accepted_strobe)

    def write_link(self, index: int, offset: int, data: int, accepted_strobe: bool):
        link = self.links[index]
        cycle = self.cycle
        if offset == LINK_HEALTH:
            link.weight = data & 0xFF
            link.limit = data >> 16
            return
        if offset == LINK_STUCK:
            link.stuck_limit = data & 0xFFFF
            link.rejoin_count = data >> 16
            return
        enable = bool(data & 1)
        delay = (data >> 8) & 0x7
        if delay != link.delay:
            link.clean_run = 0
        was = link.enable
        link.enable = enable
        link.force = bool(data & 2)
        link.auto_rejoin = bool(data & 4)
        link.delay = delay
        if was and not enable:
            link.quarantined = False
            link.cause_forced = link.cause_stuck = link.cause_score = False
            link.score = 0
            link.clean_run = 0
            link.missing_run = 0
            link.joining = False
        if enable and not was:
            crossing = self.crossing + (1 if accepted_strobe else 0)
            link.first = wrap(crossing + 1 - delay)
            link.join_distance = delay - 1
            link.join_cycle = cycle
            link.joining = True
            link.quarantined = False
            link.score = 0
            link.clean_run = 0
            link.missing_run = 0
        if enable and link.force:
            link.cause_forced = True
            if not link.quarantined:
                link.quarantined = True
                self.link_counters[index]["quarantines"].add(cycle)

    def suppressed_rejoins(self, next_write) -> set:
        # a taken delay-changing write completing in the next cycle stops this cycle's strobe
        # from counting in the clean run or rejoining the link
        if next_write is None or not next_write.write:
            return set()
        kind = self.decode(next_write.address)
        if kind is None or kind[0] != "link" or kind[2] != LINK_CTRL or next_write.strobe != 0xF:
            return set()
        link = self.links[kind[1]]
        data = next_write.data
        delay = (data >> 8) & 0x7
        if delay == link.delay or link.active:
            return set()
        if data & 1 and delay >= self.align:
            return set()
        return {kind[1]}

    def mark_expired(self, entry: Entry, cycle: int, certain: bool):
        # the counter counts an expired fragment when the readout takes it, which backpressure can
        # put long before its header shows, so the count is possible from the expiry on and is
        # settled by the fragment
        entry.expired_cycle = cycle
        entry.certain_expiry = certain
        counter = self.counters["expired"]
        entry.expiry_event = len(counter.events)
        counter.add(cycle, NEVER, optional=True)

    def settle_expiry(self, entry: Entry, expired: bool):
        if entry.expiry_event is None:
            return
        counter = self.counters["expired"]
        counter.events[entry.expiry_event] = (entry.expired_cycle, entry.seen, False) if expired else (NEVER, NEVER, True)

    def expire_unstarted(self, cycle: int):
        for entry in self.queue:
            if entry.expired_cycle is None and (self.last_started is None or before(self.last_started, entry.crossing)):
                self.mark_expired(entry, cycle, True)

    # strobes
    def on_strobe(self, cycle: int, strobe_bcid: int, strobe_evid: int, suppressed: set):
        config = self.config
        if self.last_strobe is not None:
            period = cycle - self.last_strobe
            if period != STROBE_PERIOD or strobe_bcid != (self.last_strobe_bcid + 1) % self.orbit:
                self.counters["timing_errors"].add(cycle)
                self.sticky[STICKY_TIMING].sets.append((cycle, cycle))
            if period < STROBE_PERIOD:
                self.short_strobes.append(cycle)
            if self.current is not None and period < STROBE_PERIOD:
                self.current.cut = True
                if self.current.valid:
                    self.current.valid = False
                    self.current.record = jtp_algo.invalid_record(self.current.bcid, self.current.bank)
                    for offset in range(RECORD_WORDS):
                        self.rt_expected.pop(self.current.start + config.rt_latency + offset, None)
        self.current = None

        # a join distance set in this cycle already counts this strobe
        for link in self.links:
            if link.join_cycle != cycle:
                link.join_distance = min(link.join_distance + 1, JOIN_DISTANCE_MAX)

        # close the interval of the crossing open so far
        if self.strobes > 0:
            self.close_interval(cycle, suppressed)

        self.strobes += 1
        self.crossing = wrap(self.crossing + 1)
        self.bcid = strobe_bcid
        self.announced = strobe_evid
        self.last_strobe = cycle
        self.last_strobe_bcid = strobe_bcid

        # a later raise of ALIGN sets the joining bit again until G reaches the new A
        for link in self.links:
            if link.enable:
                link.joining = link.join_distance < self.align

        if self.first_processed is not None and signed(self.crossing - self.first_processed) >= EXPIRE_AGE:
            self.past_first = True

        for entry in self.queue:
            if entry.expired_cycle is None and entry.seen is None and signed(self.crossing - entry.crossing) >= EXPIRE_AGE:
                self.mark_expired(entry, cycle, False)

        if self.enable:
            self.start_processing(cycle)

    def close_interval(self, cycle: int, suppressed: set):
        crossing = self.crossing
        for index, link in enumerate(self.links):
            target = wrap(crossing - link.delay)
            expected_byte = (self.bcid - link.delay) % self.orbit & 0xFF
            if link.first_frame is None:
                row = Row((0,) * ROWS, missing=True, second_frame=False)
            else:
                data, error = link.first_frame
                row = Row(
                    frame_towers(data),
                    frame_error=bool(error),
                    bcid_mismatch=(data >> 120) & 0xFF != expected_byte,
                    second_frame=link.frames_in_interval > 1,
                )
            self.rings[index][target % RING_DEPTH] = row
            link.first_frame = None
            link.frames_in_interval = 0
            if link.enable:
                self.update_health(index, link, row, cycle, index in suppressed)

    def update_health(self, index: int, link: LinkState, row: Row, cycle: int, suppressed: bool):
        counters = self.link_counters[index]
        errored = row.errored
        if errored:
            counters["errors"].add(cycle)
            link.score = min(link.score + link.weight, link.limit)
            link.clean_run = 0
        else:
            link.score = min(max(link.score - 1, 0), link.limit)
            if link.clean_run == 0:
                link.run_start = wrap(self.crossing - link.delay)
            link.clean_run = min(link.clean_run + 1, 0xFFFF)
        link.missing_run = link.missing_run + 1 if row.missing else 0
        entering = False
        if link.limit and link.score >= link.limit:
            link.cause_score = True
            entering = True
        if link.stuck_limit and link.missing_run >= link.stuck_limit:
            link.cause_stuck = True
            entering = True
        if entering and not link.quarantined:
            link.quarantined = True
            counters["quarantines"].add(cycle)
        rejoin = link.quarantined and not link.force and link.auto_rejoin and link.clean_run >= max(link.rejoin_count, 1)
        if suppressed:
            self.suppressed += rejoin
            link.clean_run = 0
        if rejoin and not suppressed:
            link.quarantined = False
            link.score = 0
            link.cause_forced = link.cause_stuck = link.cause_score = False
            # the clean run stops at 65535, so S comes from the crossing that started it
            link.first = link.run_start
            link.join_distance = min(link.clean_run + link.delay, JOIN_DISTANCE_MAX)
            link.join_cycle = cycle
            link.joining = True

    def on_frame(self, index: int, data: int, error: int):
        self.link_counters[index]["frames"].add(self.cycle)
        if self.strobes == 0:
            return
        self.link_counters[index]["frames_after_strobe"].add(self.cycle)
        link = self.links[index]
        link.frames_in_interval += 1
        if link.first_frame is None:
            link.first_frame = (data, error)

    # processing
    def bank_settings(self, bank: int) -> BankSettings:
        if self.bank_cache[bank] is None:
            self.bank_cache[bank] = BankSettings.from_registers(self.settings_words[bank], self.table_words[bank])
        return self.bank_cache[bank]

    def start_processing(self, cycle: int):
        config = self.config
        number = self.strobes - self.align
        if self.last_number is not None and number <= self.last_number:
            # a raised ALIGN after a short disable names crossings already processed
            self.skipped += 1
            return
        self.last_number = number
        crossing = wrap(self.crossing - self.align)
        bcid = (self.bcid - self.align) % self.orbit
        if self.armed and bcid == self.swap_bcid:
            self.swapped_from = self.active_bank
            self.active_bank ^= 1
            self.armed = False
            self.swap_cycle = cycle
        bank = self.active_bank
        valid = self.strobes > self.align
        used = 0
        rows = []
        for index, link in enumerate(self.links):
            row = self.rings[index][crossing % RING_DEPTH]
            if link.used:
                used |= 1 << index
                if row is None:
                    self.error(f"link {index} is used in crossing {crossing}, whose row was never written")
            rows.append(row if row is not None else Row((0,) * ROWS))
        if valid:
            record = jtp_algo.process_crossing(rows, used, self.bank_settings(bank), config.links, config.top_k, bcid=bcid, bank=bank)
            for offset, word in enumerate(record.words):
                self.rt_expected[cycle + config.rt_latency + offset] = (offset == 0, word)
        else:
            record = jtp_algo.invalid_record(bcid, bank)
        processing = Processing(cycle, crossing, bcid, bank, valid, record, rows, used)
        self.current = processing
        self.in_flight.append(processing)
        if self.first_processed is None:
            self.first_processed = crossing
        self.last_started = crossing

    def write_record(self, processing: Processing):
        self.in_flight.remove(processing)
        cycle = self.cycle
        self.records.append(processing)
        self.written[processing.crossing] = processing
        self.counters["processed"].add(cycle)
        if not processing.valid:
            self.counters["invalid"].add(cycle)
        else:
            if processing.record.jet_overflow:
                self.counters["jet_overflows"].add(cycle)
            if processing.record.cluster_overflow:
                self.counters["cluster_overflows"].add(cycle)
        for entry in self.queue:
            if entry.crossing == processing.crossing and entry.record_cycle is None and entry.expired_cycle is None:
                entry.record_cycle = cycle
                entry.processing = processing

    # accepts
    def on_accept(self, cycle: int, accept_bcid: int, accept_evid: int):
        if not self.enable:
            return
        if accept_bcid <= self.bcid:
            dist = self.bcid - accept_bcid
        else:
            dist = self.bcid - accept_bcid + self.orbit
        crossing = wrap(self.crossing - dist)
        low, high = self.occupancy(cycle)
        if low >= QUEUE_DEPTH:
            self.counters["accepts_lost"].add(cycle)
            self.sticky[STICKY_LOST].sets.append((cycle, cycle))
            self.lost_pending = True
            self.lost_maybe = False
            return
        # the readout's progress decides whether an accept finds the queue full near the top
        maybe = high >= QUEUE_DEPTH
        if maybe:
            self.undecided += 1
            self.counters["accepts_lost"].add(cycle, optional=True)
            self.sticky[STICKY_LOST].sets.append((cycle, cycle, True))
        jump = self.announced is not None and accept_evid != self.announced
        entry = Entry(len(self.entries), cycle, accept_evid, accept_bcid, crossing, self.towers_on, self.lost_pending, jump)
        entry.maybe = maybe
        entry.lost_maybe = self.lost_maybe
        self.lost_pending = False
        self.lost_maybe = maybe
        self.counters["accepts"].add(cycle, optional=maybe)
        if jump:
            self.counters["evid_mismatch"].add(cycle, optional=maybe)
            self.sticky[STICKY_JUMP].sets.append((cycle, cycle, maybe))
        first = self.first_processed
        if first is None:
            number = self.strobes + 1 - self.align
            if self.last_number is not None and number <= self.last_number:
                number = self.last_number + 1
            first = wrap(number)
        if dist >= EXPIRE_AGE or (not self.past_first and before(crossing, first)):
            self.mark_expired(entry, cycle, True)
        elif crossing in self.written:
            processing = self.written[crossing]
            entry.record_cycle = processing.start + self.config.rt_latency
            entry.processing = processing
        self.entries.append(entry)
        self.queue.append(entry)
        self.last_queued = cycle

    # queue occupancy and the readout
    def full_words(self, entry: Entry) -> int:
        return 1 + RECORD_WORDS + (self.config.links if entry.towers else 0)

    def ring_reads(self, entry: Entry) -> int:
        # the record, then one row a link, from the cycle after the take
        return 1 + (self.config.links if entry.towers else 0)

    def earliest_take(self, entry: Entry, words_before: int) -> int | None:
        # first cycle in which the readout could take the entry as a whole fragment
        if entry.record_cycle is None:
            return None
        capacity = self.config.out_fifo_depth + OUTPUT_SLACK
        needed = words_before + self.full_words(entry) - capacity
        room = 0 if needed <= 0 else (self.transfers[needed - 1] + 1 if needed <= len(self.transfers) else None)
        if room is None:
            return None
        return max(entry.record_cycle + 1, entry.cycle + 1, room)

    def room_cycle(self, words: int, capacity: int) -> int | None:
        needed = words - capacity
        if needed <= 0:
            return 0
        if needed > len(self.transfers):
            return None
        return self.transfers[needed - 1] + 1

    def size_bounds(self, entry: Entry) -> tuple[int, int]:
        if entry.outcome is not None:
            return entry.words, entry.words
        full = self.full_words(entry)
        if entry.certain_expiry:
            return 1, 1
        if entry.expired_cycle is not None:
            return 1, full
        return full, full

    def seen_words(self, bound: int) -> int:
        # words of the fragments whose header has shown, kept as a running sum for speed
        return self.done_words + sum(self.size_bounds(entry)[bound] for entry in self.open_entries)

    def latest_take(self, entry: Entry, words_before: int) -> int | None:
        # the cycle by which the readout has taken an entry whose record is written
        previous = [entry.previous] if entry.previous is not None else []
        possible = max(entry.record_cycle, entry.cycle) + 1
        room = self.room_cycle(words_before + self.full_words(entry), self.config.out_fifo_depth)
        if room is None:
            return None
        ready = max(possible, room)
        if previous:
            ready = max(ready, previous[-1].seen + READ_CYCLES_A_WORD * previous[-1].words)
        return ready + TAKE_WITHIN

    def taken_for_sure(self, waiting: list, cycle: int) -> int:
        # entries at the head that the readout has taken by now at the latest
        words = self.seen_words(1)
        latest = None
        if self.last_seen is not None:
            latest = self.last_seen.seen + READ_CYCLES_A_WORD * self.size_bounds(self.last_seen)[1]
        count = 0
        for entry in waiting:
            size = self.full_words(entry)
            if entry.certain_expiry:
                size = 1
                possible = entry.expired_cycle + 1
            elif entry.expired_cycle is not None:
                possible = entry.expired_cycle + 1
            elif entry.record_cycle is not None:
                possible = max(entry.record_cycle, entry.cycle) + 1
            else:
                break
            room = self.room_cycle(words + (1 if entry.expired_cycle is not None else size), self.config.out_fifo_depth)
            if room is None:
                break
            ready = max(possible, room) if latest is None else max(possible, room, latest)
            if ready + TAKE_WITHIN > cycle:
                break
            latest = ready + TAKE_WITHIN + READ_CYCLES_A_WORD * size
            words += size
            count += 1
        return count

    def occupancy(self, cycle: int) -> tuple[int, int]:
        waiting = [entry for entry in self.queue if entry.seen is None and entry.cycle < cycle]
        high = len(waiting) - self.taken_for_sure(waiting, cycle)
        taken = waiting[: len(waiting) - high]
        waiting = waiting[len(waiting) - high :]
        words_before = self.seen_words(0) + sum(self.size_bounds(entry)[0] for entry in taken)
        low = high
        for position, entry in enumerate(waiting):
            takes = []
            full = self.earliest_take(entry, words_before) if not entry.certain_expiry else None
            if full is not None:
                takes.append((full, self.full_words(entry)))
            if entry.expired_cycle is not None:
                takes.append((entry.expired_cycle + 1, 1))
            if not takes or min(takes)[0] > cycle:
                break
            take, size = min(takes)
            size = min(size for _, size in takes)
            words_before += size
            low = high - position - 1
        low -= sum(1 for entry in waiting if entry.maybe)
        return max(low, 0), high

    def describe_queue(self, cycle: int) -> str:
        low, high = self.occupancy(cycle)
        entries = ", ".join(
            f"{entry.crossing}{'x' if entry.expired_cycle is not None else ''}{'s' if entry.seen is not None else ''}" for entry in self.queue
        )
        waiting = [entry for entry in self.queue if entry.seen is None and entry.cycle < cycle]
        detail = ", ".join(f"({entry.cycle}, {entry.record_cycle}, {self.full_words(entry)})" for entry in waiting[:6])
        return (
            f"K {self.crossing}, enable {int(self.enable)}, level {self.busy_level}, queue {low} to {high} [{entries}], "
            f"first {detail}, seen words {self.seen_words(0)} to {self.seen_words(1)}, {len(self.transfers)} words out"
        )

    def busy_expectation(self, cycle: int):
        if not self.enable:
            return True
        low, high = self.occupancy(cycle)
        if low >= self.busy_level:
            return True
        reach = RING_DEPTH - self.age_margin
        waiting = [entry for entry in self.queue if entry.seen is None and entry.cycle < cycle]
        skip = len(waiting) - high
        candidates = waiting[skip : skip + high - low + 1]
        aged = [entry.expired_cycle is None and signed(self.crossing - entry.crossing) >= reach for entry in candidates]
        if low >= 1 and candidates and all(aged):
            return True
        if high < self.busy_level and not any(aged):
            return False
        return None

    def busy_required(self, cycle: int) -> bool:
        # busy_o must be high in the cycle after an accept that leaves the queue at the busy level
        # or above, and stays high while the queue certainly holds the level. A write of CTRL or
        # BUSY_LEVEL shortly before lifts the requirement, because busy follows those within
        # three cycles.
        required = False
        settled = self.busy_setting is None or cycle - 1 - self.busy_setting > SETTLE
        if self.enable and settled and cycle - 1 in (self.last_queued, self.level_held):
            low, _ = self.occupancy(cycle)
            required = low >= self.busy_level
        if required:
            self.level_held = cycle
        return required

    def on_word(self, cycle: int):
        self.transfers.append(cycle)

    def on_header(self, cycle: int, word: int):
        # the readout took the entry before its first word left
        evid = word >> 96 & 0xFFFFFF
        for entry in list(self.queue):
            if entry.seen is None:
                if entry.maybe and entry.evid != evid:
                    entry.outcome = "dropped"
                    self.settle_expiry(entry, False)
                    self.queue.remove(entry)
                    continue
                entry.maybe = False
                entry.seen = cycle
                entry.previous = self.last_seen
                self.last_seen = entry
                self.open_entries.append(entry)
                self.queue.remove(entry)
                return entry
        self.error(f"fragment header 0x{word:032x} with no accept outstanding")
        return None

    def fragment_outcomes(self, entry: Entry) -> list[tuple[str, list[int]]]:
        config = self.config
        outcomes = []
        for lost in (entry.lost, True) if entry.lost_maybe and not entry.lost else (entry.lost,):
            outcomes += self.fragment_variants(entry, int(lost) * FL_LOST | int(entry.jump) * FL_JUMP)
        return outcomes

    def fragment_variants(self, entry: Entry, flags: int) -> list[tuple[str, list[int]]]:
        config = self.config
        outcomes = []
        seen = entry.seen
        expired_possible = entry.expired_cycle is not None and entry.expired_cycle < seen
        full_possible = entry.record_cycle is not None and entry.record_cycle < seen and not entry.certain_expiry
        if full_possible and expired_possible:
            # an entry that expires after its take is whole only when its last ring read is made
            # by the cycle after the expiring strobe
            words_before = entry.words_before
            expiry = entry.expired_cycle
            reads = self.ring_reads(entry)
            take = self.earliest_take(entry, words_before)
            if take is None or take + reads > expiry + 1:
                full_possible = False
            latest = self.latest_take(entry, words_before)
            if latest is not None and latest + READ_CYCLES_A_WORD * self.full_words(entry) <= expiry + 1:
                # the bound on the reads holds only while strobes are eight cycles apart
                first = take if take is not None else entry.cycle
                if not any(first < cycle <= expiry for cycle in self.short_strobes):
                    expired_possible = False
        if expired_possible:
            outcomes.append(("expired", [header_word(entry.evid, entry.bcid, flags | FL_EXPIRED, 1, config.links, config.top_k)]))
        if full_possible:
            processing = entry.processing
            count = self.full_words(entry)
            words = [header_word(entry.evid, entry.bcid, flags | int(entry.towers) * FL_TOWERS, count, config.links, config.top_k)]
            words += list(processing.record.words)
            if entry.towers:
                for link in range(config.links):
                    shown = processing.valid and processing.used >> link & 1
                    words.append(tower_word(link, processing.rows[link] if shown else None))
            outcomes.append(("full", words))
        return outcomes

    def check_fragment(self, entry: Entry | None, words: list[int], cycle: int) -> bool:
        if entry is None:
            return False
        self.fragments_seen += 1
        entry.last_cycle = cycle
        entry.words_before = self.done_words
        entry.words = len(words)
        if entry in self.open_entries:
            self.open_entries.remove(entry)
        self.done_words += len(words)
        outcomes = self.fragment_outcomes(entry)
        for name, expected in outcomes:
            if expected == words:
                entry.outcome = name
                self.settle_expiry(entry, name == "expired")
                self.counters["fragments"].add(cycle)
                return True
        entry.outcome = "mismatch"
        self.counters["fragments"].add(cycle)
        if not outcomes:
            self.error(f"{entry.describe()}: fragment of {len(words)} words arrived before the readout could take the entry")
            return False
        name, expected = outcomes[-1]
        problems = [f"{entry.describe()}: fragment differs from the {' or '.join(n for n, _ in outcomes)} one"]
        if len(expected) != len(words):
            problems.append(f"{len(words)} words, expected {len(expected)}")
        for index, (want, got) in enumerate(zip(expected, words)):
            if want != got:
                part = "header" if index == 0 else ("record" if index <= RECORD_WORDS else f"tower word {index - 1 - RECORD_WORDS}")
                problems.append(f"word {index} ({part}) 0x{got:032x}, expected 0x{want:032x}")
                if 1 <= index <= RECORD_WORDS:
                    problems += jtp_algo.diff_records(list(expected[1:5]), list(words[1:5]))[:4]
                    break
        self.error("; ".join(problems[:6]))
        return False

    def outstanding(self) -> list[str]:
        entries = self.old_entries + self.entries
        return [entry.describe() for entry in entries if entry.seen is None and entry.outcome is None and not entry.maybe]

    # register reads
    def log_status(self, cycle: int):
        globals_ = (self.active_bank, self.armed, self.swap_cycle, self.swapped_from, self.enable)
        links = tuple((link.status_word(), link.clean_word(), link.active) for link in self.links)
        self.status_log.append((cycle, globals_, links))

    def status_snapshots(self, first: int, last: int) -> list:
        # snapshots in force in any cycle from first to last
        chosen = []
        previous = None
        for entry in self.status_log:
            if entry[0] < first:
                previous = entry
            elif entry[0] < last:
                chosen.append(entry)
        if previous is not None:
            chosen.insert(0, previous)
        return chosen

    def read_values(self, address: int, cycle: int, busy_seen: set) -> tuple[set, int] | None:
        # values a read whose first access cycle is cycle may return, under a mask
        config = self.config
        kind = self.decode(address)
        address &= 0xFFC
        if kind is None:
            return None
        if kind[0] == "ro":
            if address == REG_ID:
                return {ID_VALUE}, 0xFFFFFFFF
            if address == REG_BUILD:
                return {config.links | config.top_k << 8}, 0xFFFFFFFF
            snapshots = self.status_snapshots(cycle - SETTLE, cycle + 1)
            values = set()
            if address == REG_LIVE:
                for _, _, links in snapshots:
                    values.add(sum(int(active) << index for index, (_, _, active) in enumerate(links)))
                return values, 0xFFFFFFFF
            low, high = self.occupancy(cycle - SETTLE)
            low2, high2 = self.occupancy(cycle)
            for _, (bank, armed, swap_cycle, swapped_from, _), _ in snapshots:
                for moment in range(cycle - SETTLE, cycle + 1):
                    writable = 0
                    for b in (0, 1):
                        blocked = b == bank or armed or (swap_cycle is not None and swapped_from == b and moment < swap_cycle + BANK_DRAIN)
                        writable |= int(not blocked) << b
                    for busy in busy_seen:
                        values.add(bank | int(armed) << 1 | writable << 2 | busy << 4)
            mask = 0x1F
            if min(low, low2) == max(high, high2):
                values = {value | low << 16 for value in values}
                mask |= 0x1F << 16
            return values, mask
        if kind[0] == "rw":
            if address == REG_SWAP_CTRL:
                # the arm at the start of the first access cycle; a swap clears it as a status
                # field, within SETTLE cycles
                _, (_, armed, *_), _ = self.status_snapshots(cycle, cycle)[0]
                values = {int(armed)}
                if self.swap_cycle is not None and cycle - SETTLE <= self.swap_cycle < cycle:
                    values.add(1)
                return values, 0xFFFFFFFF
            if address == REG_CTRL:
                return {self.ctrl}, 0xFFFFFFFF
            if address == REG_ORBIT:
                return {self.orbit}, 0xFFFFFFFF
            if address == REG_ALIGN:
                return {self.align}, 0xFFFFFFFF
            if address == REG_BUSY_LEVEL:
                return {self.busy_level | self.age_margin << 16}, 0xFFFFFFFF
            if address == REG_SWAP_BCID:
                return {self.swap_bcid}, 0xFFFFFFFF
        if kind[0] == "w1c":
            options = [self.sticky[bit].values(cycle) for bit in range(3)]
            values = {a | b << 1 | c << 2 for a in options[0] for b in options[1] for c in options[2]}
            return values, 0xFFFFFFFF
        if kind[0] == "counter":
            low, high = self.counters[COUNTERS[address]].bounds(cycle)
            return set(range(low, high + 1)), 0xFFFFFFFF
        if kind[0] == "bank":
            return {self.settings_words[kind[1]].get(kind[2], 0)}, 0xFFFFFFFF
        if kind[0] == "table":
            return {self.table_words[kind[1]].get(kind[2], 0)}, 0xFFFFFFFF
        if kind[0] == "link":
            link = self.links[kind[1]]
            if kind[2] == LINK_CTRL:
                return {link.ctrl_word()}, 0xFFFFFFFF
            if kind[2] == LINK_HEALTH:
                return {link.weight | link.limit << 16}, 0xFFFFFFFF
            return {link.stuck_limit | link.rejoin_count << 16}, 0xFFFFFFFF
        if kind[0] == "link_ro":
            index, offset = kind[1], kind[2]
            counters = self.link_counters[index]
            if offset == LINK_FRAMES:
                values = set()
                for name in ("frames", "frames_after_strobe"):
                    low, high = counters[name].bounds(cycle)
                    values |= set(range(low, high + 1))
                return values, 0xFFFFFFFF
            if offset in (LINK_ERRORS, LINK_QUARANTINES):
                name = "errors" if offset == LINK_ERRORS else "quarantines"
                low, high = counters[name].bounds(cycle)
                return set(range(low, high + 1)), 0xFFFFFFFF
            snapshots = self.status_snapshots(cycle - SETTLE, cycle + 1)
            column = 0 if offset == LINK_STATUS else 1
            return {links[index][column] for _, _, links in snapshots}, 0xFFFFFFFF
        return None
