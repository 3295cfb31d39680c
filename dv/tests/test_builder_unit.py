import random
from collections import deque

import cocotb
from cocotb.handle import Immediate
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from tb.runner import ROOT, run

QUEUE_DEPTH = 16
PTR_MOD = 32
RING_DEPTH = 512
REACH = 510
XING_MOD = 1 << 16
SLOTS = 8
TAKEN_LIMIT = 2

# no irregular strobe splits a queued window here: every entry's split delay is above any delay
NO_SPLIT = sum(16 << (5 * index) for index in range(QUEUE_DEPTH))

ACCEPT_FIELDS = [
    ("evid", 24),
    ("bcid", 12),
    ("start", 16),
    ("window", 4),
    ("bank", 1),
    ("seq", 7),
    ("live", 16),
    ("evid_jump", 1),
    ("accepts_lost", 1),
    ("strobe_error", 1),
    ("window_lost", 1),
]
DESC_FIELDS = [
    ("evid", 24),
    ("bcid", 12),
    ("window", 4),
    ("bank", 1),
    ("seq", 7),
    ("live", 16),
    ("flags", 8),
]
DERAND_REQ_FIELDS = [("valid", 1), ("link", 4), ("row", 4), ("pop", 1)]
ACCEPT_W = sum(width for _, width in ACCEPT_FIELDS)

# event flag bits
FRAME_ERROR = 1 << 0
BCID_MISMATCH = 1 << 1
MISSING = 1 << 2
WINDOW_LOST = 1 << 3
EVID_JUMP = 1 << 4
ACCEPTS_LOST = 1 << 5
STROBE_ERROR = 1 << 7


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed16(value):
    value &= XING_MOD - 1
    return value - XING_MOD if value >= XING_MOD // 2 else value


