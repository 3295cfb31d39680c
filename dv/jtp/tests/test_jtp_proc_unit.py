import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from tb.runner import ROOT, run

ROWS = 12
TOWER_FULL = 1023
E3_FULL = (1 << 14) - 1
E5_FULL = (1 << 15) - 1
TOTAL_FULL = (1 << 17) - 1
MAX_LINKS = 16
MAX_TOP_K = 8
THRESHOLDS = 8
RING_DEPTH = 512

# status bits of a ring row, from bit 0
FRAME_ERROR, BCID_MISMATCH, MISSING, SECOND_FRAME = 1, 2, 4, 8

# counter events, from the most significant field of the struct
EVENTS = [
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


class Layout:
    """Packed struct, fields listed from the most significant one."""

    def __init__(self, *fields):
        self.fields = fields

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value}"
            word = (word << width) | value
        return word


def pack_array(values, width):
    word = 0
    for index, value in enumerate(values):
        assert 0 <= value < (1 << width)
        word |= value << (index * width)
    return word


BANK = Layout(
    ("cluster_seed", 10),
    ("jet_seed", 15),
    ("iso_fraction", 8),
    ("iso_offset", 14),
    ("jet_threshold", 8 * 15),
    ("cluster_threshold", 8 * 14),
    ("cluster_iso_only", 8),
)
BANK_BITS = 10 + 15 + 8 + 14 + 8 * 15 + 8 * 14 + 8
TABLE_BITS = MAX_LINKS * ROWS * 11


# settings


class Settings:
    def __init__(self, rng, links, mode="random"):
        self.links = links
        # banks[b] holds the trigger settings, tables[b][link][row] = (noise cut, mask)
        self.banks = []
        self.tables = []
        for _ in range(2):
            if mode == "plain":
                bank = dict(
                    cluster_seed=0,
                    jet_seed=0,
                    iso_fraction=0,
                    iso_offset=0,
                    jet_threshold=[0, 1, 20, 50, 100, 500, 2000, 32767],
                    cluster_threshold=[0, 1, 10, 30, 100, 300, 1000, 16383],
                    cluster_iso_only=[0, 0, 0, 1, 1, 0, 1, 0],
                )
                table = [[(0, 0)] * ROWS for _ in range(MAX_LINKS)]
            else:
                bank = dict(
                    cluster_seed=rng.choice([0, 1, 5, 20, 100, rng.randrange(1024)]),
                    jet_seed=rng.choice([0, 1, 30, 200, 1000, rng.randrange(1 << 15)]),
                    iso_fraction=rng.choice([0, 4, 16, 255, rng.randrange(256)]),
                    iso_offset=rng.choice([0, 5, 100, 16383, rng.randrange(1 << 14)]),
                    jet_threshold=[rng.choice([0, rng.randrange(300), rng.randrange(1 << 15)]) for _ in range(8)],
                    cluster_threshold=[rng.choice([0, rng.randrange(200), rng.randrange(1 << 14)]) for _ in range(8)],
                    cluster_iso_only=[rng.randrange(2) for _ in range(8)],
                )
                table = [
                    [
                        (
                            rng.choice([0, 0, 0, rng.randrange(8), rng.randrange(64), rng.randrange(1024)]),
                            int(rng.random() < 0.05),
                        )
                        for _ in range(ROWS)
                    ]
                    for _ in range(MAX_LINKS)
                ]
            self.banks.append(bank)
            self.tables.append(table)

    def bank_word(self, b):
        bank = self.banks[b]
        return BANK.pack(
            cluster_seed=bank["cluster_seed"],
            jet_seed=bank["jet_seed"],
            iso_fraction=bank["iso_fraction"],
            iso_offset=bank["iso_offset"],
            jet_threshold=pack_array(bank["jet_threshold"], 15),
            cluster_threshold=pack_array(bank["cluster_threshold"], 14),
            cluster_iso_only=pack_array(bank["cluster_iso_only"], 1),
        )

    def table_word(self, b):
        entries = []
        for link in range(MAX_LINKS):
            for row in range(ROWS):
                # links beyond the build are tied off in the registers
                cut, mask = self.tables[b][link][row] if link < self.links else (0, 0)
                entries.append((mask << 10) | cut)
        return pack_array(entries, 11)


# reference computation, from the rules of the specification


def before(pos_a, pos_b):
    """Position order: column first, then row."""
    return pos_a < pos_b


def local_maximum(values, c, r):
    """Values may be tuples, which compare in lexicographic order."""
    v = values[(c, r)]
    for dc in (-1, 0, 1):
        for dr in (-1, 0, 1):
            if dc == 0 and dr == 0:
                continue
            n = values[(c + dc, r + dr)]
            if before((c + dc, r + dr), (c, r)):
                if not v > n:
                    return False
            elif not v >= n:
                return False
    return True


