import bisect
import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tb.runner import ROOT, run

XING_MOD = 1 << 16
RING_DEPTH = 512
EXPIRE_AGE = 504
QUEUE_DEPTH = 16
PERIOD = 8
COUNT_MAX = 0xFFFF
JOIN_DISTANCE_MAX = 16
ROWS = 12
TOWER_MAX = 1023
TOWERS_W = 120
COUNTER_LAG = 4

# packed structs of sch_jtp_pkg, most significant field first
LINK_CTRL = [
    ("enable", 1),
    ("force_quarantine", 1),
    ("auto_rejoin", 1),
    ("delay", 3),
    ("error_weight", 8),
    ("error_limit", 16),
    ("stuck_limit", 16),
    ("rejoin_count", 16),
]
LINK_STATE = [
    ("enabled", 1),
    ("quarantined", 1),
    ("joining", 1),
    ("cause_forced", 1),
    ("cause_stuck", 1),
    ("cause_score", 1),
    ("score", 16),
    ("clean_run", 16),
    ("first_crossing", 16),
]
LINK_EVENTS = [("frame", 1), ("errored", 1), ("quarantine", 1)]
ROW = [
    ("second_frame", 1),
    ("missing", 1),
    ("bcid_mismatch", 1),
    ("frame_error", 1),
    ("towers", TOWERS_W),
]
ROW_STATUS = ("second_frame", "missing", "bcid_mismatch", "frame_error")
SCHED = [
    ("valid", 1),
    ("first", 1),
    ("last", 1),
    ("pair", 3),
    ("crossing", 16),
    ("bank", 1),
]
RING_REQ = [("valid", 1), ("slot", 9)]
GLOBAL_CTRL = [
    ("enable", 1),
    ("tower_readout", 1),
    ("orbit", 12),
    ("align", 4),
    ("queue_busy_level", 5),
    ("age_margin", 9),
    ("swap_armed", 1),
    ("swap_bcid", 12),
]
CLOSE = [("valid", 1), ("record_valid", 1), ("crossing", 16), ("bcid", 12), ("bank", 1)]
ACCEPT = [
    ("evid", 24),
    ("bcid", 12),
    ("crossing", 16),
    ("towers", 1),
    ("expired", 1),
    ("accepts_lost", 1),
    ("evid_jump", 1),
]
EVENTS = [
    ("processed", 1),
    ("invalid", 1),
    ("jet_overflow", 1),
    ("cluster_overflow", 1),
    ("accepted", 1),
    ("fragment", 1),
    ("accept_lost", 1),
    ("expired", 1),
    ("busy_crossing", 1),
    ("timing_error", 1),
    ("evid_mismatch", 1),
]
TIMING_EVENTS = ("accepted", "accept_lost", "evid_mismatch", "timing_error", "busy_crossing")


def width(fields):
    return sum(size for _, size in fields)


def pack(fields, values):
    word = 0
    for name, size in fields:
        word = (word << size) | (values.get(name, 0) & ((1 << size) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, size in reversed(fields):
        values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


def signed16(value):
    value %= XING_MOD
    return value - XING_MOD if value >= XING_MOD // 2 else value


def read(signal):
    return int(signal.value)


async def reset(dut, inputs):
    # clock and reset are written before the first evaluation, which could otherwise see a random
    # clock edge with random state
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    for name, value in inputs.items():
        getattr(dut, name).value = value
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def reset_in_traffic(dut, busy_inputs, reset_values, cycles=3):
    """Reset in mid-traffic with the inputs active. The reset ends at a falling edge, so the next
    bench step drives the first cycle after it."""
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(cycles):
        for name, value in busy_inputs.items():
            getattr(dut, name).value = value
        await ReadOnly()
        for name, value in reset_values.items():
            assert read(getattr(dut, name)) == value, f"{name} during reset"
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


class Timeline:
    """Values that take effect from a given cycle on."""

    def __init__(self, value):
        self.starts = [-(1 << 30)]
        self.values = [value]

    def set(self, cycle, value):
        assert cycle >= self.starts[-1]
        self.starts.append(cycle)
        self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.starts, cycle) - 1]


class CountCheck:
    """Counter events that a unit must pulse within the counter lag of their cause."""

    def __init__(self, name):
        self.name = name
        self.times = []
        self.seen = 0

    def expect(self, cycle):
        self.times.append(cycle)

    def check(self, cycle, pulse):
        self.seen += pulse
        low = bisect.bisect_right(self.times, cycle - 1 - COUNTER_LAG)
        high = bisect.bisect_right(self.times, cycle - 1)
        assert low <= self.seen <= high, (
            f"cycle {cycle}: {self.seen} {self.name} events, expected {low} to {high}"
        )

    def final(self):
        assert self.seen == len(self.times), f"{self.seen} {self.name} events, expected {len(self.times)}"


# link ingress


def row_errored(row):
    return any(row[name] for name in ROW_STATUS)


class LinkHealth:
    """Score, quarantine, rejoin and joining of one link, one cycle at a time."""

    def __init__(self):
        self.enabled = False
        self.first_crossing = 0
        self.run_start = 0
        self.join_distance = 0
        self.clear()

    def clear(self):
        self.quarantined = False
        self.joining = False
        self.causes = set()
        self.score = 0
        self.clean_run = 0
        self.missing_run = 0

    def state(self):
        return {
            "enabled": int(self.enabled),
            "quarantined": int(self.quarantined),
            "joining": int(self.joining),
            "cause_forced": int("forced" in self.causes),
            "cause_stuck": int("stuck" in self.causes),
            "cause_score": int("score" in self.causes),
            "score": self.score,
            "clean_run": self.clean_run,
            "first_crossing": self.first_crossing,
        }

    def step(self, ctrl, delay_write, strobe, close, row, row_crossing, crossing, align):
        """Returns (errored crossing scored, entry into quarantine, rejoin)."""
        if not ctrl["enable"]:
            self.enabled = False
            self.clear()
            return False, False, False
        rise = not self.enabled
        self.enabled = True
        was_quarantined = self.quarantined
        errored = close and row_errored(row)

        # score and stuck run, at every strobe that closes an interval
        set_score = set_stuck = False
        if close:
            limit = ctrl["error_limit"]
            raw = self.score + ctrl["error_weight"] if errored else max(self.score - 1, 0)
            set_score = limit != 0 and raw >= limit
            self.score = min(raw, limit)
            self.missing_run = min(self.missing_run + 1, COUNT_MAX) if row["missing"] else 0
            set_stuck = bool(row["missing"]) and 0 < ctrl["stuck_limit"] <= self.missing_run

        # clean run; a strobe in the cycle of a delay write neither counts nor rejoins
        counted = close and not delay_write
        fresh = counted and not errored and self.clean_run == 0
        if counted:
            self.clean_run = 0 if errored else min(self.clean_run + 1, COUNT_MAX)
        if delay_write:
            self.clean_run = 0
        if fresh:
            self.run_start = row_crossing

        forced = bool(ctrl["force_quarantine"])
        entering = not was_quarantined and (forced or set_stuck or set_score)
        rejoin = (
            counted
            and (self.quarantined or set_score)
            and not forced
            and ctrl["auto_rejoin"]
            and self.clean_run >= max(ctrl["rejoin_count"], 1)
        )
        if rejoin:
            self.quarantined = False
            self.causes = set()
            self.score = 0
        else:
            for cause, hit in (("forced", forced), ("stuck", set_stuck), ("score", set_score)):
                if hit:
                    self.causes.add(cause)
            self.quarantined = bool(self.causes)

        # joining, by the join distance G = K - S for the crossing K that the strobe opens
        if rise:
            self.joining = True
            self.first_crossing = (crossing + int(strobe) + 1 - ctrl["delay"]) % XING_MOD
            self.join_distance = ctrl["delay"] - 1
        elif rejoin:
            self.first_crossing = self.run_start
            self.join_distance = min(self.clean_run + ctrl["delay"], JOIN_DISTANCE_MAX)
            self.joining = self.join_distance < align
        elif strobe:
            self.join_distance = min(self.join_distance + 1, JOIN_DISTANCE_MAX)
            self.joining = self.join_distance < align
        return errored, entering, rejoin