class Ring:
    """Link ring with one frame a crossing, written every eight cycles."""

    def __init__(self, samples_w, first_xing, salt):
        self.samples_w = samples_w
        self.salt = salt
        self.written = first_xing & (XING_MOD - 1)
        self.rows = [None] * RING_DEPTH
        for back in range(RING_DEPTH):
            xing = (self.written - back) % XING_MOD
            self.rows[xing % RING_DEPTH] = self.row(xing)

    def row(self, xing):
        rng = random.Random(xing * 7919 + self.salt)
        data = rng.getrandbits(self.samples_w)
        status = 0
        for bit in range(3):
            if rng.random() < 0.04:
                status |= 1 << bit
        return data, status

    def write_next(self):
        xing = (self.written + 1) % XING_MOD
        self.rows[xing % RING_DEPTH] = self.row(xing)
        self.written = xing


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.link = int(dut.LINK.value)
        self.samples_w = len(dut.ring_rdata_i)
        self.ring = Ring(self.samples_w, 65536 - 300 + self.rng.randrange(50), seed)
        self.cycle_count = 0
        self.push_rate = 0.05
        self.deny_rate = 0.0
        # chance of a ring write in a cycle between the regular ones, as under strobes closer than eight cycles
        self.extra_write_rate = 0.0
        self.feeder_stalled = False
        self.feeder_gap = 0.3
        self.busy_level = 10
        self.stats = {
            "events": 0,
            "skipped": 0,
            "lost_age": 0,
            "lost_expired": 0,
            "lost_strobe": 0,
            "lost_late": 0,
            "status_flags": 0,
            "busy_cycles": 0,
            "rows_read": 0,
            "denied": 0,
            "held_in_queue_only": 0,
            "others_queued_only": 0,
        }
        self.clear()

    def clear(self):
        self.entries = {}
        self.expired = {}
        self.wr_ptr = 0
        self.rd_ptr = 0
        self.expected = deque()
        self.committed = 0
        self.popped = 0
        self.taken = deque()
        self.feeder_delay = 0
        self.read_pending = None
        self.ring_data = (0, 0)
        self.prev = None
        # event being copied, its window start and the next row to read
        self.copy = None

    # stimulus

    def new_entry(self):
        rng = self.rng
        written = self.ring.written
        kind = rng.random()
        strobe_error = 0
        if kind < 0.78:
            start = written - rng.randrange(-4, 14)
        elif kind < 0.88:
            start = written - rng.randrange(498, 516)
        elif kind < 0.94:
            start = written - rng.randrange(520, 3600)
        else:
            start = written - rng.randrange(-4, 14)
            strobe_error = 1
        live = rng.getrandbits(16)
        if rng.random() < 0.75:
            live |= 1 << self.link
        else:
            live &= ~(1 << self.link)
        return {
            "evid": rng.getrandbits(24),
            "bcid": rng.getrandbits(12),
            "start": start % XING_MOD,
            "window": rng.randrange(5, 10),
            "bank": rng.getrandbits(1),
            "seq": rng.getrandbits(7),
            "live": live,
            "evid_jump": int(rng.random() < 0.1),
            "accepts_lost": int(rng.random() < 0.1),
            "strobe_error": strobe_error,
            "window_lost": 0,
        }

    def queued(self):
        return (self.wr_ptr - self.rd_ptr) % PTR_MOD

    def live_queued(self):
        pending = ((self.rd_ptr + offset) % PTR_MOD for offset in range(self.queued()))
        return any(self.entries[ptr]["live"] >> self.link & 1 for ptr in pending)

    def drive_queue(self, push=True):
        if push and self.queued() < QUEUE_DEPTH and self.rng.random() < self.push_rate:
            self.entries[self.wr_ptr] = self.new_entry()
            self.expired[self.wr_ptr] = 0
            self.wr_ptr = (self.wr_ptr + 1) % PTR_MOD

        # freed entries get garbage, so a builder that reads after passing fails
        word = 0
        expired = 0
        for index in range(QUEUE_DEPTH):
            ptr = self.held_ptr(index)
            if ptr is None:
                entry = self.rng.getrandbits(ACCEPT_W)
                flag = self.rng.getrandbits(1)
            else:
                entry = pack(ACCEPT_FIELDS, self.entries[ptr])
                flag = self.expired[ptr]
            word |= entry << (index * ACCEPT_W)
            expired |= flag << index
        self.dut.queue_entry_i.value = word
        self.dut.queue_expired_i.value = expired
        self.dut.queue_wr_ptr_i.value = self.wr_ptr
        return expired

    def held_ptr(self, index):
        for offset in range(self.queued()):
            ptr = (self.rd_ptr + offset) % PTR_MOD
            if ptr % QUEUE_DEPTH == index:
                return ptr
        return None

    def expire(self):
        xing = (self.ring.written + 1) % XING_MOD
        for offset in range(self.queued()):
            ptr = (self.rd_ptr + offset) % PTR_MOD
            if signed16(xing - self.entries[ptr]["start"]) > REACH:
                self.expired[ptr] = 1

    # reference events

    def expected_event(self, entry, lost):
        flags = (
            EVID_JUMP * entry["evid_jump"]
            | ACCEPTS_LOST * entry["accepts_lost"]
            | STROBE_ERROR * entry["strobe_error"]
        )
        rows = []
        if lost:
            flags |= WINDOW_LOST
            rows = [0] * entry["window"]
        else:
            for row in range(entry["window"]):
                data, status = self.ring.row((entry["start"] + row) % XING_MOD)
                rows.append(data)
                flags |= status
        desc = {name: entry[name] for name in ("evid", "bcid", "window", "bank", "seq", "live")}
        desc["flags"] = flags
        return {"desc": desc, "rows": rows}

    def observe_pass(self, rd_ptr):
        if rd_ptr == self.rd_ptr:
            return
        assert rd_ptr == (self.rd_ptr + 1) % PTR_MOD, "read pointer moved by more than one"
        assert self.prev["queued"] > 0, "read pointer passed the write pointer"
        entry = self.entries.pop(self.rd_ptr)
        expired = self.prev["expired"] >> (self.rd_ptr % QUEUE_DEPTH) & 1
        self.expired.pop(self.rd_ptr)
        self.rd_ptr = rd_ptr
        if not entry["live"] >> self.link & 1:
            self.stats["skipped"] += 1
            return

        # the outcome is fixed by the inputs of the cycle in which the entry was passed
        age = signed16(self.prev["written"] - entry["start"])
        lost = bool(expired or entry["strobe_error"] or age > REACH)
        if entry["strobe_error"]:
            self.stats["lost_strobe"] += 1
        elif expired:
            self.stats["lost_expired"] += 1
        elif age > REACH:
            self.stats["lost_age"] += 1
        event = self.expected_event(entry, lost)
        if event["desc"]["flags"] & (FRAME_ERROR | BCID_MISMATCH | MISSING):
            self.stats["status_flags"] += 1
        self.expected.append(event)
        self.committed += 1

        # the first row was read in the cycle of the pass
        if not lost:
            assert self.copy is None, "a copy started while another was running"
            self.copy = (event, entry["start"], 1)

    def lose_late(self, event):
        window = event["desc"]["window"]
        event["rows"] = [0] * window
        event["desc"]["flags"] &= ~(FRAME_ERROR | BCID_MISMATCH | MISSING)
        event["desc"]["flags"] |= WINDOW_LOST
        self.stats["lost_late"] += 1

    # feeder

    def check_read_side(self):
        dut = self.dut
        data = int(dut.derand_rdata_o.value)
        if self.read_pending is not None:
            assert data == self.read_pending, (
                f"derandomizer row {data:#x}, expected {self.read_pending:#x}"
            )
            self.read_pending = None
            self.stats["rows_read"] += 1
        if int(dut.event_ready_o.value):
            assert self.expected, "event ready with every event taken"

    def drive_feeder(self):
        # The feeder takes up to two events ahead and reads the rows of the oldest, in any order,
        # from the cycle after its take on.
        dut = self.dut
        take = 0
        if self.feeder_delay > 0:
            self.feeder_delay -= 1
        elif not self.feeder_stalled and len(self.taken) < TAKEN_LIMIT and self.rng.random() < 0.7:
            if int(dut.event_ready_o.value):
                desc = unpack(DESC_FIELDS, int(dut.event_desc_o.value))
                event = self.expected.popleft()
                assert desc == event["desc"], f"descriptor {desc}, expected {event['desc']}"
                event["order"] = list(range(event["desc"]["window"]))
                event["taken"] = self.cycle_count
                self.rng.shuffle(event["order"])
                self.taken.append(event)
                take = 1
        dut.event_take_i.value = take

        request = {"valid": 0, "link": 0, "row": 0, "pop": 0}
        oldest = self.taken[0] if self.taken else None
        if oldest is not None and oldest["taken"] < self.cycle_count and self.rng.random() >= self.feeder_gap:
            row = oldest["order"].pop()
            request = {"valid": 1, "link": self.link, "row": row, "pop": 0}
            self.read_pending = oldest["rows"][row]
            if not oldest["order"]:
                request["pop"] = 1
                self.taken.popleft()
                self.popped += 1
                self.stats["events"] += 1
                self.feeder_delay = self.rng.randrange(4) if self.rng.random() < 0.5 else 0
        dut.derand_req_i.value = pack(DERAND_REQ_FIELDS, request)
        return request

    # one clock cycle

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        return await self.cycle()

    async def cycle(self):
        dut = self.dut
        self.cycle_count += 1

        # results of the last edge
        if self.prev is not None:
            self.observe_pass(int(dut.rd_ptr_o.value))
            busy = int(dut.busy_o.value)
            assert busy == int(self.prev["occupancy"] >= self.prev["busy_level"]), (
                f"busy {busy} at occupancy {self.prev['occupancy']}"
            )
            self.stats["busy_cycles"] += busy
            held = int(dut.events_o.value)
            assert held == int(self.prev["held"]), (
                f"events_o {held} with live entries queued {self.prev['live_queued']} "
                f"and {self.prev['slots']} slots in use"
            )
            self.check_read_side()
            if self.prev["write"]:
                self.ring.write_next()
                self.expire()

        # inputs of this cycle
        write = self.cycle_count % 8 == 0 or self.rng.random() < self.extra_write_rate
        dut.written_xing_i.value = self.ring.written
        dut.ring_rdata_i.value = self.ring_data[0]
        dut.ring_rstatus_i.value = self.ring_data[1]
        if self.rng.random() < 0.01:
            self.busy_level = self.rng.randrange(16)
        dut.busy_level_i.value = self.busy_level
        expired = self.drive_queue()
        occupancy = self.queued() + self.committed - self.popped
        assert 0 <= self.committed - self.popped <= SLOTS
        slots = self.committed - self.popped
        live_queued = self.live_queued()
        if live_queued and not slots:
            self.stats["held_in_queue_only"] += 1
        if self.queued() and not live_queued and not slots:
            self.stats["others_queued_only"] += 1
        self.drive_feeder()

        # the copy reads its rows in order, and a row more than 511 crossings old ends it lost
        copy_row = None
        copy_lost = False
        if self.copy is not None:
            event, start, row = self.copy
            xing = (start + row) % XING_MOD
            if (self.ring.written - xing) % XING_MOD > RING_DEPTH - 1:
                self.lose_late(event)
                self.copy = None
                copy_lost = True
            else:
                copy_row = xing % RING_DEPTH

        # the grant answers the request of this cycle
        dut.ring_gnt_i.value = 0
        await Timer(1, unit="ns")
        request = int(dut.ring_req_o.value)
        valid = request >> 9 & 1
        address = request & (RING_DEPTH - 1)
        if copy_lost:
            assert not valid, f"copy requests row {address} after a row of its window was overwritten"
        if copy_row is not None:
            assert valid and address == copy_row, (
                f"copy requests row {address} (valid {valid}), expected the row in slot {copy_row}"
            )
        free = not write and self.rng.random() >= self.deny_rate
        grant = valid and free
        if valid and not free:
            self.stats["denied"] += 1
        dut.ring_gnt_i.value = int(grant)
        if grant:
            self.ring_data = self.ring.rows[address]
        if copy_row is not None and grant:
            event, start, row = self.copy
            self.copy = None if row + 1 == event["desc"]["window"] else (event, start, row + 1)

        self.prev = {
            "written": self.ring.written,
            "expired": expired,
            "queued": self.queued(),
            "occupancy": occupancy,
            "held": live_queued or slots > 0,
            "live_queued": live_queued,
            "slots": slots,
            "busy_level": self.busy_level,
            "write": write,
        }
        return valid, grant

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.ring_gnt_i.value = 0
        dut.derand_req_i.value = 0
        dut.event_take_i.value = 0
        self.clear()
        self.drive_queue(push=False)
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            assert int(dut.busy_o.value) == 1, "busy low in reset"
            assert int(dut.events_o.value) == 0, "events held in reset"
            assert int(dut.event_ready_o.value) == 0, "event ready in reset"
            assert (int(dut.ring_req_o.value) >> 9) & 1 == 0, "ring request in reset"

        # the first cycle after reset is driven at the release
        dut.rst_ni.value = 1
        return await self.cycle()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit):
        self.push_rate = 0.0
        self.feeder_stalled = False
        for _ in range(limit):
            await self.step()
            if not self.queued() and not self.expected and not self.taken:
                return
        raise AssertionError(f"not drained: {self.queued()} queued, {len(self.expected)} events")