def reference_record(crossing, links, top_k, settings):
    """Record of one crossing as 512-bit integer."""
    bank_index = crossing["bank"]
    bcid = crossing["bcid"]
    if not crossing["record_valid"]:
        return bcid | (bank_index << 13)
    bank = settings.banks[bank_index]
    table = settings.tables[bank_index]

    towers = {}
    saturated = {}
    zeroed_links = 0
    inactive_links = 0
    for c in range(links):
        raw_column = crossing["towers"][c]
        status = crossing["status"][c]
        used = crossing["used"][c]
        link_zero = (not used) or status != 0
        if link_zero:
            zeroed_links |= 1 << c
        if not used:
            inactive_links |= 1 << c
        for r in range(ROWS):
            raw = raw_column[r]
            cut, mask = table[c][r]
            keep = not link_zero and not mask and raw >= cut
            towers[(c, r)] = raw if keep else 0
            saturated[(c, r)] = keep and raw == TOWER_FULL

    def window(c, r, half):
        total = 0
        sat = False
        for dc in range(-half, half + 1):
            for dr in range(-half, half + 1):
                total += towers[(c + dc, r + dr)]
                sat = sat or saturated[(c + dc, r + dr)]
        return total, sat

    # jets are ordered by E3, the unclamped S3, the centre tower and then by position
    s3, sat3, e3, jet_order = {}, {}, {}, {}
    for c in range(1, links - 1):
        for r in range(1, ROWS - 1):
            s3[(c, r)], sat3[(c, r)] = window(c, r, 1)
            e3[(c, r)] = E3_FULL if sat3[(c, r)] else s3[(c, r)]
            jet_order[(c, r)] = (e3[(c, r)], s3[(c, r)], towers[(c, r)])
            assert s3[(c, r)] < (1 << 14)

    core = [(c, r) for c in range(2, links - 2) for r in range(2, ROWS - 2)]
    clusters = []
    jets = []
    cluster_seed = max(bank["cluster_seed"], 1)
    jet_seed = max(bank["jet_seed"], 1)
    for c, r in core:
        s5, sat5 = window(c, r, 2)
        assert s5 < (1 << 15)
        e5 = E5_FULL if sat5 else s5
        if local_maximum(towers, c, r) and towers[(c, r)] >= cluster_seed:
            isolated = 16 * (s5 - s3[(c, r)]) <= bank["iso_fraction"] * s3[(c, r)] + 16 * bank["iso_offset"]
            clusters.append(dict(energy=e3[(c, r)], column=c, row=r, isolated=isolated, saturated=sat3[(c, r)]))
        if local_maximum(jet_order, c, r) and e5 >= jet_seed:
            jets.append(dict(energy=e5, column=c, row=r, saturated=sat5))

    rank = lambda item: (-item["energy"], item["column"], item["row"])
    jets.sort(key=rank)
    clusters.sort(key=rank)

    jet_mult = [min(7, sum(1 for jet in jets if jet["energy"] >= threshold)) for threshold in bank["jet_threshold"]]
    cluster_mult = []
    for threshold, iso_only in zip(bank["cluster_threshold"], bank["cluster_iso_only"]):
        count = sum(1 for cl in clusters if cl["energy"] >= threshold and (cl["isolated"] or not iso_only))
        cluster_mult.append(min(7, count))

    total = sum(towers[pos] for pos in core)
    if any(saturated[pos] for pos in core):
        total = TOTAL_FULL

    word0 = bcid | (1 << 12) | (bank_index << 13)
    word0 |= int(len(jets) > top_k) << 14
    word0 |= int(len(clusters) > top_k) << 15
    word0 |= total << 16
    for i in range(THRESHOLDS):
        word0 |= jet_mult[i] << (48 + 3 * i)
        word0 |= cluster_mult[i] << (72 + 3 * i)
    word0 |= zeroed_links << 96
    word0 |= inactive_links << 112

    field = 0
    for slot, jet in enumerate(jets[:top_k]):
        value = jet["energy"] | (jet["row"] << 15) | (jet["column"] << 19) | (int(jet["saturated"]) << 23)
        field |= value << (24 * slot)
    for slot, cl in enumerate(clusters[:top_k]):
        value = cl["energy"] | (cl["row"] << 14) | (cl["column"] << 18)
        value |= (int(cl["isolated"]) << 22) | (int(cl["saturated"]) << 23)
        field |= value << (192 + 24 * slot)
    return word0 | (field << 128)


def record_words(record):
    return [(record >> (128 * k)) & ((1 << 128) - 1) for k in range(4)]


