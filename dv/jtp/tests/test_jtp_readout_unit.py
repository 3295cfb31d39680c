import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.runner import ROOT, run

LINKS = 16
TOP_K = 6
XING_MOD = 1 << 16
RING_DEPTH = 512
EXPIRE_AGE = 504
MARKER = 0x5A

ACCEPT_FIELDS = [
    ("evid", 24),
    ("bcid", 12),
    ("crossing", 16),
    ("towers", 1),
    ("expired", 1),
    ("accepts_lost", 1),
    ("evid_jump", 1),
]
EVENT_FIELDS = [
    "processed",
    "invalid",
    "jet_overflow",
    "cluster_overflow",
    "accepted",
    "fragment",
    "accept_lost",
    "expired",
    "busy_crossing",
    "timing_error",
    "evid_mismatch",
]
REQ_W = 10
ROW_W = 124


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def event(word, name):
    return (word >> (len(EVENT_FIELDS) - 1 - EVENT_FIELDS.index(name))) & 1


def signed16(value):
    value &= XING_MOD - 1
    return value - XING_MOD if value >= XING_MOD // 2 else value


def header_word(entry, words):
    flags = entry["expired"] | (entry["accepts_lost"] << 1) | (entry["evid_jump"] << 2)
    flags |= (entry["towers"] and not entry["expired"]) << 3
    return ((MARKER << 120) | (entry["evid"] << 96) | (entry["bcid"] << 84) | (flags << 72)
            | (words << 64) | (TOP_K << 12) | LINKS)