async def start(dut, seed):
    # written before the first evaluation, which could otherwise see a random rising clock edge
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    dut.queue_entry_i.value = 0
    dut.queue_expired_i.value = 0
    dut.queue_split_i.value = NO_SPLIT
    dut.delay_i.value = 0
    dut.queue_wr_ptr_i.value = 0
    dut.written_xing_i.value = 0
    dut.ring_gnt_i.value = 0
    dut.ring_rdata_i.value = 0
    dut.ring_rstatus_i.value = 0
    dut.derand_req_i.value = 0
    dut.event_take_i.value = 0
    dut.busy_level_i.value = 10
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start())
    bench = Bench(dut, 1000 * cocotb.RANDOM_SEED + seed)
    return bench


@cocotb.test()
async def builder_random(dut):
    bench = await start(dut, 11)

    # first cycle after reset carries an accept
    bench.push_rate = 1.0
    await bench.reset()
    assert bench.queued() == 1

    # steady traffic with a busy ring port
    bench.push_rate = 0.08
    bench.deny_rate = 0.2
    await bench.run(5000)

    # ring writes closer than eight cycles, so copies near the reach lose rows before their turn
    bench.extra_write_rate = 0.85
    bench.deny_rate = 0.0
    await bench.run(4000)
    bench.extra_write_rate = 0.0
    bench.deny_rate = 0.2

    # feeder stalled past the ring reach, then released
    bench.feeder_stalled = True
    bench.push_rate = 0.02
    await bench.run(9000)
    bench.feeder_stalled = False
    bench.feeder_gap = 0.0
    bench.deny_rate = 0.0
    await bench.run(2000)

    # reset in mid-traffic, accept in the first cycle after it
    bench.push_rate = 0.3
    bench.feeder_gap = 0.5
    await bench.run(300)
    bench.push_rate = 1.0
    await bench.reset()
    assert bench.queued() == 1
    bench.push_rate = 0.1
    bench.deny_rate = 0.1
    await bench.run(5000)
    await bench.drain(3000)

    stats = bench.stats
    dut._log.info(f"builder statistics: {stats}")
    for name, value in stats.items():
        assert value > 0, f"no {name} in the run"