# tower grids, towers[column][row]


def empty_grid(links):
    return [[0] * ROWS for _ in range(links)]


def grid_isolated(rng, links):
    grid = empty_grid(links)
    for _ in range(rng.randint(1, 5)):
        grid[rng.randrange(links)][rng.randrange(ROWS)] = rng.randint(1, 1023)
    return grid


def grid_jets(rng, links):
    grid = empty_grid(links)
    for _ in range(rng.randint(1, 3)):
        c0, r0 = rng.randrange(links), rng.randrange(ROWS)
        peak = rng.randint(20, 900)
        for dc in range(-2, 3):
            for dr in range(-2, 3):
                c, r = c0 + dc, r0 + dr
                if 0 <= c < links and 0 <= r < ROWS:
                    share = peak >> (abs(dc) + abs(dr))
                    grid[c][r] = min(1023, grid[c][r] + share + rng.randrange(3))
    return grid


def grid_equal_neighbours(rng, links):
    grid = empty_grid(links)
    c0, r0 = rng.randint(2, links - 3), rng.randint(2, ROWS - 3)
    value = rng.randint(1, 1023)
    grid[c0][r0] = value
    dc, dr = rng.choice([(-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1)])
    grid[c0 + dc][r0 + dr] = value
    if rng.random() < 0.5:
        # a 2x2 or 3x3 plateau
        size = rng.choice([2, 3])
        for i in range(size):
            for j in range(size):
                c, r = c0 + i - 1, r0 + j - 1
                if 0 <= c < links and 0 <= r < ROWS:
                    grid[c][r] = value
    return grid


def grid_flat(rng, links):
    value = rng.choice([1, 2, 7, 100, 1023, rng.randint(1, 1023)])
    return [[value] * ROWS for _ in range(links)]


def grid_saturated(rng, links):
    grid = grid_jets(rng, links)
    for _ in range(rng.randint(1, 3)):
        grid[rng.randrange(links)][rng.randrange(ROWS)] = TOWER_FULL
    return grid


def grid_saturated_plateau(rng, links):
    # every window that touches the block is saturated, so only S3 finds its centre
    width, height = rng.choice([(3, 3), (2, 3), (3, 2), (2, 2), (1, 3)])
    c0, r0 = rng.randint(1, links - 1 - width), rng.randint(1, ROWS - 1 - height)
    grid = empty_grid(links)
    for c in range(c0, c0 + width):
        for r in range(r0, r0 + height):
            grid[c][r] = TOWER_FULL
    return grid


def grid_dense(rng, links):
    return [[rng.randint(1, 1023) for _ in range(ROWS)] for _ in range(links)]


def grid_lattice(rng, links):
    # High towers two apart in both directions over a low floor: every 2x2 block of the core
    # holds one cluster and one jet, the most a grid can hold.
    grid = []
    for c in range(links):
        column = []
        for r in range(ROWS):
            if c % 2 == 0 and r % 2 == 0:
                column.append(rng.randint(600, 1000))
            else:
                column.append(rng.randint(1, 50))
        grid.append(column)
    return grid


def grid_environment(rng, links):
    grid = empty_grid(links)
    edge_columns = [0, 1, links - 2, links - 1]
    edge_rows = [0, 1, ROWS - 2, ROWS - 1]
    for _ in range(rng.randint(1, 6)):
        if rng.random() < 0.5:
            c, r = rng.choice(edge_columns), rng.randrange(ROWS)
        else:
            c, r = rng.randrange(links), rng.choice(edge_rows)
        grid[c][r] = rng.randint(1, 1023)
    return grid


def grid_random(rng, links):
    return rng.choice(GRIDS)(rng, links)


GRIDS = [
    grid_isolated,
    grid_jets,
    grid_equal_neighbours,
    grid_flat,
    grid_saturated,
    grid_dense,
    grid_lattice,
    grid_environment,
]


# bench