class Bench:
    """Queue head, record ring and tower rings around the readout, with random grants."""

    def __init__(self, dut, grant_rate=0.6, ready_rate=0.7):
        self.dut = dut
        self.grant_rate = grant_rate
        self.ready_rate = ready_rate
        self.queue = deque()
        self.written = None
        self.records = {}
        self.rows = {}
        self.expected = deque()
        self.received = []
        self.fragments = 0
        self.expired_taken = 0
        self.fragment_events = 0
        self.expired_events = 0
        self.expire_head = False
        self.cycle = 0
        # own timebase: the crossing K and strobe gaps; otherwise K follows the written crossing
        self.timebase = False
        self.crossing = 0
        self.gaps = [8]
        self.next_strobe = 0
        self.building = None
        self.reads_done = 0
        self.reads_needed = 0
        self.given_up = 0

    def record(self, crossing):
        slot = crossing % RING_DEPTH
        if slot not in self.records:
            data = random.getrandbits(512)
            # valid bit 12 clear now and then, inactive links in bits 127:112
            if random.random() < 0.2:
                data &= ~(1 << 12)
            else:
                data |= 1 << 12
            self.records[slot] = data
        return self.records[slot]

    def row(self, link, slot):
        key = (link, slot)
        if key not in self.rows:
            self.rows[key] = random.getrandbits(ROW_W)
        return self.rows[key]

    def expect(self, entry):
        """Fragment of an entry taken from the head, from the specification's formats."""
        if entry["expired"]:
            self.expected.append([header_word(entry, 1)])
            return
        self.building = entry
        self.reads_done = 0
        self.reads_needed = 1 + (LINKS if entry["towers"] else 0)
        words = 5 + (LINKS if entry["towers"] else 0)
        data = self.record(entry["crossing"])
        fragment = [header_word(entry, words)]
        fragment += [(data >> (128 * i)) & ((1 << 128) - 1) for i in range(4)]
        if entry["towers"]:
            valid = (data >> 12) & 1
            inactive = (data >> 112) & 0xFFFF
            for link in range(LINKS):
                row = self.row(link, entry["crossing"] % RING_DEPTH)
                if not valid or (inactive >> link) & 1:
                    row = 0
                fragment.append((link << 124) | row)
        self.expected.append(fragment)

    async def run(self, cycles):
        dut = self.dut
        record_grant = False
        ring_grant = None
        current = []
        held = None
        denied_record = 0
        denied_ring = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.cycle += 1

            # data of last cycle's grants, garbage otherwise
            req = int(dut.record_req_o.value)
            if record_grant:
                dut.record_data_i.value = self.record_slot_data
            else:
                dut.record_data_i.value = random.getrandbits(512)
            rows = random.getrandbits(ROW_W * LINKS)
            if ring_grant is not None:
                link, slot = ring_grant
                rows &= ~(((1 << ROW_W) - 1) << (ROW_W * link))
                rows |= self.row(link, slot) << (ROW_W * link)
            dut.ring_row_i.value = rows

            # Grants this cycle. A ring port is taken by its processing read and row write at most
            # two cycles in a row, and the record ring by its write one cycle.
            record_grant = bool(req >> 9) and (denied_record >= 1 or random.random() < self.grant_rate)
            denied_record = denied_record + 1 if (req >> 9) and not record_grant else 0
            if record_grant:
                slot = req & 0x1FF
                self.record_slot_data = self.records_by_slot(slot)
            dut.record_grant_i.value = int(record_grant)
            requests = int(dut.ring_req_o.value)
            grants = 0
            ring_grant = None
            for link in range(LINKS):
                request = (requests >> (REQ_W * link)) & ((1 << REQ_W) - 1)
                if request >> 9:
                    if denied_ring >= 2 or random.random() < self.grant_rate:
                        grants |= 1 << link
                        ring_grant = (link, request & 0x1FF)
                        denied_ring = 0
                    else:
                        denied_ring += 1
            dut.ring_grant_i.value = grants
            if self.building is not None:
                self.reads_done += int(record_grant) + int(grants != 0)

            # the strobe of this cycle takes effect on the crossing in the next one
            strobe = False
            if self.timebase:
                strobe = self.cycle >= self.next_strobe
                if strobe:
                    self.next_strobe = self.cycle + random.choice(self.gaps)
                dut.crossing_i.value = self.crossing
            else:
                dut.crossing_i.value = ((self.written or 0) + 6) & 0xFFFF
            dut.strobe_i.value = int(strobe)

            # queue head, its expiry may come while it waits
            if self.queue and self.expire_head and random.random() < 0.05:
                self.queue[0]["expired"] = 1
            dut.head_valid_i.value = int(bool(self.queue))
            head = self.queue[0] if self.queue else None
            dut.head_i.value = pack(ACCEPT_FIELDS, head) if head else random.getrandbits(56)
            if self.written is None:
                dut.written_i.value = 0
            else:
                dut.written_i.value = (1 << 16) | (self.written & 0xFFFF)

            # stream, data held while not taken
            valid = int(dut.m_axis_tvalid_o.value)
            data = int(dut.m_axis_tdata_o.value) if valid else None
            last = int(dut.m_axis_tlast_o.value) if valid else None
            if self.ready_rate == 1.0 and current:
                assert valid, "gap inside a fragment with TREADY high"
            if held is not None:
                assert valid, "TVALID dropped under backpressure"
                assert (data, last) == held, "TDATA or TLAST changed under backpressure"
            ready = random.random() < self.ready_rate
            dut.m_axis_tready_i.value = int(ready)

            await ReadOnly()
            events = int(dut.events_o.value)
            self.fragment_events += event(events, "fragment")
            self.expired_events += event(events, "expired")
            if int(dut.head_pop_o.value):
                assert head is not None, "pop with no head"
                if not head["expired"]:
                    lag = signed16(self.written - head["crossing"])
                    assert self.written is not None and lag >= 0, "taken before its record"
                self.expired_taken += head["expired"]
                self.expect(head)
                self.queue.popleft()
            if strobe:
                self.strobe()
            if self.building is not None and self.reads_done >= self.reads_needed:
                self.building = None
            held = None
            if valid and ready:
                current.append(data)
                if last:
                    self.check(current)
                    current = []
            elif valid:
                held = (data, last)

    def strobe(self):
        """The new crossing expires queued entries, and an entry under way whose ring reads
        are not all made by this cycle gives the expired fragment."""
        self.crossing = (self.crossing + 1) & 0xFFFF
        for entry in self.queue:
            if (self.crossing - entry["crossing"]) & 0xFFFF >= EXPIRE_AGE:
                entry["expired"] = 1
        entry = self.building
        if (entry is not None and self.reads_done < self.reads_needed
                and (self.crossing - entry["crossing"]) & 0xFFFF >= EXPIRE_AGE):
            self.expected[-1] = [header_word(dict(entry, expired=1), 1)]
            self.building = None
            self.given_up += 1

    def records_by_slot(self, slot):
        return self.records.get(slot, 0)

    def check(self, fragment):
        assert self.expected, "fragment with no entry taken"
        expected = self.expected.popleft()
        assert len(fragment) == len(expected), f"{len(fragment)} words, expected {len(expected)}"
        for index, (word, want) in enumerate(zip(fragment, expected)):
            assert word == want, f"fragment {self.fragments} word {index}: {word:#x}, expected {want:#x}"
        self.fragments += 1


async def start(dut):
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    dut.head_valid_i.value = 0
    dut.head_i.value = 0
    dut.written_i.value = 0
    dut.record_grant_i.value = 0
    dut.record_data_i.value = 0
    dut.ring_grant_i.value = 0
    dut.ring_row_i.value = 0
    dut.m_axis_tready_i.value = 0
    dut.strobe_i.value = 0
    dut.crossing_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start(start_high=False))
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    assert int(dut.m_axis_tvalid_o.value) == 0
    dut.rst_ni.value = 1


def entry(crossing, towers, expired=0):
    return {
        "evid": random.getrandbits(24),
        "bcid": random.getrandbits(12),
        "crossing": crossing & 0xFFFF,
        "towers": towers,
        "expired": expired,
        "accepts_lost": random.getrandbits(1),
        "evid_jump": random.getrandbits(1),
    }


async def traffic(dut, bench, entries, cycles, towers_rate, expired_rate):
    """Accepts around the written crossing, which steps every eight cycles."""
    bench.written = 0xFFF0
    for crossing in range(bench.written - 600, bench.written + 700):
        bench.record(crossing)
    added = 0
    runner = cocotb.start_soon(bench.run(cycles))
    while not runner.done():
        await RisingEdge(dut.clk_i)
        if bench.cycle % 8 == 0:
            bench.written = (bench.written + 1) & 0xFFFF
        if added < entries and len(bench.queue) < 16 and random.random() < 0.15:
            crossing = bench.written + random.randint(-5, 3)
            bench.queue.append(entry(crossing, random.random() < towers_rate,
                                     int(random.random() < expired_rate)))
            added += 1
    return added