class IngressBench:
    """One link behind an emulated timing unit with 16 links, checked every cycle."""

    def __init__(self, dut, seed, align, orbit, at_edge=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.at_edge = at_edge
        self.link = int(dut.LINK.value)
        self.pair = self.link // 2
        self.pairs = 8
        self.align = align
        self.orbit = orbit
        self.ctrl = {
            "enable": 0,
            "force_quarantine": 0,
            "auto_rejoin": 1,
            "delay": 0,
            "error_weight": 4,
            "error_limit": 12,
            "stuck_limit": 4,
            "rejoin_count": 5,
        }
        self.ctrl_next = None
        self.cycle = 0

        # timebase as the timing unit shows it
        self.crossing = 0
        self.bcid = 0
        self.port_bcid = self.rng.randrange(orbit)
        self.strobe_next = None
        self.sched = Timeline(None)
        self.sched_enable = True

        # intervals at the port
        self.interval_open = False
        self.interval_open_at_strobe = False
        self.frames = []
        self.closing = None

        # ring as the processing sees it (rows at their close) and as the macro holds it
        self.ring = {}
        self.ram = {}
        self.pending = None
        self.write_at = None
        self.request = None
        self.expect_proc = {}
        self.expect_ring = {}

        self.health = LinkHealth()
        self.expected_state = self.health.state()
        self.expected_events = {}
        self.stats = dict.fromkeys(
            ("rows", "bypass", "reads", "refused", "states", "errored", "entries", "rejoins"), 0
        )
        self.causes_seen = set()
        assert len(dut.ctrl_i) == width(LINK_CTRL)
        assert len(dut.state_o) == width(LINK_STATE)
        assert len(dut.proc_row_o) == width(ROW)
        assert len(dut.sched_i) == width(SCHED)

    def idle_inputs(self):
        return {
            "frame_valid_i": 0,
            "frame_data_i": 0,
            "frame_error_i": 0,
            "ctrl_i": pack(LINK_CTRL, self.ctrl),
            "delay_write_i": 0,
            "orbit_i": self.orbit,
            "align_i": self.align,
            "strobe_i": 0,
            "crossing_i": 0,
            "crossing_bcid_i": 0,
            "sched_i": 0,
            "ring_req_i": 0,
        }

    def sched_at(self, cycle):
        entry = self.sched.at(cycle)
        if entry is None:
            return None
        start, crossing = entry
        pair = cycle - start
        if 0 <= pair < self.pairs:
            return pair, crossing
        return None

    def close_row(self):
        delay = self.ctrl["delay"]
        expected = ((self.bcid - delay) % self.orbit) & 0xFF
        row = dict.fromkeys(ROW_STATUS, 0)
        row["towers"] = 0
        if not self.closing:
            row["missing"] = 1
        else:
            towers, byte, error = self.closing[0]
            row["towers"] = towers
            row["frame_error"] = error
            row["bcid_mismatch"] = int(byte != expected)
            row["second_frame"] = int(len(self.closing) > 1)
        return row, (self.crossing - delay) % XING_MOD

    async def step(self, port_strobe=False, strobe_bcid=0, frame=None, delay_write=False):
        dut = self.dut
        rng = self.rng
        cycle = self.cycle
        if self.at_edge:
            self.at_edge = False
        else:
            await FallingEdge(dut.clk_i)

        strobe = self.strobe_next is not None
        sched = self.sched_at(cycle)

        if self.request is None and self.ram and rng.random() < 0.4:
            self.request = rng.choice(list(self.ram))

        dut.strobe_i.value = int(strobe)
        dut.crossing_i.value = self.crossing
        dut.crossing_bcid_i.value = self.bcid
        dut.ctrl_i.value = pack(LINK_CTRL, self.ctrl)
        dut.delay_write_i.value = int(delay_write)
        dut.orbit_i.value = self.orbit
        dut.align_i.value = self.align
        if sched is None:
            dut.sched_i.value = 0
        else:
            pair, crossing = sched
            dut.sched_i.value = pack(
                SCHED,
                {
                    "valid": 1,
                    "first": int(pair == 0),
                    "last": int(pair == self.pairs - 1),
                    "pair": pair,
                    "crossing": crossing,
                    "bank": rng.getrandbits(1),
                },
            )
        dut.frame_valid_i.value = int(frame is not None)
        if frame is None:
            dut.frame_data_i.value = rng.getrandbits(128)
            dut.frame_error_i.value = rng.getrandbits(1)
        else:
            towers, byte, error = frame
            dut.frame_data_i.value = towers | (byte << TOWERS_W)
            dut.frame_error_i.value = error
        if self.request is None:
            dut.ring_req_i.value = pack(RING_REQ, {"valid": 0, "slot": rng.randrange(RING_DEPTH)})
        else:
            dut.ring_req_i.value = pack(RING_REQ, {"valid": 1, "slot": self.request})
        await ReadOnly()

        # rows read in the previous cycle
        if cycle in self.expect_proc:
            expected = self.expect_proc.pop(cycle)
            if expected is not None:
                seen = unpack(ROW, read(dut.proc_row_o))
                assert seen == expected, f"cycle {cycle}: processing row {seen} != {expected}"
                self.stats["rows"] += 1
        if cycle in self.expect_ring:
            expected = self.expect_ring.pop(cycle)
            if expected is not None:
                seen = unpack(ROW, read(dut.ring_row_o))
                assert seen == expected, f"cycle {cycle}: readout row {seen} != {expected}"
                self.stats["reads"] += 1

        # state and events from the previous cycles
        state = unpack(LINK_STATE, read(dut.state_o))
        assert state == self.expected_state, f"cycle {cycle}: state {state} != {self.expected_state}"
        self.stats["states"] += 1
        events = unpack(LINK_EVENTS, read(dut.events_o))
        expected_events = self.expected_events.pop(cycle, {})
        for name, _ in LINK_EVENTS:
            assert events[name] == expected_events.get(name, 0), f"cycle {cycle}: event {name}"

        # ring port: processing read, then the row write, then the readout
        proc_read = sched is not None and sched[0] == self.pair
        close = strobe and self.interval_open_at_strobe
        row = None
        row_crossing = 0
        if close:
            row, row_crossing = self.close_row()
        if proc_read:
            slot = sched[1] % RING_DEPTH
            self.expect_proc[cycle + 1] = self.ring.get(slot)
            if self.pending is not None and self.pending[0] == slot:
                self.stats["bypass"] += 1
        grant = self.request is not None and not proc_read and self.write_at != cycle
        assert read(dut.ring_grant_o) == int(grant), f"cycle {cycle}: grant"
        if grant:
            self.expect_ring[cycle + 1] = self.ram.get(self.request)
            self.request = None
        elif self.request is not None:
            self.stats["refused"] += 1
        if self.write_at == cycle:
            slot, written = self.pending
            self.ram[slot] = written
            self.pending = None
            self.write_at = None

        # health
        errored, entered, rejoined = self.health.step(
            self.ctrl,
            delay_write,
            strobe,
            close,
            row,
            row_crossing,
            self.crossing,
            self.align,
        )
        self.expected_state = self.health.state()
        self.causes_seen |= self.health.causes
        self.stats["errored"] += int(errored)
        self.stats["entries"] += int(entered)
        self.stats["rejoins"] += int(rejoined)
        events_next = self.expected_events.setdefault(cycle + 1, {})
        events_next["errored"] = int(errored)
        events_next["quarantine"] = int(entered)
        if frame is not None:
            self.expected_events.setdefault(cycle + 2, {})["frame"] = 1

        # timebase of the next cycle
        if strobe:
            self.crossing = (self.crossing + 1) % XING_MOD
            self.bcid = self.strobe_next
            self.strobe_next = None
            if self.sched_enable:
                self.sched.set(cycle + 1, (cycle + 1, (self.crossing - self.align) % XING_MOD))
            else:
                self.sched.set(cycle + 1, None)
        if close:
            slot = row_crossing % RING_DEPTH
            self.ring[slot] = row
            assert self.pending is None, "a close found the write register full"
            self.pending = (slot, row)
            next_sched = self.sched_at(cycle + 1)
            self.write_at = cycle + 2 if next_sched and next_sched[0] == self.pair else cycle + 1

        # the port cycle: a strobe closes the interval before this cycle's frame
        if port_strobe:
            assert self.strobe_next is None and not strobe
            self.interval_open_at_strobe = self.interval_open
            self.closing = self.frames
            self.frames = []
            self.interval_open = True
            self.strobe_next = strobe_bcid
        if frame is not None and self.interval_open:
            self.frames.append(frame)

        # a delay write shows its new value from the cycle after its pulse
        if self.ctrl_next is not None:
            self.ctrl = self.ctrl_next
            self.ctrl_next = None
        self.cycle += 1

    def plan_frames(self, kind, gap, bcid):
        rng = self.rng
        expected = ((bcid - self.ctrl["delay"]) % self.orbit) & 0xFF
        counts = {"good": 1, "missing": 0, "error": 1, "mismatch": 1, "double": 2, "triple": 3}
        count = min(counts[kind], gap)
        frames = {}
        for offset in sorted(rng.sample(range(gap), count)):
            towers = 0
            for row in range(ROWS):
                value = TOWER_MAX if rng.random() < 0.05 else rng.randrange(TOWER_MAX + 1)
                towers |= value << (10 * row)
            byte = expected
            if kind == "mismatch":
                byte = (expected + rng.randrange(1, 256)) & 0xFF
            frames[offset] = (towers, byte, int(kind == "error"))
        return frames

    async def interval(self, kind="good", gap=PERIOD, bcid_jump=0, change=None, change_at=0,
                       delay_write=False):
        """One strobe and the frames of its interval, with an optional control write."""
        self.port_bcid = (self.port_bcid + 1 + bcid_jump) % self.orbit
        frames = self.plan_frames(kind, gap, self.port_bcid)
        for offset in range(gap):
            write = False
            if change is not None and offset == change_at:
                updated = dict(self.ctrl, **change)
                if delay_write:
                    write = True
                    self.ctrl_next = updated
                else:
                    self.ctrl = updated
            await self.step(
                port_strobe=offset == 0,
                strobe_bcid=self.port_bcid,
                frame=frames.get(offset),
                delay_write=write,
            )

    async def intervals(self, count, kinds, gaps=(PERIOD,)):
        for _ in range(count):
            await self.interval(self.rng.choice(kinds), gap=self.rng.choice(gaps))

    async def wait_for(self, predicate, limit, kinds=("good",)):
        for _ in range(limit):
            if predicate():
                return
            await self.interval(self.rng.choice(kinds))
        assert predicate(), "condition not reached"


NOISY = ("good",) * 6 + ("missing", "error", "mismatch", "double")
BAD = ("error", "mismatch", "double", "triple", "good")


@cocotb.test()
async def ingress_rows_and_health(dut):
    seed = int(cocotb.plusargs.get("bench_seed", "1"))
    rng = random.Random(seed)
    align = rng.randrange(2, 9)
    bench = IngressBench(dut, seed, align=align, orbit=rng.choice((40, 3564)))
    await reset(dut, bench.idle_inputs())
    health = bench.health

    # frames before the first strobe belong to no interval
    for _ in range(5):
        await bench.step(frame=(rng.getrandbits(TOWERS_W), 0, 0))

    # rows are written while the link is disabled, with the readout reading in free cycles
    await bench.intervals(25, NOISY)

    # enable in a random cycle of the crossing, sometimes beside its strobe
    delay = rng.randrange(align)
    await bench.interval(change={"enable": 1, "delay": delay}, change_at=rng.randrange(3),
                         delay_write=True)
    assert health.enabled and health.joining
    await bench.wait_for(lambda: not health.joining, 20)

    # an error flood quarantines by score, and a clean run rejoins with joining
    await bench.wait_for(lambda: health.quarantined, 40, kinds=BAD)
    assert "score" in health.causes
    await bench.wait_for(lambda: not health.quarantined, 40)
    await bench.intervals(12, ("good",))

    # a dead link is quarantined as stuck
    await bench.wait_for(lambda: "stuck" in health.causes, 20, kinds=("missing",))

    # a delay write while quarantined restarts the clean run, also beside a closing strobe
    for change_at in (1, 0, 3):
        await bench.intervals(2, ("good",))
        delay = rng.randrange(align)
        await bench.interval(change={"delay": delay}, change_at=change_at, delay_write=True)
    await bench.wait_for(lambda: not health.quarantined, 40)
    await bench.wait_for(lambda: not health.joining, 20)

    # forced quarantine holds off the rejoin until it clears
    await bench.interval(change={"force_quarantine": 1}, change_at=rng.randrange(PERIOD))
    await bench.intervals(10, ("good",))
    assert health.quarantined and "forced" in health.causes
    await bench.interval(change={"force_quarantine": 0}, change_at=rng.randrange(PERIOD))
    await bench.wait_for(lambda: not health.quarantined, 20)

    # a limit lowered under the score raises the score cause again at a clean crossing, held at
    # the new limit, and the rejoin of the same strobe still clears it
    await bench.interval(change={"error_limit": 30, "error_weight": 9, "auto_rejoin": 0,
                                 "rejoin_count": 2})
    await bench.wait_for(lambda: health.score == 30, 20, kinds=("error",))
    await bench.interval(change={"error_limit": 20}, change_at=4)
    await bench.interval()
    assert health.quarantined and health.score == 20
    await bench.interval(change={"error_limit": 6, "auto_rejoin": 1}, change_at=4)
    await bench.interval()
    assert not health.quarantined and health.score == 0
    await bench.interval(change={"error_limit": 12, "error_weight": 4, "rejoin_count": 5})

    # a rejoin on a run that starts at its own strobe, with d = A - 1, needs no joining
    await bench.interval(change={"force_quarantine": 1})
    await bench.interval(change={"delay": align - 1}, change_at=3, delay_write=True)
    await bench.intervals(2, ("good",))
    await bench.interval("error")
    await bench.interval(change={"force_quarantine": 0, "rejoin_count": 1})
    assert health.quarantined
    await bench.interval()
    assert not health.quarantined and not health.joining
    await bench.interval(change={"rejoin_count": 5})

    # irregular strobes, two to fifteen cycles apart, with errors and BCID jumps
    for _ in range(80):
        await bench.interval(
            rng.choice(NOISY),
            gap=rng.randrange(2, 16),
            bcid_jump=rng.choice((0,) * 6 + (1, 5)),
        )

    # disable and enable again with a new delay in the same write
    await bench.interval(change={"enable": 0}, change_at=rng.randrange(PERIOD))
    await bench.intervals(5, NOISY)
    await bench.interval(change={"enable": 1, "delay": rng.randrange(align)},
                         change_at=rng.randrange(PERIOD), delay_write=True)

    # random traffic with auto-rejoin, limits and force changing now and then
    for _ in range(300):
        change = None
        if rng.random() < 0.05:
            change = rng.choice(
                (
                    {"auto_rejoin": rng.getrandbits(1)},
                    {"force_quarantine": int(rng.random() < 0.3)},
                    {"error_limit": rng.choice((0, 6, 12, 30))},
                    {"rejoin_count": rng.choice((0, 1, 3, 7))},
                    {"stuck_limit": rng.choice((0, 2, 5))},
                    {"error_weight": rng.choice((0, 1, 4, 9))},
                )
            )
        delay_write = False
        if change is None and health.quarantined and rng.random() < 0.05:
            change = {"delay": rng.randrange(align)}
            delay_write = True
        kinds = BAD if rng.random() < 0.2 else NOISY
        await bench.interval(
            rng.choice(kinds),
            gap=rng.choice((PERIOD,) * 8 + (3, 12)),
            change=change,
            change_at=rng.randrange(3),
            delay_write=delay_write,
        )
    await bench.intervals(4, ("good",))

    stats = bench.stats
    dut._log.info("link %d, A %d, stats %s", bench.link, align, stats)
    assert stats["rows"] > 200 and stats["reads"] > 200 and stats["refused"] > 20
    assert stats["entries"] >= 3 and stats["rejoins"] >= 3
    assert bench.causes_seen == {"forced", "stuck", "score"}

    # reset in mid-traffic with frames and strobes arriving, then a strobe and a frame in the
    # first cycle after it; the ring keeps its rows, which the new model does not know, and the
    # control takes its reset value with the registers
    orbit = bench.orbit
    bench = IngressBench(dut, seed + 50, align=align, orbit=orbit, at_edge=True)
    await reset_in_traffic(
        dut,
        {
            "frame_valid_i": 1,
            "strobe_i": 1,
            "ring_req_i": 0,
            "delay_write_i": 0,
            "ctrl_i": pack(LINK_CTRL, bench.ctrl),
        },
        {"state_o": 0, "events_o": 0},
    )
    health = bench.health
    bench.plan_frames = lambda kind, gap, bcid, plan=bench.plan_frames: {
        0: (rng.getrandbits(TOWERS_W), 0, 0),
        **{offset: frame for offset, frame in plan(kind, gap, bcid).items() if offset},
    }
    await bench.intervals(3, NOISY)
    await bench.interval(change={"enable": 1, "delay": rng.randrange(align)}, delay_write=True)
    await bench.wait_for(lambda: not health.joining, 20)
    await bench.intervals(30, NOISY)
    assert bench.stats["rows"] > 10 and bench.stats["states"] > 200


@cocotb.test()
async def ingress_align_raise(dut):
    """ALIGN raised after joining ended sets the joining bit again until G reaches the new A."""
    seed = int(cocotb.plusargs.get("bench_seed", "1"))
    rng = random.Random(seed + 400)
    bench = IngressBench(dut, seed + 400, align=1, orbit=3564)
    await reset(dut, bench.idle_inputs())
    health = bench.health

    # enabled with d = 0 under A = 1, joining ends two strobes later
    await bench.intervals(4, ("good",))
    await bench.interval(change={"enable": 1, "delay": 0}, change_at=rng.randrange(3),
                         delay_write=True)
    await bench.wait_for(lambda: not health.joining, 4)
    first = health.first_crossing

    # the raise to 15, as software may write it while the global enable is clear
    bench.align = 15
    await bench.interval()
    assert health.joining and unpack(LINK_STATE, read(dut.state_o))["joining"]

    # a rewrite of LINK_CTRL that keeps the enable set does not restart joining
    await bench.interval(change={"auto_rejoin": 1}, change_at=rng.randrange(PERIOD))
    assert health.first_crossing == first

    # the first crossing processed with the link again is S
    await bench.wait_for(lambda: not health.joining, 20)
    assert signed16(bench.crossing - bench.align - first) == 0

    # a raise while joining stretches it, and a lower A ends it sooner
    await bench.interval(change={"enable": 0}, change_at=rng.randrange(PERIOD))
    bench.align = 4
    await bench.interval(change={"enable": 1, "delay": 3}, change_at=rng.randrange(3),
                         delay_write=True)
    bench.align = 9
    await bench.intervals(3, ("good",))
    assert health.joining and health.join_distance == 5
    bench.align = 7
    await bench.wait_for(lambda: not health.joining, 20)
    assert health.join_distance == 7
    await bench.intervals(20, NOISY)
    assert health.join_distance == JOIN_DISTANCE_MAX and not health.joining


@cocotb.test()
async def ingress_long_quarantine(dut):
    """A rejoin after a forced quarantine held for more than 98,304 crossings."""
    seed = int(cocotb.plusargs.get("bench_seed", "1"))
    rng = random.Random(seed)
    align = rng.randrange(2, 16)
    delay = rng.randrange(align)
    bench = IngressBench(dut, seed, align=align, orbit=3564)
    await reset(dut, bench.idle_inputs())
    health = bench.health

    await bench.intervals(4, ("good",))
    await bench.interval(change={"enable": 1, "delay": delay}, change_at=2, delay_write=True)
    await bench.wait_for(lambda: not health.joining, 20)

    # strobes two or three cycles apart run the crossing counter once round and past half its
    # range quickly, and the clean run stops at 65535 on the way
    await bench.interval(change={"force_quarantine": 1}, change_at=rng.randrange(PERIOD))
    await bench.intervals(XING_MOD + XING_MOD // 2 + 100, ("good",), gaps=(2, 3))

    # released after the strobe of its interval, so the next strobe rejoins
    await bench.interval(change={"force_quarantine": 0}, change_at=rng.randrange(2, PERIOD))
    state = unpack(LINK_STATE, read(dut.state_o))
    assert state["quarantined"] and state["cause_forced"]
    assert state["clean_run"] == COUNT_MAX

    # G = R + d is far past A, so the joining bit clears at the rejoin strobe and the crossing
    # that it starts uses the link; K - A - S is negative as a signed 16-bit value here
    await bench.interval()
    state = unpack(LINK_STATE, read(dut.state_o))
    assert state["enabled"] and not state["quarantined"] and not state["joining"], state
    assert signed16(bench.crossing - align - state["first_crossing"]) < 0
    assert health.join_distance == JOIN_DISTANCE_MAX and bench.stats["rejoins"] == 1

    # the link keeps working, through an error flood and a second rejoin
    await bench.wait_for(lambda: health.quarantined, 40, kinds=BAD)
    await bench.wait_for(lambda: not health.quarantined, 40)
    await bench.wait_for(lambda: not health.joining, 20)
    await bench.intervals(10, NOISY)
    dut._log.info("link %d, A %d, d %d, stats %s", bench.link, align, delay, bench.stats)
    assert bench.stats["rejoins"] >= 2


# timing unit and accept queue


class Entry:
    def __init__(self, **fields):
        self.fields = fields
        self.must = None
        self.may = None

    def expire(self, must, may):
        if self.must is None or must < self.must:
            self.must, self.may = must, may

    def expired_at(self, cycle):
        """1 or 0, or None while the expiry may still be on its way."""
        if self.must is not None and cycle >= self.must:
            return 1
        if self.may is not None and cycle >= self.may:
            return None
        return 0


class TimingBench:
    """The timing unit against a model of strobes, the schedule, closes and the accept queue."""

    def __init__(self, dut, seed, at_edge=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.at_edge = at_edge
        self.links = int(dut.LINKS.value)
        self.pairs = self.links // 2
        self.ctrl = {
            "enable": 0,
            "tower_readout": 0,
            "orbit": 3564,
            "align": 4,
            "queue_busy_level": 12,
            "age_margin": 64,
            "swap_armed": 0,
            "swap_bcid": 0,
        }
        self.cycle = 0
        self.port = None

        # strobes
        self.crossing = 0
        self.bcid = 0
        self.announced = None
        self.last_strobe = None
        self.strobe_taken_prev = False
        self.strobes = 0
        self.last_started = False
        self.last_close = None
        self.bank = 0
        self.display = Timeline((0, 0))
        self.bank_shown = Timeline(0)
        self.sched = Timeline(None)
        self.strobe_cycles = set()
        self.swap_cycles = set()
        self.closes = {}
        self.closes_seen = []

        # processing and accepts
        self.first = None
        self.first_passed = False
        self.any_started = False
        self.latest = 0
        self.latest_strobes = None
        self.queue = deque()
        self.queued = []
        self.pops = []
        self.lost_pending = False
        self.busy_seen = {}
        self.busy_last = None
        self.accept_fate = None

        # generator's view of the port
        self.gen_bcid = self.rng.randrange(self.ctrl["orbit"])
        self.gen_evid = self.rng.getrandbits(24)

        self.counts = {name: CountCheck(name) for name in TIMING_EVENTS}
        self.stats = dict.fromkeys(
            ("closes", "invalid", "cut", "sched", "entries", "popped", "expired", "lost",
             "busy_checks", "swaps", "ignored", "irregular", "ambiguous", "skipped"),
            0,
        )
        assert len(dut.ctrl_i) == width(GLOBAL_CTRL)
        assert len(dut.head_o) == width(ACCEPT)
        assert len(dut.close_o) == width(CLOSE)
        assert len(dut.events_o) == width(EVENTS)

    def idle_inputs(self):
        return {
            "strobe_i": 0,
            "strobe_bcid_i": 0,
            "strobe_evid_i": 0,
            "accept_i": 0,
            "accept_bcid_i": 0,
            "accept_evid_i": 0,
            "ctrl_i": pack(GLOBAL_CTRL, self.ctrl),
            "head_pop_i": 0,
        }

    # model of one port cycle, with the control in force for it
    def port_cycle(self, port, ctrl):
        cycle = self.cycle - 1
        orbit = ctrl["orbit"]
        align = ctrl["align"]

        taken = port["strobe"] and not self.strobe_taken_prev
        if port["strobe"] and not taken:
            self.counts["timing_error"].expect(cycle)
            self.stats["ignored"] += 1
        self.strobe_taken_prev = taken
        if taken:
            self.strobe_cycles.add(cycle + 1)
            if self.busy_seen.get(cycle):
                self.counts["busy_crossing"].expect(cycle)
            if self.last_strobe is not None:
                gap = cycle - self.last_strobe
                if gap != PERIOD or port["bcid"] != (self.bcid + 1) % orbit:
                    self.counts["timing_error"].expect(cycle)
                    self.stats["irregular"] += 1
                if self.last_started and gap < PERIOD:
                    self.last_close["record_valid"] = 0
                    self.stats["cut"] += 1
            self.last_strobe = cycle
            self.crossing = (self.crossing + 1) % XING_MOD
            self.bcid = port["bcid"]
            self.announced = port["evid"]
            self.display.set(cycle + 2, (self.crossing, self.bcid))
            startup = self.strobes < align
            self.strobes += 1

            # a crossing at or before the latest one started is not processed again, compared
            # by strobes since reset rather than modulo 2^16
            again = self.latest_strobes is not None and self.strobes - align <= self.latest_strobes
            started = bool(ctrl["enable"]) and not again
            processed = (self.crossing - align) % XING_MOD
            if again and ctrl["enable"]:
                self.stats["skipped"] += 1
            if started:
                processed_bcid = (self.bcid - align) % orbit
                if ctrl["swap_armed"] and processed_bcid == ctrl["swap_bcid"]:
                    self.bank ^= 1
                    self.swap_cycles.add(cycle + 1)
                    self.bank_shown.set(cycle + 2, self.bank)
                    self.stats["swaps"] += 1
                close = {
                    "valid": 1,
                    "record_valid": int(not startup),
                    "crossing": processed,
                    "bcid": processed_bcid,
                    "bank": self.bank,
                }
                self.closes[cycle + self.pairs + 15] = close
                self.last_close = close
                if self.first is None:
                    self.first = processed
                self.any_started = True
                self.latest = processed
                self.latest_strobes = self.strobes - align

            # the test against the first processed crossing stops once 504 crossings are past it
            if self.first is not None and (self.crossing - self.first) % XING_MOD >= EXPIRE_AGE:
                self.first_passed = True
            self.last_started = started
            self.sched.set(cycle + 2, (cycle + 2, started, processed, self.bank))

            # age at the strobe
            for entry in self.queue:
                if (self.crossing - entry.fields["crossing"]) % XING_MOD >= EXPIRE_AGE:
                    entry.expire(cycle + 2, cycle + 2)

        self.accept_fate = None
        if port["accept"] and not ctrl["enable"]:
            self.accept_fate = "ignored"
        if port["accept"] and ctrl["enable"]:
            held = len(self.queued) - bisect.bisect_right(self.pops, cycle)
            self.accept_fate = "taken"
            if held >= QUEUE_DEPTH:
                self.lost_pending = True
                self.counts["accept_lost"].expect(cycle)
                self.stats["lost"] += 1
            else:
                accept_bcid = port["accept_bcid"]
                if self.bcid >= accept_bcid:
                    distance = self.bcid - accept_bcid
                else:
                    distance = self.bcid - accept_bcid + orbit
                crossing = (self.crossing - distance) % XING_MOD
                first = self.first
                if first is None:
                    first = self.crossing + 1 - align
                    if self.latest_strobes is not None and self.strobes + 1 - align <= self.latest_strobes:
                        first = self.latest + 1
                jump = int(self.announced is not None and port["accept_evid"] != self.announced)
                entry = Entry(
                    evid=port["accept_evid"],
                    bcid=accept_bcid,
                    crossing=crossing,
                    towers=ctrl["tower_readout"],
                    accepts_lost=int(self.lost_pending),
                    evid_jump=jump,
                )
                entry.appear = cycle + 3
                before_first = not self.first_passed and signed16(crossing - first) < 0
                if distance >= EXPIRE_AGE or before_first:
                    entry.expire(cycle + 3, cycle + 3)
                self.lost_pending = False
                self.queue.append(entry)
                self.queued.append(cycle)
                self.counts["accepted"].expect(cycle)
                if jump:
                    self.counts["evid_mismatch"].expect(cycle)
                self.stats["entries"] += 1

    def disable_cycle(self, ctrl):
        cycle = self.cycle
        if ctrl["enable"]:
            return
        self.first = None
        self.first_passed = False
        for entry in self.queue:
            started = self.any_started and signed16(self.latest - entry.fields["crossing"]) >= 0
            if not started:
                entry.expire(cycle + 2, cycle + 1)

    def busy_state(self, ctrl):
        """The busy conditions of this cycle, before its own accept."""
        # the entry that the readout takes in this cycle still counts
        held = len(self.queued) - bisect.bisect_left(self.pops, self.cycle)
        aged = 0
        head = self.head_seen
        if head is not None:
            expired = head.expired_at(self.cycle)
            age = (self.crossing - head.fields["crossing"]) % XING_MOD
            old = age + ctrl["age_margin"] >= RING_DEPTH
            if expired is None:
                aged = None if old else 0
            else:
                aged = int(old and not expired)
        return {"enable": ctrl["enable"], "held": held, "level": ctrl["queue_busy_level"], "aged": aged}

    @staticmethod
    def busy_expected(state, fate):
        """busy_o in the cycle after the state, with the accept of the state's cycle counted at
        once, or None when it may be either."""
        if state is None:
            return None
        if not state["enable"]:
            return 1

        # An accept that the enable's fall turns away may still count for that one cycle, because
        # busy rises for the enable a cycle later anyway.
        held = state["held"]
        taken = min(held + 1, QUEUE_DEPTH)
        counts = {"ignored": {held, taken}, "taken": {taken}}.get(fate, {held})
        reached = {count >= state["level"] for count in counts}
        if reached == {True} or state["aged"] == 1:
            return 1
        if reached == {False} and state["aged"] == 0:
            return 0
        return None

    def check_head(self):
        dut = self.dut
        cycle = self.cycle
        head = self.queue[0] if self.queue and self.queue[0].appear <= cycle else None
        assert read(dut.head_valid_o) == int(head is not None), f"cycle {cycle}: head valid"
        if head is None:
            return False
        seen = unpack(ACCEPT, read(dut.head_o))
        expired = head.expired_at(cycle)
        for name, value in head.fields.items():
            assert seen[name] == value, f"cycle {cycle}: head {name} {seen[name]} != {value}"
        if expired is None:
            self.stats["ambiguous"] += 1
        else:
            assert seen["expired"] == expired, (
                f"cycle {cycle}: head expired {seen['expired']}, expected from cycle {head.must}, "
                f"entry {head.fields} from cycle {head.appear - 3}, crossing {self.crossing}, "
                f"first {self.first}, latest {self.latest}, control {self.ctrl}"
            )
        return True

    async def step(self, strobe=None, accept=None, pop_rate=0.0):
        """strobe: (bcid, evid) or None; accept: (bcid, evid) or None."""
        dut = self.dut
        rng = self.rng
        cycle = self.cycle
        if self.at_edge:
            self.at_edge = False
        else:
            await FallingEdge(dut.clk_i)

        # head outputs come from registers only
        has_head = self.check_head()
        self.head_seen = self.queue[0] if has_head else None
        pop = has_head and rng.random() < pop_rate
        if pop:
            popped = self.queue.popleft()
            self.pops.append(cycle)
            self.stats["popped"] += 1
            self.stats["expired"] += int(popped.expired_at(cycle) == 1)

        dut.strobe_i.value = int(strobe is not None)
        dut.strobe_bcid_i.value = strobe[0] if strobe else rng.getrandbits(12) % self.ctrl["orbit"]
        dut.strobe_evid_i.value = strobe[1] if strobe else rng.getrandbits(24)
        dut.accept_i.value = int(accept is not None)
        dut.accept_bcid_i.value = accept[0] if accept else rng.getrandbits(12) % self.ctrl["orbit"]
        dut.accept_evid_i.value = accept[1] if accept else rng.getrandbits(24)
        dut.ctrl_i.value = pack(GLOBAL_CTRL, self.ctrl)
        dut.head_pop_i.value = int(pop)
        await ReadOnly()

        # the port cycle before this one, with the control that this cycle shows
        if self.port is not None:
            self.port_cycle(self.port, self.ctrl)
        self.disable_cycle(self.ctrl)
        self.port = {
            "strobe": strobe is not None,
            "bcid": strobe[0] if strobe else 0,
            "evid": strobe[1] if strobe else 0,
            "accept": accept is not None,
            "accept_bcid": accept[0] if accept else 0,
            "accept_evid": accept[1] if accept else 0,
        }

        # timebase and schedule
        assert read(dut.strobe_o) == int(cycle in self.strobe_cycles), f"cycle {cycle}: strobe"
        crossing, bcid = self.display.at(cycle)
        assert read(dut.crossing_o) == crossing, f"cycle {cycle}: crossing"
        assert read(dut.crossing_bcid_o) == bcid, f"cycle {cycle}: crossing bcid"
        assert read(dut.swap_taken_o) == int(cycle in self.swap_cycles), f"cycle {cycle}: swap"
        assert read(dut.active_bank_o) == self.bank_shown.at(cycle), f"cycle {cycle}: bank"
        sched = unpack(SCHED, read(dut.sched_o))
        expected = {name: 0 for name, _ in SCHED}
        entry = self.sched.at(cycle)
        if entry is not None:
            start, started, processed, bank = entry
            pair = cycle - start
            if started and pair < self.pairs:
                expected = {
                    "valid": 1,
                    "first": int(pair == 0),
                    "last": int(pair == self.pairs - 1),
                    "pair": pair,
                    "crossing": processed,
                    "bank": bank,
                }
                self.stats["sched"] += 1
        if sched["valid"] or expected["valid"]:
            assert sched == expected, f"cycle {cycle}: schedule {sched} != {expected}"
        close = unpack(CLOSE, read(dut.close_o))
        expected = self.closes.pop(cycle, None)
        if expected is None:
            assert close["valid"] == 0, f"cycle {cycle}: unexpected close {close}"
        else:
            assert close == expected, f"cycle {cycle}: close {close} != {expected}"
            self.closes_seen.append(close)
            self.stats["closes"] += 1
            self.stats["invalid"] += int(not expected["record_valid"])

        # busy follows the conditions of the cycle before, whose accept already counts
        busy = read(dut.busy_o)
        self.busy_seen[cycle] = busy
        expected = self.busy_expected(self.busy_last, self.accept_fate)
        if expected is not None:
            head = self.queue[0].fields if self.queue else None
            assert busy == expected, (
                f"cycle {cycle}: busy {busy} != {expected}, conditions {self.busy_last}, accept "
                f"{self.accept_fate}, head {head}, level {read(dut.queue_count_o)}"
            )
            self.stats["busy_checks"] += 1
        self.busy_last = self.busy_state(self.ctrl)
        assert read(dut.queue_count_o) <= QUEUE_DEPTH

        # counter events
        events = unpack(EVENTS, read(dut.events_o))
        for name, value in events.items():
            if name in self.counts:
                self.counts[name].check(cycle, value)
            else:
                assert value == 0, f"cycle {cycle}: event {name} from the timing unit"

        # the registers clear the arm when the swap is taken
        if cycle in self.swap_cycles:
            self.ctrl = dict(self.ctrl, swap_armed=0)
        self.cycle += 1

    # stimulus
    def next_strobe(self, bcid_jump=0):
        self.gen_bcid = (self.gen_bcid + 1 + bcid_jump) % self.ctrl["orbit"]
        self.gen_evid = (self.gen_evid + self.rng.randrange(1, 3)) % (1 << 24)
        return self.gen_bcid, self.gen_evid

    def make_accept(self, distance, jump=False):
        bcid = (self.gen_bcid - distance) % self.ctrl["orbit"]
        evid = self.gen_evid if not jump else (self.gen_evid + 7) % (1 << 24)
        return bcid, evid

    async def crossings(self, count, gaps=(PERIOD,), accept_rate=0.0, distances=(0, 40),
                        pop_rate=0.3, jumps=0.0, bcid_jumps=0.0, doubles=0.0):
        rng = self.rng
        for _ in range(count):
            gap = rng.choice(gaps)
            strobe = self.next_strobe(rng.randrange(1, 4) if rng.random() < bcid_jumps else 0)
            accept_at = rng.randrange(gap) if rng.random() < accept_rate else None
            # a burst of strobes in consecutive cycles, of which the first and third are taken
            burst = 1
            if rng.random() < doubles and gap > 2:
                burst = rng.randrange(2, min(gap - 1, 3) + 1)
            for offset in range(gap):
                accept = None
                if offset == accept_at:
                    distance = rng.randrange(distances[0], distances[1] + 1)
                    accept = self.make_accept(distance, rng.random() < jumps)
                await self.step(
                    strobe=strobe if offset < burst else None,
                    accept=accept,
                    pop_rate=pop_rate,
                )

    async def idle(self, cycles, pop_rate=0.0):
        for _ in range(cycles):
            await self.step(pop_rate=pop_rate)

    def final(self):
        for count in self.counts.values():
            count.final()


async def timing_run(dut, seed, enable_first):
    rng = random.Random(seed)
    bench = TimingBench(dut, seed)
    bench.ctrl["align"] = rng.randrange(1, 16)
    bench.ctrl["enable"] = int(enable_first)
    await reset(dut, bench.idle_inputs())

    # accepts before the first strobe, with no event ID announced yet
    for _ in range(3):
        await bench.step(accept=bench.make_accept(rng.randrange(4), jump=True), pop_rate=1.0)
        await bench.idle(2, pop_rate=1.0)

    # accepts are ignored while the enable is clear; the first A strobes close invalid
    await bench.crossings(6, accept_rate=1.0, distances=(0, 3))
    bench.ctrl["enable"] = 1
    await bench.crossings(20, accept_rate=0.8, distances=(0, 20), pop_rate=0.5)

    # regular traffic, accepts in the strobe's cycle and at any distance
    bench.ctrl["tower_readout"] = 1
    await bench.crossings(150, accept_rate=0.3, distances=(0, 520), pop_rate=0.3, jumps=0.05)
    await bench.crossings(40, accept_rate=1.0, distances=(0, 2), pop_rate=0.9)

    # early, late and ignored strobes and BCID jumps
    await bench.crossings(
        120,
        gaps=(PERIOD,) * 4 + tuple(range(2, 16)),
        accept_rate=0.3,
        distances=(0, 30),
        pop_rate=0.3,
        bcid_jumps=0.1,
        doubles=0.1,
    )
    await bench.crossings(10)

    # a bank swap at a named BCID
    align = bench.ctrl["align"]
    bench.ctrl["swap_bcid"] = (bench.gen_bcid + 5 - align) % bench.ctrl["orbit"]
    bench.ctrl["swap_armed"] = 1
    await bench.crossings(10, accept_rate=0.3)
    assert bench.ctrl["swap_armed"] == 0

    # an accept in the cycle of the first strobe that starts processing, at distances around A
    for distance in (align - 1, align, align + 1):
        bench.ctrl["enable"] = 0
        await bench.idle(3)
        bench.ctrl["enable"] = 1
        strobe = bench.next_strobe()
        await bench.step(strobe=strobe, accept=bench.make_accept(distance), pop_rate=1.0)
        await bench.idle(PERIOD - 1, pop_rate=1.0)
        await bench.crossings(4, pop_rate=1.0)

    # a full queue drops accepts and flags the next queued one
    await bench.crossings(30, pop_rate=1.0)
    bench.ctrl["queue_busy_level"] = rng.choice((8, 12, 16))
    await bench.crossings(22, accept_rate=1.0, distances=(0, 10), pop_rate=0.0)
    await bench.crossings(30, accept_rate=0.5, distances=(0, 10), pop_rate=0.4)

    # aging to expiry at 504 crossings, and busy from the oldest entry's age
    await bench.crossings(30, pop_rate=1.0)
    bench.ctrl["age_margin"] = rng.choice((0, 64, 300))
    await bench.crossings(1, accept_rate=1.0, distances=(0, 0))
    await bench.crossings(EXPIRE_AGE + 6, pop_rate=0.0)
    await bench.crossings(4, pop_rate=1.0)

    # accepts at the edge of the ring's reach, once that is past the first processed crossing, in
    # every cycle of a crossing, so that some meet a strobe on their way into the queue
    await bench.crossings(4, pop_rate=1.0)
    for distance in (EXPIRE_AGE - 2, EXPIRE_AGE - 1, EXPIRE_AGE):
        for offset in range(PERIOD):
            strobe = bench.next_strobe()
            for cycle in range(PERIOD):
                accept = bench.make_accept(distance) if cycle == offset else None
                await bench.step(strobe=strobe if cycle == 0 else None, accept=accept,
                                 pop_rate=1.0)

    # clearing the enable expires entries whose processing has not started
    await bench.crossings(6, accept_rate=1.0, distances=(0, 6), pop_rate=0.0)
    await bench.crossings(1, accept_rate=1.0, distances=(0, 0), pop_rate=0.0)
    bench.ctrl["enable"] = 0
    await bench.idle(rng.randrange(2, 12))
    bench.ctrl["align"] = rng.randrange(1, 16)
    await bench.crossings(3, accept_rate=1.0)
    bench.ctrl["enable"] = 1
    await bench.crossings(10, accept_rate=1.0, distances=(0, 20), pop_rate=0.3)

    # ALIGN raised from 3 to 14 across a disable of a few cycles: the strobes that name crossings
    # already processed start nothing, and accepts meanwhile judge against the crossing after them
    bench.ctrl["enable"] = 0
    await bench.idle(2)
    bench.ctrl["align"] = 3
    await bench.idle(2)
    bench.ctrl["enable"] = 1
    await bench.crossings(20, pop_rate=1.0)
    bench.ctrl["enable"] = 0
    await bench.idle(2)
    bench.ctrl["align"] = 14
    await bench.idle(2)
    bench.ctrl["enable"] = 1
    await bench.crossings(16, accept_rate=1.0, distances=(0, 16), pop_rate=0.5)
    await bench.crossings(10, pop_rate=1.0)

    # a short orbit wraps the BCID distance
    bench.ctrl["enable"] = 0
    await bench.idle(3)
    bench.ctrl["orbit"] = 40
    bench.gen_bcid %= 40
    bench.ctrl["enable"] = 1
    await bench.crossings(100, accept_rate=0.5, distances=(0, 39), pop_rate=0.5)
    await bench.crossings(40, pop_rate=1.0)
    bench.final()

    stats = bench.stats
    dut._log.info("links %d, A %d, stats %s", bench.links, bench.ctrl["align"], stats)
    assert stats["closes"] > 300 and stats["invalid"] > 10 and stats["cut"] > 10
    assert stats["expired"] > 5 and stats["lost"] > 0 and stats["swaps"] == 1
    assert stats["ignored"] > 0 and stats["irregular"] > 10 and stats["busy_checks"] > 1000
    assert stats["skipped"] >= 8

    # reset in mid-traffic with strobes and accepts arriving and entries queued, then a strobe
    # and an accept in the first cycle after it
    await bench.crossings(4, accept_rate=1.0, distances=(0, 3), pop_rate=0.0)
    control = dict(bench.ctrl)
    await reset_in_traffic(
        dut,
        {"strobe_i": 1, "accept_i": 1, "head_pop_i": 0},
        {
            "busy_o": 1,
            "strobe_o": 0,
            "crossing_o": 0,
            "sched_o": 0,
            "close_o": 0,
            "head_valid_o": 0,
            "queue_count_o": 0,
            "swap_taken_o": 0,
            "active_bank_o": 0,
            "events_o": 0,
        },
    )
    bench = TimingBench(dut, seed + 7, at_edge=True)
    bench.ctrl = dict(control, swap_armed=0)
    bench.gen_bcid %= bench.ctrl["orbit"]
    strobe = bench.next_strobe()
    await bench.step(strobe=strobe, accept=bench.make_accept(0), pop_rate=1.0)
    await bench.idle(PERIOD - 1, pop_rate=1.0)
    await bench.crossings(40, accept_rate=0.5, distances=(0, 20), pop_rate=0.5)
    await bench.crossings(20, pop_rate=1.0)
    bench.final()
    assert bench.stats["entries"] > 10 and bench.stats["invalid"] >= bench.ctrl["align"]


@cocotb.test()
async def timing_long_run(dut):
    """Accepts keep their data past 32,768 crossings after the enable."""
    rng = random.Random(int(cocotb.plusargs.get("bench_seed", "1")) + 200)
    bench = TimingBench(dut, rng.randrange(1 << 16))
    bench.ctrl["enable"] = 1
    await reset(dut, bench.idle_inputs())

    # strobes every other cycle run the crossing counter round quickly, with an accept now and
    # then at a short distance
    for crossing in range(XING_MOD // 2 + 1200):
        accept = None
        if crossing % 97 == 0 and crossing > RING_DEPTH:
            accept = bench.make_accept(rng.randrange(20))
        await bench.step(strobe=bench.next_strobe(), accept=accept, pop_rate=1.0)
        await bench.step(pop_rate=1.0)
    await bench.crossings(20, accept_rate=1.0, distances=(0, 40), pop_rate=1.0)
    bench.final()
    expired = bench.stats["expired"]
    dut._log.info("long run: %d entries, %d expired", bench.stats["entries"], expired)
    assert bench.stats["entries"] > 300 and expired == 0


@cocotb.test()
async def timing_long_disable(dut):
    """Processing resumes after the block was disabled for more than 32,767 crossings."""
    rng = random.Random(int(cocotb.plusargs.get("bench_seed", "1")) + 300)
    bench = TimingBench(dut, rng.randrange(1 << 16))
    bench.ctrl["align"] = rng.randrange(1, 16)
    bench.ctrl["enable"] = 1
    await reset(dut, bench.idle_inputs())
    await bench.crossings(40, accept_rate=0.3, distances=(0, 20), pop_rate=0.5)
    last_before = bench.closes_seen[-1]["crossing"]

    # strobes every other cycle while disabled, and ALIGN written during the disable
    bench.ctrl["enable"] = 0
    await bench.idle(3)
    for _ in range(XING_MOD // 2 + 100):
        await bench.step(strobe=bench.next_strobe())
        await bench.step()
    align = rng.randrange(1, 16)
    bench.ctrl["align"] = align
    await bench.idle(3)
    bench.ctrl["enable"] = 1
    opened = bench.crossing
    closes = len(bench.closes_seen)

    # every strobe after the enable starts crossing K - A, the first one included
    count = 30
    await bench.crossings(count, accept_rate=0.5, distances=(0, 20), pop_rate=0.5)
    await bench.idle(bench.pairs + 20, pop_rate=1.0)
    started = [close["crossing"] for close in bench.closes_seen[closes:]]
    expected = [(opened + index - align) % XING_MOD for index in range(1, count + 1)]
    assert started == expected, f"started {started[:4]}, expected {expected[:4]}"
    assert signed16(expected[0] - last_before) < 0
    assert bench.stats["skipped"] == 0
    await bench.crossings(10, accept_rate=1.0, distances=(0, 30), pop_rate=1.0)
    await bench.idle(bench.pairs + 20, pop_rate=1.0)
    bench.final()


@cocotb.test()
async def timing_busy_allowance(dut):
    """A trigger that sends no more than 16 - level accepts from the cycle in which busy rises
    loses none, wherever in their crossings the accepts fall, and the next accept is lost."""
    rng = random.Random(int(cocotb.plusargs.get("bench_seed", "1")) + 400)
    bench = TimingBench(dut, rng.randrange(1 << 16))
    bench.ctrl["enable"] = 1
    await reset(dut, bench.idle_inputs())
    await bench.crossings(4, pop_rate=1.0)

    rounds = [(PERIOD - 1, then) for then in range(PERIOD)]
    rounds += [(rng.randrange(PERIOD), rng.randrange(PERIOD)) for _ in range(4)]
    for level in (12, 4, 16):
        bench.ctrl["queue_busy_level"] = level
        for first, then in rounds:
            # the accepts up to the busy level at one offset of their crossings, the later ones at
            # another, one a crossing, with the queue never taken from
            sent = []
            rise = None
            after_rise = 0
            while after_rise <= QUEUE_DEPTH - level:
                offset = first if len(sent) < level else then
                strobe = bench.next_strobe()
                for cycle in range(PERIOD):
                    accept = bench.make_accept(0) if cycle == offset else None
                    await bench.step(strobe=strobe if cycle == 0 else None, accept=accept)
                    if rise is None and bench.busy_seen[bench.cycle - 1]:
                        rise = bench.cycle - 1
                    if accept is not None:
                        sent.append(bench.cycle - 1)
                        after_rise += int(rise is not None)

            # every accept but the last is queued
            await bench.step()
            queued = [cycle for cycle in sent if cycle in set(bench.queued)]
            assert queued == sent[:-1], (
                f"level {level}, offsets {first} {then}: {len(queued)} of {len(sent)} accepts "
                f"queued, busy from cycle {rise}, accepts in {sent}"
            )

            # empty the queue until busy falls
            await bench.crossings(6, pop_rate=1.0)
            assert not bench.busy_seen[bench.cycle - 1]
    bench.final()


@cocotb.test()
async def timing_enabled_late(dut):
    await timing_run(dut, int(cocotb.plusargs.get("bench_seed", "1")), enable_first=False)


@cocotb.test()
async def timing_enabled_at_reset(dut):
    await timing_run(dut, int(cocotb.plusargs.get("bench_seed", "1")) + 100, enable_first=True)


TESTS = Path(__file__).resolve().parent


def sources(*names):
    return [ROOT / "rtl" / "jtp" / "sch_jtp_pkg.sv"] + [ROOT / "rtl" / "jtp" / name for name in names]


@pytest.mark.parametrize("link", [0, 5, 15])
def test_jtp_link_ingress(link, monkeypatch):
    monkeypatch.setenv("PYTHONPATH", str(TESTS))
    run(
        "test_jtp_front_unit",
        "sch_jtp_link_ingress",
        parameters={"LINK": link},
        file_list=None,
        extra_sources=[ROOT / "rtl" / "sch_ram_1p.sv"] + sources("sch_jtp_link_ingress.sv"),
        testcase=["ingress_rows_and_health", "ingress_align_raise"],
        plusargs=[f"+bench_seed={link + 1}"],
    )


def test_jtp_link_ingress_long_quarantine(monkeypatch):
    monkeypatch.setenv("PYTHONPATH", str(TESTS))
    run(
        "test_jtp_front_unit",
        "sch_jtp_link_ingress",
        parameters={"LINK": 5},
        file_list=None,
        extra_sources=[ROOT / "rtl" / "sch_ram_1p.sv"] + sources("sch_jtp_link_ingress.sv"),
        testcase="ingress_long_quarantine",
        plusargs=["+bench_seed=9"],
    )


@pytest.mark.parametrize("links", [16, 8])
def test_jtp_timing(links, monkeypatch):
    monkeypatch.setenv("PYTHONPATH", str(TESTS))
    run(
        "test_jtp_front_unit",
        "sch_jtp_timing_tb",
        parameters={"LINKS": links},
        file_list=None,
        extra_sources=sources("sch_jtp_accept_queue.sv", "sch_jtp_timing.sv")
        + [ROOT / "dv" / "jtp" / "tb" / "sch_jtp_timing_tb.sv"],
        testcase=["timing_enabled_late", "timing_enabled_at_reset", "timing_busy_allowance"]
        + (["timing_long_run"] if links == 16 else []),
        plusargs=[f"+bench_seed={links}"],
    )


def test_jtp_timing_long_disable(monkeypatch):
    monkeypatch.setenv("PYTHONPATH", str(TESTS))
    run(
        "test_jtp_front_unit",
        "sch_jtp_timing_tb",
        parameters={"LINKS": 16},
        file_list=None,
        extra_sources=sources("sch_jtp_accept_queue.sv", "sch_jtp_timing.sv")
        + [ROOT / "dv" / "jtp" / "tb" / "sch_jtp_timing_tb.sv"],
        testcase="timing_long_disable",
        plusargs=["+bench_seed=16"],
    )