class Bench:
    def __init__(self, dut, seed, settings):
        self.dut = dut
        self.rng = random.Random(seed)
        self.links = int(dut.LINKS.value)
        self.top_k = int(dut.TOP_K.value)
        self.pairs = self.links // 2
        self.settings = settings
        self.cycle = 0
        self.actions = {}
        self.crossing_number = 100
        self.bcid = 7
        self.last_start = None
        self.expected_rt = {}
        self.expected_events = {}
        self.ring = {}
        self.ring_writes = {}
        self.records = []
        self.rt_records = 0
        self.rt_expected = 0
        self.read_request = None
        self.read_pending = None
        self.reads_checked = 0
        self.written = None
        self.written_at = {}
        self.unsampled_state_random = False
        self.pending_settings = None
        self.in_reset = False

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start())
        self.idle_inputs()
        dut.banks_i.value = pack_array([self.settings.bank_word(b) for b in range(2)], BANK_BITS)
        dut.tables_i.value = pack_array([self.settings.table_word(b) for b in range(2)], TABLE_BITS)
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    async def load(self, settings):
        """New bank settings and tower tables, driven in the next cycle, with no crossing in
        flight."""
        self.settings = settings
        self.pending_settings = settings
        await self.step()

    def idle_inputs(self):
        dut = self.dut
        dut.sched_valid_i.value = 0
        dut.sched_first_i.value = 0
        dut.sched_last_i.value = 0
        dut.sched_pair_i.value = 0
        dut.sched_crossing_i.value = 0
        dut.sched_bank_i.value = 0
        dut.close_valid_i.value = 0
        dut.close_record_valid_i.value = 0
        dut.close_crossing_i.value = 0
        dut.close_bcid_i.value = 0
        dut.close_bank_i.value = 0
        dut.record_req_valid_i.value = 0
        dut.record_req_slot_i.value = 0
        dut.rows_i.value = 0
        dut.link_enabled_i.value = 0
        dut.link_quarantined_i.value = 0
        dut.link_joining_i.value = 0

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def link_state(self, rng, used):
        """Enable, quarantine and joining bits that give the wanted use of each link."""
        enabled, quarantined, joining = [], [], []
        for link in range(self.links):
            if used[link]:
                enabled.append(1)
                quarantined.append(0)
                joining.append(0)
            else:
                reason = rng.randrange(3)
                enabled.append(int(reason != 0))
                quarantined.append(int(reason == 1 or rng.random() < 0.3))
                joining.append(int(reason == 2 or rng.random() < 0.3))
        return enabled, quarantined, joining

    def new_crossing(self, grid, used=None, status=None, bank=None, record_valid=True):
        rng = self.rng
        links = self.links
        if used is None:
            used = [int(rng.random() > 0.05) for _ in range(links)]
        if status is None:
            status = [0] * links
            for link in range(links):
                if rng.random() < 0.04:
                    status[link] = rng.choice([FRAME_ERROR, BCID_MISMATCH, MISSING, SECOND_FRAME, 5, 15])
        crossing = dict(
            number=self.crossing_number & 0xFFFF,
            bcid=self.bcid,
            bank=rng.randrange(2) if bank is None else bank,
            towers=grid,
            status=status,
            used=used,
            record_valid=record_valid,
        )
        self.crossing_number += 1
        self.bcid = (self.bcid + 1) % 3564
        return crossing

    def schedule(self, crossing, strobe):
        """Timing of one crossing whose processing starts at a port strobe in cycle `strobe`."""
        links, pairs = self.links, self.pairs
        if self.last_start is not None:
            assert strobe >= self.last_start + 2
            previous = self.last_start
            if strobe < previous + 8:
                self.records[-1]["record_valid"] = False
            # a new strobe stops the remaining pairs of the previous crossing
            for cycle in range(strobe + 2, previous + 3 + pairs):
                kept = [a for a in self.actions.get(cycle, []) if a[0] != "sched"]
                if cycle > strobe + 2:
                    kept = [a for a in kept if a[0] != "rows"]
                self.actions[cycle] = kept
        self.last_start = strobe
        self.records.append(crossing)
        crossing["strobe"] = strobe

        state = self.link_state(self.rng, crossing["used"])
        self.at(strobe + 2, ("state", state))
        for j in range(pairs):
            self.at(strobe + 2 + j, ("sched", crossing, j))
            self.at(strobe + 3 + j, ("rows", crossing, j))
        close = strobe + pairs + 15
        self.at(close, ("close", crossing))

    def drive(self):
        dut = self.dut
        rng = self.rng
        links = self.links
        actions = self.actions.pop(self.cycle, [])
        if self.pending_settings:
            assert not self.actions and not self.expected_rt
            dut.banks_i.value = pack_array([self.settings.bank_word(b) for b in range(2)], BANK_BITS)
            dut.tables_i.value = pack_array([self.settings.table_word(b) for b in range(2)], TABLE_BITS)
            self.pending_settings = None

        sched = None
        rows = [rng.getrandbits(124) for _ in range(links)]
        state = None
        close = None
        for action in actions:
            if action[0] == "sched":
                sched = action[1:]
            elif action[0] == "rows":
                crossing, j = action[1:]
                for link in (2 * j, 2 * j + 1):
                    row = crossing["status"][link] << 120
                    for r in range(ROWS):
                        row |= crossing["towers"][link][r] << (10 * r)
                    rows[link] = row
            elif action[0] == "state":
                state = action[1]
            elif action[0] == "close":
                close = action[1]

        if sched:
            crossing, j = sched
            dut.sched_valid_i.value = 1
            dut.sched_first_i.value = int(j == 0)
            dut.sched_last_i.value = int(j == self.pairs - 1)
            dut.sched_pair_i.value = j
            dut.sched_crossing_i.value = crossing["number"]
            dut.sched_bank_i.value = crossing["bank"]
        else:
            dut.sched_valid_i.value = 0
            dut.sched_first_i.value = rng.randrange(2)
            dut.sched_last_i.value = rng.randrange(2)
            dut.sched_pair_i.value = rng.randrange(self.pairs)
            dut.sched_crossing_i.value = rng.randrange(1 << 16)
            dut.sched_bank_i.value = rng.randrange(2)
        dut.rows_i.value = pack_array(rows, 124)

        # the link state is sampled with the first pair only
        if state is None and self.unsampled_state_random:
            state = self.link_state(rng, [rng.randrange(2) for _ in range(links)])
        if state is not None:
            enabled, quarantined, joining = state
            dut.link_enabled_i.value = pack_array(enabled, 1)
            dut.link_quarantined_i.value = pack_array(quarantined, 1)
            dut.link_joining_i.value = pack_array(joining, 1)

        if close:
            dut.close_valid_i.value = 1
            dut.close_record_valid_i.value = int(close["record_valid"])
            dut.close_crossing_i.value = close["number"]
            dut.close_bcid_i.value = close["bcid"]
            dut.close_bank_i.value = close["bank"]
            record = reference_record(close, links, self.top_k, self.settings)
            close["record"] = record
            if close["record_valid"]:
                for k, word in enumerate(record_words(record)):
                    self.expected_rt[self.cycle + 1 + k] = (word, k == 0)
                self.rt_expected += 1
            # the ring is written, and the events are counted, in the next cycle
            write = self.cycle + 1
            self.ring_writes[write] = (close["number"] % RING_DEPTH, record, close["number"])
            valid = close["record_valid"]
            self.expected_events[write] = dict(
                processed=1,
                invalid=int(not valid),
                jet_overflow=int(valid and bool((record >> 14) & 1)),
                cluster_overflow=int(valid and bool((record >> 15) & 1)),
            )
        else:
            dut.close_valid_i.value = 0
            dut.close_record_valid_i.value = rng.randrange(2)
            dut.close_crossing_i.value = rng.randrange(1 << 16)
            dut.close_bcid_i.value = rng.randrange(1 << 12)
            dut.close_bank_i.value = rng.randrange(2)

        # a readout read of a slot already written, held until granted
        if self.read_request is None and self.ring and not self.in_reset and rng.random() < 0.3:
            self.read_request = rng.choice(sorted(self.ring))
        dut.record_req_valid_i.value = int(self.read_request is not None)
        dut.record_req_slot_i.value = self.read_request if self.read_request is not None else rng.randrange(RING_DEPTH)

    def check(self):
        dut = self.dut
        cycle = self.cycle

        # real-time words
        rt_valid = int(dut.rt_valid_o.value)
        rt_first = int(dut.rt_first_o.value)
        rt_data = int(dut.rt_data_o.value)
        expected = self.expected_rt.pop(cycle, None)
        if expected is None:
            assert rt_valid == 0, f"cycle {cycle}: real-time word not expected"
            assert rt_first == 0 and rt_data == 0, f"cycle {cycle}: real-time data while not valid"
        else:
            word, first = expected
            assert rt_valid == 1, f"cycle {cycle}: real-time word missing"
            assert rt_first == int(first), f"cycle {cycle}: first flag {rt_first}"
            assert rt_data == word, f"cycle {cycle}: real-time word {rt_data:#034x}, expected {word:#034x}"
            self.rt_records += int(first)

        # counter events
        events_word = int(dut.events_o.value)
        events = {name: (events_word >> (len(EVENTS) - 1 - i)) & 1 for i, name in enumerate(EVENTS)}
        wanted = self.expected_events.pop(cycle, {})
        for name in EVENTS:
            assert events[name] == wanted.get(name, 0), f"cycle {cycle}: event {name} is {events[name]}"

        # record ring reads
        write = self.ring_writes.get(cycle)
        if self.read_pending is not None:
            slot, record = self.read_pending
            data = int(dut.record_data_o.value)
            assert data == record, f"cycle {cycle}: ring slot {slot} read {data:#x}, expected {record:#x}"
            self.reads_checked += 1
            self.read_pending = None
        grant = int(dut.record_grant_o.value)
        if self.read_request is not None:
            assert grant == int(write is None), f"cycle {cycle}: grant {grant} beside write {write}"
            if grant:
                self.read_pending = (self.read_request, self.ring[self.read_request])
                self.read_request = None
        else:
            assert grant == 0
        if write is not None:
            slot, record, number = write
            self.ring[slot] = record
            self.written_at[cycle + 1] = number
            del self.ring_writes[cycle]

        # last written crossing
        if cycle in self.written_at:
            self.written = self.written_at.pop(cycle)
        if self.written is not None:
            assert int(dut.written_valid_o.value) == 1
            assert int(dut.written_crossing_o.value) == self.written, f"cycle {cycle}: written crossing"
        else:
            assert int(dut.written_valid_o.value) == 0

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.check()

    async def reset(self, cycles):
        """Reset in the middle of traffic: every crossing in flight is lost, the record ring keeps
        its contents."""
        while self.read_request is not None or self.read_pending is not None:
            await self.step()
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.in_reset = True
        for crossing in self.records:
            if "record" not in crossing:
                crossing["lost"] = True
        self.rt_expected -= sum(1 for _, first in self.expected_rt.values() if first)
        self.actions = {}
        self.expected_rt = {}
        self.expected_events = {}
        self.ring_writes = {}
        self.written_at = {}
        self.written = None
        self.last_start = None
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.check()
        for _ in range(cycles):
            await self.step()
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.check()

    async def run_until_idle(self):
        while self.actions or self.expected_rt or self.ring_writes or self.expected_events:
            await self.step()
        for _ in range(4):
            await self.step()

    async def read_back(self):
        """Read every written slot of the record ring once the traffic has stopped."""
        for slot in sorted(self.ring):
            self.read_request = slot
            await self.step()
            assert self.read_request is None
            await self.step()
        while self.read_pending is not None:
            await self.step()

    async def run_crossings(self, crossings, spacing=None, wait=True):
        strobe = self.cycle + 3
        for crossing in crossings:
            self.schedule(crossing, strobe)
            gap = 8 if spacing is None else spacing(self.rng)
            strobe += gap
        if wait:
            await self.run_until_idle()