@cocotb.test()
async def builder_throughput(dut):
    bench = await start(dut, 23)
    bench.push_rate = 0.0
    await bench.reset()
    bench.feeder_stalled = True
    window = 9

    # eight complete windows queued at once
    for index in range(SLOTS):
        entry = bench.new_entry()
        entry.update(
            {
                "start": (bench.ring.written - 40 - 12 * index) % XING_MOD,
                "window": window,
                "live": 1 << bench.link,
                "strobe_error": 0,
            }
        )
        bench.entries[bench.wr_ptr] = entry
        bench.expired[bench.wr_ptr] = 0
        bench.wr_ptr = (bench.wr_ptr + 1) % PTR_MOD

    first = None
    grants = 0
    while grants < SLOTS * window:
        valid, grant = await bench.step()
        if valid and first is None:
            first = bench.cycle_count
        grants += int(grant)
        assert bench.cycle_count < 400, "copy did not finish"
    cycles = bench.cycle_count - first + 1
    dut._log.info(f"{SLOTS} windows of {window} rows copied in {cycles} cycles")
    assert cycles <= SLOTS * (window + 2)

    # every copied row is checked on the way out
    await bench.drain(2000)
    assert bench.stats["events"] == SLOTS


@pytest.mark.parametrize("link", [0, 5])
def test_builder_unit(link):
    run(
        "test_builder_unit",
        "sch_event_builder",
        parameters={"LINK": link},
        file_list=None,
        extra_sources=[
            ROOT / "rtl" / "sch_pkg.sv",
            ROOT / "rtl" / "sch_ram_1r1w.sv",
            ROOT / "rtl" / "sch_event_builder.sv",
        ],
        seed=link + 1,
    )