@cocotb.test()
async def fragments_random(dut):
    await start(dut)
    bench = Bench(dut)
    bench.expire_head = True
    added = await traffic(dut, bench, 150, 9000, 0.7, 0.1)
    assert added == 150
    assert not bench.queue and not bench.expected, "entries left behind"
    assert bench.fragments == added
    assert bench.fragment_events == bench.fragments
    assert bench.expired_events == bench.expired_taken > 0


@cocotb.test()
async def expiry_during_reads(dut):
    # entries 495 to 503 crossings old, with strobes two to eight cycles apart: an entry that
    # expires while ring reads of its fragment remain gives the expired fragment, one whose
    # reads were all made by the cycle of the expiring strobe is whole
    await start(dut)
    bench = Bench(dut, grant_rate=0.5, ready_rate=0.6)
    bench.expire_head = False
    bench.timebase = True
    bench.crossing = 0x2000
    bench.written = bench.crossing - 4
    bench.gaps = [2, 2, 3, 4, 5, 8, 8, 8, 8, 11]
    for slot in range(RING_DEPTH):
        bench.record(slot)
    added = 0
    runner = cocotb.start_soon(bench.run(12000))
    while not runner.done():
        await RisingEdge(dut.clk_i)
        bench.written = (bench.crossing - 4) & 0xFFFF
        if added < 300 and len(bench.queue) < 3 and random.random() < 0.1:
            age = random.randint(EXPIRE_AGE - 9, EXPIRE_AGE - 1)
            bench.queue.append(entry(bench.crossing - age, random.random() < 0.6))
            added += 1
    assert added == 300
    assert not bench.queue and not bench.expected, "entries left behind"
    assert bench.fragments == added
    whole = added - bench.expired_taken - bench.given_up
    dut._log.info(f"{whole} whole, {bench.given_up} given up, {bench.expired_taken} expired at the take")
    assert whole > 0 and bench.given_up > 0 and bench.expired_taken > 0
    assert bench.expired_events == bench.expired_taken + bench.given_up


@cocotb.test()
async def fragments_stalled(dut):
    # grants late and TREADY rare: the FIFO fills, and the builder waits for room
    await start(dut)
    bench = Bench(dut, grant_rate=0.2, ready_rate=0.1)
    added = await traffic(dut, bench, 40, 12000, 0.8, 0.2)
    assert not bench.queue and not bench.expected, "entries left behind"
    assert bench.fragments == added == 40


@cocotb.test()
async def fragments_full_rate(dut):
    # every grant and TREADY high: words leave back to back within each fragment
    await start(dut)
    bench = Bench(dut, grant_rate=1.0, ready_rate=1.0)
    bench.written = 100
    for index in range(12):
        bench.queue.append(entry(88 + index, 1))
    await bench.run(400)
    assert bench.fragments == 12 and not bench.expected


@cocotb.test()
async def reset_mid_fragment(dut):
    # a reset while fragments are built and sent: nothing leaves during it, and later
    # fragments are whole and in order
    await start(dut)
    bench = Bench(dut, grant_rate=0.7, ready_rate=0.5)
    bench.written = 200
    for index in range(6):
        bench.queue.append(entry(190 + index, 1))
    await bench.run(60)
    assert bench.expected, "no fragment in flight at the reset"

    # the accept queue shares the reset, so its head is empty from the reset on
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.head_valid_i.value = 0
    dut.record_grant_i.value = 0
    dut.ring_grant_i.value = 0
    bench.queue.clear()
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert int(dut.m_axis_tvalid_o.value) == 0, "TVALID during reset"
        assert int(dut.record_req_o.value) >> 9 == 0, "record request during reset"
        assert int(dut.ring_req_o.value) == 0, "ring request during reset"
    dut.rst_ni.value = 1
    bench.expected.clear()
    fragments = bench.fragments

    for index in range(6):
        bench.queue.append(entry(193 + index, index % 2, int(index == 3)))
    await bench.run(600)
    assert bench.fragments - fragments == 6 and not bench.expected and not bench.queue


def test_jtp_readout_unit():
    tests = Path(__file__).resolve().parent
    os.environ["PYTHONPATH"] = os.pathsep.join(
        [str(tests)] + ([os.environ["PYTHONPATH"]] if os.environ.get("PYTHONPATH") else [])
    )
    run(
        "test_jtp_readout_unit",
        "sch_jtp_readout",
        file_list=None,
        extra_sources=[
            ROOT / "rtl" / "sch_ram_1r1w.sv",
            ROOT / "rtl" / "sch_fifo.sv",
            ROOT / "rtl" / "jtp" / "sch_jtp_pkg.sv",
            ROOT / "rtl" / "jtp" / "sch_jtp_readout.sv",
        ],
    )