async def start_bench(dut, seed, mode="random"):
    links = int(dut.LINKS.value)
    settings = Settings(random.Random(seed * 7 + 1), links, mode)
    bench = Bench(dut, seed, settings)
    await bench.start()
    return bench


def summary(bench):
    valid = sum(1 for crossing in bench.records if crossing["record_valid"] and not crossing.get("lost"))
    bench.dut._log.info(
        f"{len(bench.records)} crossings, {valid} valid, {bench.rt_records} real-time records, "
        f"{bench.reads_checked} ring reads checked"
    )
    assert bench.rt_records == bench.rt_expected
    if not any(crossing.get("lost") for crossing in bench.records):
        assert bench.rt_records == valid
    assert bench.reads_checked > 0


async def directed(dut, seed, generator, count=24, mode="random", **options):
    bench = await start_bench(dut, seed, mode)
    links = bench.links
    crossings = [bench.new_crossing(generator(bench.rng, links), **options) for _ in range(count)]
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)
    return bench


@cocotb.test()
async def proc_isolated_deposits(dut):
    await directed(dut, 1, grid_isolated, mode="plain", used=[1] * int(dut.LINKS.value), status=None)


@cocotb.test()
async def proc_jets_5x5(dut):
    await directed(dut, 2, grid_jets)


@cocotb.test()
async def proc_equal_neighbours(dut):
    # every one of the eight directions, then random plateaus
    bench = await start_bench(dut, 3, "plain")
    links = bench.links
    crossings = []
    for dc, dr in [(-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1)]:
        for value in (1, 300, 1023):
            grid = empty_grid(links)
            c0, r0 = bench.rng.randint(3, links - 4), bench.rng.randint(3, ROWS - 4)
            grid[c0][r0] = value
            grid[c0 + dc][r0 + dr] = value
            crossings.append(bench.new_crossing(grid, used=[1] * links, status=[0] * links))
    for _ in range(16):
        crossings.append(bench.new_crossing(grid_equal_neighbours(bench.rng, links)))
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)


def jet_slots(record):
    field = record >> 128
    slots = []
    for slot in range(8):
        value = (field >> (24 * slot)) & 0xFFFFFF
        if value:
            slots.append(dict(energy=value & 0x7FFF, row=(value >> 15) & 0xF, column=(value >> 19) & 0xF))
    return slots


@cocotb.test()
async def proc_narrow_deposits(dut):
    # one tower alone gives its jet at its own position, also on the first and last core rows and
    # columns, and of two towers side by side the larger one holds the jet
    bench = await start_bench(dut, 10, "plain")
    links = bench.links
    crossings = []
    expected = []
    for _ in range(12):
        grid = empty_grid(links)
        c, r = bench.rng.choice([2, 3, links - 4, links - 3]), bench.rng.randint(2, ROWS - 3)
        value = bench.rng.choice([1, bench.rng.randint(2, 1022), TOWER_FULL])
        grid[c][r] = value
        crossings.append(bench.new_crossing(grid, used=[1] * links, status=[0] * links))
        expected.append((c, r))
    for _ in range(12):
        grid = empty_grid(links)
        dc, dr = bench.rng.choice([(1, 0), (0, 1)])
        c, r = bench.rng.randint(2, links - 3 - dc), bench.rng.randint(2, ROWS - 3 - dr)
        high = bench.rng.randint(2, 1023)
        low = bench.rng.randint(1, high - 1)
        if bench.rng.random() < 0.5:
            grid[c][r], grid[c + dc][r + dr] = high, low
            expected.append((c, r))
        else:
            grid[c][r], grid[c + dc][r + dr] = low, high
            expected.append((c + dc, r + dr))
        crossings.append(bench.new_crossing(grid, used=[1] * links, status=[0] * links))
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)
    for crossing, (c, r) in zip(crossings, expected):
        jets = jet_slots(crossing["record"])
        assert [(jet["column"], jet["row"]) for jet in jets] == [(c, r)], f"jet of a deposit at {(c, r)}"


@cocotb.test()
async def proc_flat_fields(dut):
    # flat fields with zero cuts and seeds, where the tie order alone picks the maxima, then with
    # random settings
    bench = await start_bench(dut, 4, "plain")
    links = bench.links
    crossings = [
        bench.new_crossing(grid_flat(bench.rng, links), used=[1] * links, status=[0] * links) for _ in range(12)
    ]
    await bench.run_crossings(crossings)
    await bench.load(Settings(bench.rng, links))
    crossings = [bench.new_crossing(grid_flat(bench.rng, links)) for _ in range(12)]
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)


@cocotb.test()
async def proc_saturated_towers(dut):
    await directed(dut, 5, grid_saturated)


@cocotb.test()
async def proc_saturated_plateaus(dut):
    await directed(dut, 11, grid_saturated_plateau, mode="plain", used=[1] * int(dut.LINKS.value), status=None)


@cocotb.test()
async def proc_saturated_block_centre(dut):
    # a saturated 3x3 block clamps E3 over a 5x5 area and T at nine positions, and the unclamped
    # S3 still puts its one jet at the centre of the block
    bench = await start_bench(dut, 12, "plain")
    links = bench.links
    centres = [(min(6, links - 3), 5)]
    centres += [(bench.rng.randint(2, links - 3), bench.rng.randint(2, ROWS - 3)) for _ in range(11)]
    crossings = []
    for c0, r0 in centres:
        grid = empty_grid(links)
        for dc in (-1, 0, 1):
            for dr in (-1, 0, 1):
                grid[c0 + dc][r0 + dr] = TOWER_FULL
        crossings.append(bench.new_crossing(grid, used=[1] * links, status=[0] * links))
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)
    for crossing, centre in zip(crossings, centres):
        jets = jet_slots(crossing["record"])
        assert [(jet["column"], jet["row"]) for jet in jets] == [centre], f"jet of a block at {centre}"


@cocotb.test()
async def proc_every_core_tower_over_threshold(dut):
    # every core tower over its cut and over the seeds, so both lists overflow and the
    # multiplicities reach seven
    bench = await start_bench(dut, 6, "plain")
    links = bench.links
    crossings = []
    for _ in range(8):
        crossings.append(bench.new_crossing(grid_lattice(bench.rng, links), used=[1] * links, status=[0] * links))
    for _ in range(8):
        crossings.append(bench.new_crossing(grid_dense(bench.rng, links), used=[1] * links, status=[0] * links))
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)
    # the lattice gives one cluster and one jet a block, four a core column pair
    most = 4 * (bench.pairs - 2)
    for crossing in crossings[:8]:
        record = crossing["record"]
        assert (record >> 14) & 3 == (3 if most > bench.top_k else 0), "overflow bits of a lattice"
        assert (record >> 72) & 7 == min(7, most), "cluster multiplicity of a lattice"
        assert (record >> 48) & 7 == min(7, most), "jet multiplicity of a lattice"


@cocotb.test()
async def proc_masked_towers(dut):
    # masked and cut towers, some stuck at full scale, and unused or errored links at full scale
    bench = await start_bench(dut, 7, "random")
    links = bench.links
    for b in range(2):
        for link in range(MAX_LINKS):
            for row in range(ROWS):
                cut, _ = bench.settings.tables[b][link][row]
                bench.settings.tables[b][link][row] = (cut, int(bench.rng.random() < 0.25))
    await bench.load(bench.settings)
    crossings = []
    for _ in range(24):
        grid = grid_jets(bench.rng, links)
        for _ in range(4):
            grid[bench.rng.randrange(links)][bench.rng.randrange(ROWS)] = TOWER_FULL
        used = [int(bench.rng.random() > 0.2) for _ in range(links)]
        status = [bench.rng.choice([0, 0, 0, FRAME_ERROR, MISSING, BCID_MISMATCH, SECOND_FRAME]) for _ in range(links)]
        for link in range(links):
            if not used[link] or status[link]:
                grid[link] = [TOWER_FULL] * ROWS
        crossings.append(bench.new_crossing(grid, used=used, status=status))
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)


@cocotb.test()
async def proc_environment_deposits(dut):
    await directed(dut, 8, grid_environment, used=[1] * int(dut.LINKS.value))


@cocotb.test()
async def proc_random_traffic(dut):
    # random grids, links, banks and settings, link state changing outside its sampling cycle
    bench = await start_bench(dut, 9, "random")
    bench.unsampled_state_random = True
    crossings = [bench.new_crossing(grid_random(bench.rng, bench.links)) for _ in range(500)]
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)


@cocotb.test()
async def proc_cut_crossings(dut):
    # strobes early and late: a crossing given fewer than eight cycles is recorded invalid and
    # sends nothing, and never lends its towers or candidates to the next one
    bench = await start_bench(dut, 10, "random")
    crossings = [bench.new_crossing(grid_random(bench.rng, bench.links)) for _ in range(300)]
    await bench.run_crossings(crossings, spacing=lambda rng: rng.choice([2, 3, 4, 5, 6, 7, 8, 8, 8, 9, 12]))
    await bench.read_back()
    summary(bench)
    invalid = sum(1 for crossing in bench.records if not crossing["record_valid"])
    assert 10 < invalid < len(crossings) - 10, f"{invalid} invalid crossings"


@cocotb.test()
async def proc_invalid_close(dut):
    # crossings closed invalid after a full schedule, as the first crossings after reset are
    bench = await start_bench(dut, 11, "random")
    crossings = []
    for index in range(24):
        crossings.append(bench.new_crossing(grid_random(bench.rng, bench.links), record_valid=index % 3 != 1))
    await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)


@cocotb.test()
async def proc_reset_mid_traffic(dut):
    # resets at every cycle of a crossing's processing, then crossings right after the release
    bench = await start_bench(dut, 12, "random")
    links = bench.links
    for offset in range(0, bench.pairs + 20, 3):
        crossings = [bench.new_crossing(grid_random(bench.rng, links)) for _ in range(3)]
        await bench.run_crossings(crossings, wait=False)
        for _ in range(8 + offset):
            await bench.step()
        await bench.reset(bench.rng.randint(1, 3))
        crossings = [bench.new_crossing(grid_random(bench.rng, links)) for _ in range(2)]
        await bench.run_crossings(crossings)
    await bench.read_back()
    summary(bench)
    lost = sum(1 for crossing in bench.records if crossing.get("lost"))
    assert lost > 0, "no crossing was in flight at a reset"


BUILDS = [(16, 6), (16, 4), (16, 8), (8, 4), (8, 8), (12, 5)]

PROC_SOURCES = [
    ROOT / "rtl" / "jtp" / "sch_jtp_pkg.sv",
    ROOT / "rtl" / "sch_ram_1p.sv",
    ROOT / "rtl" / "jtp" / "sch_jtp_tower_prep.sv",
    ROOT / "rtl" / "jtp" / "sch_jtp_window.sv",
    ROOT / "rtl" / "jtp" / "sch_jtp_merge.sv",
    ROOT / "rtl" / "jtp" / "sch_jtp_sorter.sv",
    ROOT / "rtl" / "jtp" / "sch_jtp_record.sv",
    ROOT / "dv" / "jtp" / "tb" / "sch_jtp_proc_tb.sv",
]


@pytest.mark.parametrize("links,top_k", BUILDS)
def test_proc_chain(links, top_k):
    # the cocotb module lives beside this file, outside the runner's default path
    here = str(os.path.dirname(os.path.abspath(__file__)))
    paths = os.environ.get("PYTHONPATH", "").split(os.pathsep)
    if here not in paths:
        os.environ["PYTHONPATH"] = os.pathsep.join([here] + [path for path in paths if path])
    run(
        "test_jtp_proc_unit",
        "sch_jtp_proc_tb",
        parameters={"LINKS": links, "TOP_K": top_k},
        file_list=None,
        extra_sources=PROC_SOURCES,
        seed=links * 10 + top_k,
        run_name=f"test_proc_chain_{links}_{top_k}",
    )
