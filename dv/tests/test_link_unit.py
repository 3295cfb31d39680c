import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from tb.runner import ROOT, run

XING_MOD = 1 << 16
EVID_MOD = 1 << 24
SEQ_MOD = 1 << 7
COUNT_MAX = 0xFFFF
PERIOD = 8
RING_DEPTH = 512
REACH = 510
JOIN_SPAN = 1024
GUARD_SPAN = 512
QUEUE_DEPTH = 16
PTR_MOD = 32
ORBIT = 3564

# a short orbit wraps the bcid many times in one run
SHORT_ORBIT = 600

# no arrival delay reaches this split delay
SPLIT_NONE = 16

# packed structs of sch_pkg, most significant field first
LINK_CTRL = [
    ("enable", 1),
    ("force_quarantine", 1),
    ("auto_rejoin", 1),
    ("delay", 4),
    ("error_weight", 8),
    ("error_limit", 16),
    ("stuck_limit", 16),
    ("rejoin_count", 16),
    ("weight", 4),
    ("raw_rate", 8),
    ("raw_burst", 16),
]
LINK_STATE = [("active", 1), ("joining", 1), ("clean_since", 16)]
LINK_HEALTH = [
    ("quarantined", 1),
    ("cause_forced", 1),
    ("cause_stuck", 1),
    ("cause_score", 1),
    ("score", 16),
    ("clean_run", 16),
]
ROW_STATUS = [("missing", 1), ("bcid_mismatch", 1), ("frame_error", 1)]
RING_REQ = [("valid", 1), ("addr", 9)]
GLOBAL_CTRL = [
    ("enable", 1),
    ("orbit", 12),
    ("amp_min", 16),
    ("link_busy_level", 4),
    ("queue_busy_level", 5),
    ("swap_evid", 24),
    ("window1", 4),
    ("offset1", 8),
    ("window0", 4),
    ("offset0", 8),
]
ACCEPT = [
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
SYNC_STATUS = [
    ("active_bank", 1),
    ("swap_armed", 1),
    ("bank_idle", 2),
    ("count1", 12),
    ("count0", 12),
    ("queue_level", 5),
    ("queue_busy", 1),
]
GLOBAL_COUNT = [("accept", 1), ("accept_lost", 1), ("evid_mismatch", 1), ("timing_error", 1)]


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


def pack_array(fields, items):
    word = 0
    for index, item in enumerate(items):
        word |= pack(fields, item) << (index * width(fields))
    return word


def unpack_array(fields, word, count):
    mask = (1 << width(fields)) - 1
    return [unpack(fields, (word >> (index * width(fields))) & mask) for index in range(count)]


def signed16(value):
    value %= XING_MOD
    return value - XING_MOD if value >= XING_MOD // 2 else value


def read(signal):
    return int(signal.value)


async def reset(dut, inputs):
    # Clock and reset are set before the first evaluation, because a random start value of
    # the clock would otherwise give an edge with random state and reset.
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    for name, value in inputs.items():
        getattr(dut, name).value = value
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


# link ingress


class IngressModel:
    """Ring rows and link health of one link, from the specification."""

    def __init__(self):
        self.enabled = False
        self.clean_since = 0
        self.run_start = 0
        self.rows = {}
        self.written = XING_MOD - 1
        self.errored = 0
        self.rejoins = 0
        self.opened = False
        self.clear()

    def clear(self):
        self.quarantined = False
        self.causes = set()
        self.score = 0
        self.clean_run = 0
        self.missing_run = 0
        self.joining = False

    def close(self, xing, ctrl, frames, bcid):
        row_xing = (xing - ctrl["delay"]) % XING_MOD

        # the first strobe after reset closes no interval, and the written crossing still moves on
        if not self.opened:
            self.opened = True
            self.written = row_xing
            return

        expected_byte = ((bcid - ctrl["delay"]) % ORBIT) & 0xFF
        if frames:
            samples, byte, error = frames[0]
            mismatch = int(byte != expected_byte)
            status = {"missing": 0, "bcid_mismatch": mismatch, "frame_error": error}
        else:
            samples = 0
            status = {"missing": 1, "bcid_mismatch": 0, "frame_error": 0}
        self.rows[row_xing % RING_DEPTH] = (row_xing, samples, status)
        self.written = row_xing
        if not self.enabled:
            return

        errored = any(status.values()) or len(frames) > 1
        limit = ctrl["error_limit"]
        if errored:
            self.errored += 1
            self.score = min(self.score + ctrl["error_weight"], limit)
        else:
            self.score = min(max(self.score - 1, 0), limit)
        causes = set()
        if limit and self.score >= limit:
            causes.add("score")
        self.missing_run = min(self.missing_run + 1, COUNT_MAX) if status["missing"] else 0
        if ctrl["stuck_limit"] and self.missing_run >= ctrl["stuck_limit"]:
            causes.add("stuck")
        if errored:
            self.clean_run = 0
        else:
            if self.clean_run == 0:
                self.run_start = row_xing
            self.clean_run = min(self.clean_run + 1, COUNT_MAX)
        if causes:
            self.quarantined = True
            self.causes |= causes
        else:
            self.try_rejoin(ctrl)

    def try_rejoin(self, ctrl):
        target = max(ctrl["rejoin_count"], 1)
        if (
            self.quarantined
            and not ctrl["force_quarantine"]
            and ctrl["auto_rejoin"]
            and self.clean_run >= target
        ):
            self.quarantined = False
            self.causes = set()
            self.score = 0
            self.joining = True
            self.clean_since = self.run_start
            self.rejoins += 1

    def age_join(self, xing):
        if self.joining and signed16(xing - self.clean_since) >= JOIN_SPAN:
            self.joining = False

    # a write never rejoins a link, which waits for the next close
    def control(self, ctrl, xing, delay_write):
        if not ctrl["enable"]:
            self.enabled = False
            self.clear()
            return
        if not self.enabled:
            self.enabled = True
            self.joining = True
            self.clean_since = (xing + 1 - ctrl["delay"]) % XING_MOD
        if delay_write:
            self.clean_run = 0
        if ctrl["force_quarantine"]:
            self.quarantined = True
            self.causes.add("forced")


class IngressBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.samples_w = len(dut.ring_rdata_o)
        self.model = IngressModel()
        self.xing = 0
        self.bcid = ORBIT - 40
        self.ctrl = {
            "enable": 0,
            "force_quarantine": 0,
            "auto_rejoin": 1,
            "delay": 3,
            "error_weight": 8,
            "error_limit": 40,
            "stuck_limit": 6,
            "rejoin_count": 20,
            "weight": 1,
            "raw_rate": 4,
            "raw_burst": 2048,
        }
        self.pending_read = None
        self.last_data = None
        self.errored_pulses = 0
        self.rows_checked = 0
        self.states_checked = 0
        self.frames = []
        self.watch = False
        self.unwritten_reads = 0
        assert len(dut.ctrl_i) == width(LINK_CTRL)
        assert len(dut.health_o) == width(LINK_HEALTH)

    def idle_inputs(self):
        return {
            "frame_valid_i": 0,
            "frame_data_i": 0,
            "frame_error_i": 0,
            "xing_tick_i": 0,
            "xing_i": 0,
            "xing_bcid_i": 0,
            "orbit_i": ORBIT,
            "ctrl_i": pack(LINK_CTRL, self.ctrl),
            "delay_commit_i": 0,
            "delay_write_i": 0,
            "ring_req_i": 0,
        }

    def make_frames(self, profile):
        rng = self.rng
        count = 1
        if rng.random() < profile.get("missing", 0.0):
            count = 0
        elif rng.random() < profile.get("extra", 0.0):
            count = 2
        # frames belong to the interval that this crossing's strobe opens
        expected = ((self.bcid + 1 - self.ctrl["delay"]) % ORBIT) & 0xFF
        frames = []
        for _ in range(count):
            byte = expected
            if rng.random() < profile.get("mismatch", 0.0):
                byte = (expected + rng.randrange(1, 256)) & 0xFF
            error = int(rng.random() < profile.get("error", 0.0))
            frames.append((rng.getrandbits(self.samples_w), byte, error))
        return frames

    def check_health(self):
        dut = self.dut
        health = unpack(LINK_HEALTH, read(dut.health_o))
        state = unpack(LINK_STATE, read(dut.state_o))
        model = self.model
        expected_health = {
            "quarantined": int(model.quarantined),
            "cause_forced": int("forced" in model.causes),
            "cause_stuck": int("stuck" in model.causes),
            "cause_score": int("score" in model.causes),
            "score": model.score,
            "clean_run": model.clean_run,
        }
        expected_state = {
            "active": int(model.enabled and not model.quarantined),
            "joining": int(model.joining),
            "clean_since": model.clean_since,
        }
        assert health == expected_health, f"crossing {self.xing}: {health} != {expected_health}"
        assert state == expected_state, f"crossing {self.xing}: {state} != {expected_state}"
        assert read(dut.written_xing_o) == model.written
        self.states_checked += 1

    def check_read(self):
        if self.pending_read is None:
            return
        slot = self.pending_read
        self.pending_read = None
        _, samples, status = self.model.rows[slot]
        self.last_data = samples
        assert read(self.dut.ring_rdata_o) == samples, f"slot {slot} samples"
        assert unpack(ROW_STATUS, read(self.dut.ring_rstatus_o)) == status, f"slot {slot} status"
        self.rows_checked += 1

    def pick_read(self):
        slots = list(self.model.rows)
        if not slots:
            return None
        if self.rng.random() < 0.5:
            return self.model.written % RING_DEPTH
        return self.rng.choice(slots)

    # A change in phase 0 is a write that completes in the strobe's own cycle, so the model takes it
    # after the close. With watch set, health is compared in every cycle, which holds only for
    # changes that the model does not apply at once.
    async def crossing(self, profile, change=None, delay_write=False, change_phase=4):
        dut = self.dut
        frames = self.make_frames(profile)
        phases = sorted(self.rng.sample(range(PERIOD), len(frames)))
        deferred = None
        for phase in range(PERIOD):
            await FallingEdge(dut.clk_i)
            if self.watch:
                self.check_health()
            dut.frame_valid_i.value = 0
            dut.xing_tick_i.value = 0
            dut.delay_write_i.value = 0
            dut.ring_req_i.value = 0
            refused = False

            # the strobe of this crossing came in phase 0, so the tick follows one cycle later
            if phase == 1:
                opened = self.model.opened
                self.model.close(self.xing, self.ctrl, self.frames, self.bcid)
                self.frames = frames
                self.xing = (self.xing + 1) % XING_MOD
                self.bcid = (self.bcid + 1) % ORBIT
                self.model.age_join(self.xing)
                if deferred is not None:
                    self.ctrl = deferred
                    self.model.control(self.ctrl, self.xing, delay_write)
                dut.xing_tick_i.value = 1
                dut.xing_i.value = self.xing
                dut.xing_bcid_i.value = self.bcid
                # the first tick after reset writes no row, so a read of its slot is granted and
                # returns the row from before the reset
                unwritten = self.model.written % RING_DEPTH
                if not opened and unwritten in self.model.rows:
                    dut.ring_req_i.value = pack(RING_REQ, {"valid": 1, "addr": unwritten})
                    self.pending_read = unwritten
                    self.unwritten_reads += 1
                else:
                    refused = opened and self.last_data is not None and self.rng.random() < 0.5
                    if refused:
                        dut.ring_req_i.value = pack(RING_REQ, {"valid": 1, "addr": self.pick_read()})
            elif phase == 0 or self.rng.random() < 0.6:
                slot = self.pick_read()
                if slot is not None:
                    dut.ring_req_i.value = pack(RING_REQ, {"valid": 1, "addr": slot})
                    self.pending_read = slot

            if phase in phases:
                samples, byte, error = frames[phases.index(phase)]
                dut.frame_valid_i.value = 1
                dut.frame_data_i.value = samples | (byte << self.samples_w)
                dut.frame_error_i.value = error

            if phase == 4:
                self.check_health()
            if phase == change_phase and change:
                updated = dict(self.ctrl, **change)
                dut.ctrl_i.value = pack(LINK_CTRL, updated)
                dut.delay_write_i.value = int(delay_write)
                if phase == 0:
                    deferred = updated
                else:
                    self.ctrl = updated
                    self.model.control(self.ctrl, self.xing, delay_write)

            # the grant is sampled before the edge, which changes it in the tick's cycle
            await ReadOnly()
            granted = read(dut.ring_gnt_o)
            await RisingEdge(dut.clk_i)
            await ReadOnly()

            # the ring refuses reads only in the cycle that it is written, and read data is defined
            # only in the cycle after a granted read
            if phase == 1 and refused:
                assert granted == 0
            elif self.pending_read is not None:
                assert granted == 1
            self.check_read()
            self.errored_pulses += read(dut.errored_o)

    # a reset in traffic, which leaves the rows of the ring in place
    async def restart(self, delay):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.ctrl.update(enable=0, delay=delay)
        for name, value in self.idle_inputs().items():
            getattr(dut, name).value = value
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        rows = self.model.rows
        self.model = IngressModel()
        self.model.rows = rows
        self.xing = 0
        self.frames = []

    # the link is enabled in the first cycle, and the frames come in later cycles, all before the
    # first strobe
    async def before_first_strobe(self, change, frames, cycles=16):
        dut = self.dut
        self.ctrl.update(change)
        self.model.control(self.ctrl, self.xing, False)
        dut.ctrl_i.value = pack(LINK_CTRL, self.ctrl)
        for cycle in range(cycles):
            await FallingEdge(dut.clk_i)
            if cycle >= 3:
                self.check_health()
            dut.frame_valid_i.value = 0
            index = cycle - 4
            if index >= 0 and index % 2 == 0 and index // 2 < len(frames):
                samples, byte, error = frames[index // 2]
                dut.frame_valid_i.value = 1
                dut.frame_data_i.value = samples | (byte << self.samples_w)
                dut.frame_error_i.value = error
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.errored_pulses += read(dut.errored_o)

    async def crossings(self, count, profile, **kwargs):
        for _ in range(count):
            await self.crossing(profile)
        if kwargs:
            await self.crossing(profile, **kwargs)


CLEAN = {}
NOISY = {"missing": 0.02, "extra": 0.02, "mismatch": 0.02, "error": 0.02}
BAD = {"error": 0.7, "mismatch": 0.2}
DEAD = {"missing": 1.0}


@cocotb.test()
async def ingress_health(dut):
    bench = IngressBench(dut, 7)
    await reset(dut, bench.idle_inputs())

    # rows are written while the link is disabled
    await bench.crossings(30, NOISY)
    assert bench.errored_pulses == 0

    # enable, run with light errors, and joining holds until S is 1,024 crossings old
    await bench.crossings(1, NOISY, change={"enable": 1})
    assert bench.model.joining
    await bench.crossings(300, NOISY)
    assert bench.model.joining

    # error flood, quarantine by score, then rejoin after a clean run
    await bench.crossings(30, BAD)
    assert "score" in bench.model.causes
    await bench.crossings(30, CLEAN)
    assert not bench.model.quarantined and bench.model.joining

    # stuck link, delay write while quarantined, rejoin counted from the write
    await bench.crossings(10, DEAD)
    assert "stuck" in bench.model.causes
    await bench.crossings(8, CLEAN, change={"delay": 7}, delay_write=True)
    await bench.crossings(25, CLEAN)
    assert not bench.model.quarantined

    # forced quarantine holds until released, and no auto-rejoin holds it too
    await bench.crossings(1, CLEAN, change={"force_quarantine": 1})
    await bench.crossings(40, CLEAN, change={"force_quarantine": 0, "auto_rejoin": 0})
    assert bench.model.quarantined
    await bench.crossings(10, CLEAN, change={"auto_rejoin": 1})
    assert bench.model.quarantined
    await bench.crossing(CLEAN)
    assert not bench.model.quarantined

    # the joining bit ages out after 1,024 crossings
    await bench.crossings(1100, CLEAN)
    assert not bench.model.joining

    # a lowered limit, a zero rejoin count and a zero stuck limit
    await bench.crossings(
        1,
        NOISY,
        change={"error_limit": 12, "rejoin_count": 0, "stuck_limit": 0, "delay": 0},
        delay_write=True,
    )
    await bench.crossings(200, {"missing": 0.3, "error": 0.1, "extra": 0.05})

    # disabling clears the health state, and a new enable starts joining again
    await bench.crossings(5, NOISY, change={"enable": 0})
    await bench.crossings(20, BAD, change={"enable": 1, "delay": 15}, delay_write=True)
    await bench.crossings(40, CLEAN)

    assert bench.errored_pulses == bench.model.errored
    assert bench.rows_checked > 1000
    dut._log.info(
        "rows %d, health checks %d, errored crossings %d",
        bench.rows_checked,
        bench.states_checked,
        bench.model.errored,
    )


@cocotb.test()
async def ingress_rejoin_at_strobe(dut):
    bench = IngressBench(dut, 19)
    model = bench.model
    await reset(dut, bench.idle_inputs())
    await bench.crossings(4, CLEAN, change={"enable": 1})
    await bench.crossings(30, CLEAN)

    async def quarantine():
        bench.watch = False
        await bench.crossings(1, CLEAN, change={"force_quarantine": 1})
        await bench.crossings(2, CLEAN)
        bench.watch = True
        await bench.crossings(1, CLEAN, change={"force_quarantine": 0, "rejoin_count": 1000})
        assert model.quarantined

    async def rejoined_at_next_strobe(change, change_phase=4):
        before = model.rejoins
        await bench.crossing(CLEAN, change=change, change_phase=change_phase)
        assert model.quarantined and model.rejoins == before
        await bench.crossing(CLEAN)
        assert not model.quarantined and model.rejoins == before + 1

    # a stuck link, then a rejoin count lowered below its clean run between strobes
    await bench.crossings(8, DEAD)
    assert "stuck" in model.causes
    while model.clean_run < 8:
        await bench.crossing(CLEAN)
    bench.watch = True
    await rejoined_at_next_strobe({"rejoin_count": model.clean_run - 3})

    # a count written in the strobe's own cycle is used from the next strobe on
    await quarantine()
    before = model.rejoins
    await bench.crossing(CLEAN, change={"rejoin_count": model.clean_run}, change_phase=0)
    assert model.quarantined and model.rejoins == before
    await bench.crossing(CLEAN)
    assert not model.quarantined and model.rejoins == before + 1

    # a count written in the cycle before the strobe is used by that strobe
    await quarantine()
    await rejoined_at_next_strobe({"rejoin_count": model.clean_run}, change_phase=PERIOD - 1)

    # a released force and a set auto-rejoin wait for the next strobe as well
    await quarantine()
    bench.watch = False
    await bench.crossings(1, CLEAN, change={"force_quarantine": 1, "rejoin_count": 4})
    bench.watch = True
    await rejoined_at_next_strobe({"force_quarantine": 0})
    await quarantine()
    await bench.crossings(1, CLEAN, change={"auto_rejoin": 0, "rejoin_count": 4})
    await bench.crossings(3, CLEAN)
    assert model.quarantined
    await rejoined_at_next_strobe({"auto_rejoin": 1})

    # a force written in the strobe's own cycle comes after that strobe's rejoin, and the link is
    # never seen active in between
    await quarantine()
    await bench.crossings(1, CLEAN, change={"auto_rejoin": 0, "rejoin_count": 4})
    await bench.crossing(CLEAN, change={"auto_rejoin": 1}, change_phase=PERIOD - 1)
    before = model.rejoins
    await bench.crossing(CLEAN, change={"force_quarantine": 1}, change_phase=0)
    assert model.rejoins == before + 1 and model.causes == {"forced"}
    await bench.crossings(4, CLEAN)

    assert bench.states_checked > 8 * 30
    dut._log.info("rejoins %d, health checks %d", model.rejoins, bench.states_checked)


@cocotb.test()
async def ingress_first_strobe(dut):
    bench = IngressBench(dut, 23)
    await reset(dut, bench.idle_inputs())

    # every ring slot holds a row, so a row written by the first tick after a reset would show
    await bench.crossings(RING_DEPTH + 8, NOISY)
    strict = {"enable": 1, "error_weight": 8, "error_limit": 8, "stuck_limit": 1, "rejoin_count": 2}

    # frames before the first strobe would quarantine the link by score if they were scored
    await bench.restart(delay=3)
    pulses = bench.errored_pulses
    bad = [(bench.rng.getrandbits(bench.samples_w), 0x5A, 1) for _ in range(3)]
    await bench.before_first_strobe(strict, bad)
    bench.watch = True
    await bench.crossing(CLEAN)
    assert bench.model.written == XING_MOD - 3 and bench.model.clean_run == 0
    await bench.crossings(6, CLEAN)
    assert not bench.model.quarantined and bench.model.clean_run == 6
    assert bench.errored_pulses == pulses

    # without frames, a first strobe that closed a missing row would quarantine it as stuck
    bench.watch = False
    await bench.restart(delay=15)
    await bench.before_first_strobe(strict, [])
    bench.watch = True
    await bench.crossings(4, CLEAN)
    assert bench.model.written == (4 - 1 - 15) % XING_MOD
    assert not bench.model.quarantined and bench.model.clean_run == 3

    # later errored crossings still count and quarantine as usual
    await bench.crossings(3, DEAD)
    assert bench.model.causes == {"stuck", "score"}
    await bench.crossings(4, CLEAN)
    assert not bench.model.quarantined
    assert bench.errored_pulses == pulses + bench.model.errored and bench.model.errored == 3
    assert bench.unwritten_reads == 2
    dut._log.info("rows %d, health checks %d", bench.rows_checked, bench.states_checked)


# trigger synchronizer


class SyncModel:
    """Crossings, accepts, live masks, bank tags and counts, from the specification."""

    def __init__(self, links):
        self.links = links
        self.xing = 0
        self.bcid = 0
        self.announced = 0
        self.last_strobe = None
        self.opened = False
        self.guard = None
        self.armed = False
        self.bank = 0
        self.lost_pending = False
        self.entries = []
        self.recent = []
        self.late_marks = 0
        self.split = {}
        self.marked_at = {}
        self.counts = {"accept": 0, "accept_lost": 0, "evid_mismatch": 0, "timing_error": 0}

    def strobe(self, cycle, bcid, evid, orbit):
        if self.last_strobe is not None:
            last_cycle, last_bcid = self.last_strobe
            if cycle - last_cycle != PERIOD or bcid != (last_bcid + 1) % orbit:
                self.counts["timing_error"] += 1
                self.guard = (self.xing + 1) % XING_MOD
                # accepts queued before it: a link with delay D writes the rows from the strobe's
                # crossing less D on from later frames
                for entry in self.recent:
                    if entry["window_lost"]:
                        continue
                    gap = signed16(self.guard - (entry["start"] + entry["window"] - 1))
                    split = min(max(gap, 0), SPLIT_NONE)
                    if split < self.split_of(entry):
                        self.split[id(entry)] = split
                        self.marked_at[id(entry)] = cycle
                        self.late_marks += 1
        self.last_strobe = (cycle, bcid)
        self.opened = True
        self.xing = (self.xing + 1) % XING_MOD
        self.bcid = bcid
        self.announced = evid

    def split_of(self, entry):
        return self.split.get(id(entry), SPLIT_NONE)

    def accept(self, bcid, evid, gctrl, states, full):
        if not gctrl["enable"]:
            return
        if full:
            self.counts["accept_lost"] += 1
            self.lost_pending = True
            return
        if self.armed and (evid - gctrl["swap_evid"]) % EVID_MOD < EVID_MOD // 2:
            self.armed = False
            self.bank ^= 1
        distance = self.bcid - bcid if self.bcid >= bcid else self.bcid - bcid + gctrl["orbit"]
        crossing = (self.xing - distance) % XING_MOD
        offset = gctrl[f"offset{self.bank}"]
        offset = offset - 256 if offset >= 128 else offset
        start = (crossing + offset) % XING_MOD

        # before the first strobe there is no crossing, so the event is window-lost, every active
        # link is live and no event ID is compared
        early = not self.opened
        live = 0
        for link, state in enumerate(states):
            joined = early or not state["joining"] or signed16(start - state["clean_since"]) >= 0
            if state["active"] and joined:
                live |= 1 << link
        guard = self.guard is not None and signed16(self.xing - self.guard) < GUARD_SPAN
        entry = {
            "evid": evid,
            "bcid": bcid,
            "start": start,
            "window": gctrl[f"window{self.bank}"],
            "bank": self.bank,
            "seq": self.counts["accept"] % SEQ_MOD,
            "live": live,
            "evid_jump": int(not early and evid != self.announced),
            "accepts_lost": int(self.lost_pending),
            "strobe_error": int(guard and signed16(start - self.guard) < 0),
            "window_lost": int(early),
        }
        self.lost_pending = False
        self.counts["accept"] += 1
        self.counts["evid_mismatch"] += entry["evid_jump"]
        self.entries.append(entry)
        self.recent = self.recent[-(PTR_MOD - 1) :] + [entry]


class SyncBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.links = len(dut.link_busy_next_i)
        self.pipes = len(dut.commit_valid_i)
        self.model = SyncModel(self.links)
        self.cycle = 0
        self.gctrl = {
            "enable": 0,
            "orbit": SHORT_ORBIT,
            "amp_min": 8,
            "link_busy_level": 10,
            "queue_busy_level": 12,
            "swap_evid": 0,
            "window0": 7,
            "offset0": (-3) & 0xFF,
            "window1": 9,
            "offset1": (-4) & 0xFF,
        }
        self.gctrl_history = [dict(self.gctrl)] * 2
        self.states = [{"active": 0, "joining": 0, "clean_since": 0} for _ in range(self.links)]
        self.link_busy = 0
        self.builder = [0] * self.links
        self.stalled = set()
        self.advance_rate = 0.7
        self.head = 0
        self.level = 0
        self.exact_level = False
        self.changes = []
        self.arm_pending = False
        self.arm_cycles = []
        self.arm_seen = -1
        self.change_cycles = [0]
        self.pending_accept = None
        self.pushed = []
        self.push_cycles = [0]
        self.deferred = []
        self.bank_count = [0, 0]
        self.outstanding = [[], []]
        self.commit_cycles = [0]
        self.counts = dict.fromkeys(self.model.counts, 0)
        self.next_bcid = SHORT_ORBIT - 200
        self.evid = 1000
        self.last_strobe_cycle = -100
        self.strobes_from = 0
        self.accept_cycles = set()
        self.expired_checks = 0
        self.quiet_checks = 0
        self.busy_checks = 0
        self.level_before = 0
        assert len(dut.gctrl_i) == width(GLOBAL_CTRL)
        assert len(dut.status_o) == width(SYNC_STATUS)

    def idle_inputs(self):
        return {
            "strobe_i": 0,
            "strobe_bcid_i": 0,
            "strobe_evid_i": 0,
            "accept_i": 0,
            "accept_bcid_i": 0,
            "accept_evid_i": 0,
            "gctrl_i": pack(GLOBAL_CTRL, self.gctrl),
            "swap_arm_i": 0,
            "link_state_i": 0,
            "link_busy_next_i": 0,
            "builder_ptr_i": 0,
            "commit_valid_i": 0,
            "commit_bank_i": 0,
        }

    # changes from the scenario take effect at the next cycle
    def change(self, action):
        self.changes.append(action)

    def set_control(self, **values):
        self.change(lambda: self.gctrl.update(values))

    def arm(self):
        self.arm_pending = True

    async def step(self, accept_rate=0.0, irregular=None, far=0.0, commit_rate=0.8):
        dut = self.dut
        rng = self.rng
        model = self.model
        await FallingEdge(dut.clk_i)
        cycle = self.cycle

        # scenario changes
        if self.changes:
            for action in self.changes:
                action()
            self.changes = []
            self.change_cycles.append(cycle)
        dut.gctrl_i.value = pack(GLOBAL_CTRL, self.gctrl)
        self.gctrl_history = self.gctrl_history[-2:] + [dict(self.gctrl)]
        dut.swap_arm_i.value = int(self.arm_pending)
        if self.arm_pending:
            self.arm_cycles.append(cycle)
            self.arm_pending = False

        # link state, whose joining bit only the ingress clears, and the builders' next busy
        dut.link_state_i.value = pack_array(LINK_STATE, self.states)
        dut.link_busy_next_i.value = self.link_busy

        # the accept of the last cycle takes the configuration and arm from before its own
        # cycle, the crossing from strobes up to its cycle, and the link state of this cycle
        if self.pending_accept is not None:
            self.model_accept(*self.pending_accept)
            self.pending_accept = None

        # strobe
        dut.strobe_i.value = 0
        strobe_now = False
        bcid = self.next_bcid
        if cycle < self.strobes_from:
            pass
        elif cycle - self.last_strobe_cycle >= PERIOD:
            strobe_now = True
            if irregular == "bcid":
                bcid = (bcid + 5) % SHORT_ORBIT
        elif irregular == "early" and cycle - self.last_strobe_cycle == PERIOD - 1:
            strobe_now = True
        if strobe_now:
            evid = self.evid if rng.random() > 0.05 else self.evid + 3
            dut.strobe_i.value = 1
            dut.strobe_bcid_i.value = bcid
            dut.strobe_evid_i.value = evid
            model.strobe(cycle, bcid, evid, SHORT_ORBIT)
            self.last_strobe_cycle = cycle
            self.next_bcid = (bcid + 1) % SHORT_ORBIT

        # accept
        dut.accept_i.value = 0
        if rng.random() < accept_rate or cycle in self.accept_cycles:
            distance = rng.randrange(490, 530) if rng.random() < far else rng.randrange(0, 12)
            bcid = (model.bcid - distance) % SHORT_ORBIT
            evid = self.evid if rng.random() > 0.05 else self.evid + 7
            dut.accept_i.value = 1
            dut.accept_bcid_i.value = bcid
            dut.accept_evid_i.value = evid
            self.pending_accept = (cycle, bcid, evid, self.exact_level)
            self.evid += 1

        # builders
        word = 0
        for link in range(self.links):
            ahead = (self.head - self.builder[link]) % PTR_MOD
            if ahead and link not in self.stalled and rng.random() < self.advance_rate:
                self.builder[link] = (self.builder[link] + 1) % PTR_MOD
            word |= self.builder[link] << (5 * link)
        dut.builder_ptr_i.value = word

        # fragment completions, one a pipeline
        valid = 0
        banks = 0
        for pipe in range(self.pipes):
            for bank in (0, 1):
                ready = [c for c in self.outstanding[bank] if c <= cycle - 3]
                if ready and rng.random() < commit_rate:
                    self.outstanding[bank].remove(ready[0])
                    valid |= 1 << pipe
                    banks |= bank << pipe
                    self.bank_count[bank] -= 1
                    self.commit_cycles.append(cycle)
                    break
        dut.commit_valid_i.value = valid
        dut.commit_bank_i.value = banks

        await RisingEdge(dut.clk_i)
        await ReadOnly()
        self.cycle += 1
        self.check(strobe_now)

    def model_accept(self, accept_cycle, bcid, evid, exact_level):
        gctrl = self.gctrl_history[0]
        earlier = [c for c in self.arm_cycles if c < accept_cycle]
        if earlier and earlier[-1] > self.arm_seen:
            self.model.armed = True
            self.arm_seen = earlier[-1]
        full = False
        if gctrl["enable"] and exact_level:
            full = self.level >= QUEUE_DEPTH
            self.level += int(not full)
        states = [dict(state) for state in self.states]
        self.model.accept(bcid, evid, gctrl, states, full)

    def check(self, strobe_now):
        dut = self.dut
        model = self.model
        cycle = self.cycle

        # timebase
        assert read(dut.xing_tick_o) == int(strobe_now)
        assert read(dut.xing_o) == model.xing
        assert read(dut.xing_bcid_o) == model.bcid

        # queue writes
        head = read(dut.queue_wr_ptr_o)
        entries = unpack_array(ACCEPT, read(dut.queue_entry_o), QUEUE_DEPTH)
        splits = [read(dut.queue_split_o) >> (5 * index) & 0x1F for index in range(QUEUE_DEPTH)]
        for ptr, entry in self.deferred:
            split = splits[ptr % QUEUE_DEPTH]
            assert split == model.split_of(entry), f"cycle {cycle}: entry {ptr} split delay {split}"
        self.deferred = []
        while self.head != head:
            assert model.entries, f"cycle {cycle}: entry written without an accept"
            expected = model.entries.pop(0)
            got = entries[self.head % QUEUE_DEPTH]
            if expected["window_lost"]:
                got = dict(got, start=expected["start"])
            assert got == expected, f"cycle {cycle}: entry {got} != {expected}"

            # an entry written at the edge before an irregular strobe's tick is split one cycle later
            split = splits[self.head % QUEUE_DEPTH]
            if model.marked_at.get(id(expected)) == cycle - 1:
                self.deferred.append((self.head, expected))
            else:
                assert split == model.split_of(expected), f"cycle {cycle}: entry {self.head} split delay {split}"
            self.pushed.append((self.head, expected))
            self.push_cycles.append(cycle)
            live = bin(expected["live"]).count("1")
            self.bank_count[expected["bank"]] += live
            self.outstanding[expected["bank"]] += [cycle] * live
            self.head = (self.head + 1) % PTR_MOD

        # counter pulses
        for name, value in unpack(GLOBAL_COUNT, read(dut.count_o)).items():
            self.counts[name] += value

        status = unpack(SYNC_STATUS, read(dut.status_o))
        self.level_before = status["queue_level"]

        # Busy is registered. It rises in the cycle after an accept that brings the queue to its
        # busy level, and in the cycle after an active link's builder raises its next busy.
        active = 0
        for link, state in enumerate(self.states):
            active |= state["active"] << link
        busy = read(dut.busy_o)
        if active & self.link_busy:
            assert busy, f"cycle {cycle}: busy low after link busy {self.link_busy:#x}"
        # the configuration reaches busy two cycles after reset
        if self.exact_level and cycle > 2:
            history = self.gctrl_history
            reserved = self.level
            if self.pending_accept is not None and history[1]["enable"] and reserved < QUEUE_DEPTH:
                reserved += 1
            expected = (
                not history[0]["enable"]
                or reserved >= history[1]["queue_busy_level"]
                or bool(active & self.link_busy)
            )
            assert busy == int(expected), f"cycle {cycle}: busy {busy} with {reserved} accepts reserved"
            self.busy_checks += 1

        quiet = (
            cycle - self.last_strobe_cycle > 3
            and cycle - self.push_cycles[-1] > 4
            and cycle - self.commit_cycles[-1] > 2
            and cycle - max(self.arm_cycles + self.change_cycles) > 4
            and self.pending_accept is None
            and not model.entries
        )
        if not quiet:
            return
        self.quiet_checks += 1

        # bank counts and idle bits
        assert [status["count0"], status["count1"]] == self.bank_count
        assert status["active_bank"] == model.bank
        assert status["swap_armed"] == int(model.armed)
        idle = 0
        for bank in (0, 1):
            drained = not self.gctrl["enable"] and self.bank_count == [0, 0]
            if drained or (bank != model.bank and not model.armed and self.bank_count[bank] == 0):
                idle |= 1 << bank
        assert status["bank_idle"] == idle, f"cycle {cycle}: idle {status['bank_idle']} != {idle}"
        if self.exact_level:
            assert status["queue_level"] == self.level

        # busy, and the link busy level with no accept in flight
        expected = (
            not self.gctrl["enable"]
            or status["queue_level"] >= self.gctrl["queue_busy_level"]
            or bool(active & self.link_busy)
        )
        assert busy == int(expected)
        assert status["queue_busy"] == int(status["queue_level"] >= self.gctrl["queue_busy_level"])
        assert read(dut.link_busy_level_o) == self.gctrl["link_busy_level"]

        # expired bits and split delays of entries that some builder has not passed
        expired = read(dut.queue_expired_o)
        waiting = max((self.head - ptr) % PTR_MOD for ptr in self.builder)
        for ptr, entry in self.pushed[len(self.pushed) - waiting :]:
            age = signed16(model.xing - entry["start"])
            bit = expired >> (ptr % QUEUE_DEPTH) & 1
            assert bit == int(entry["window_lost"] or age > REACH), f"entry {ptr} age {age}"
            split = splits[ptr % QUEUE_DEPTH]
            assert split == model.split_of(entry), f"entry {ptr} split delay {split}"
            self.expired_checks += 1

    async def run(self, cycles, **kwargs):
        for _ in range(cycles):
            await self.step(**kwargs)

    async def drain(self):
        for _ in range(200):
            await self.step()
            if self.level_before == 0 and all(ptr == self.head for ptr in self.builder):
                return
        raise AssertionError("accept queue does not drain")


@cocotb.test()
async def sync_accepts(dut):
    bench = SyncBench(dut, 11)
    await reset(dut, bench.idle_inputs())
    model = bench.model
    links = bench.links

    # strobes only, accepts ignored while disabled
    await bench.run(40, accept_rate=0.1)
    assert not bench.pushed and model.counts["accept"] == 0

    # links come up, some of them joining
    def bring_up():
        for link in range(links):
            state = bench.states[link]
            state["active"] = int(link % 4 != 3)
            state["joining"] = int(link % 3 == 0)
            state["clean_since"] = (model.xing + 2 - link % 5) % XING_MOD

    bench.change(bring_up)
    bench.set_control(enable=1)
    await bench.run(8)

    # random accepts, some back to back, and new joins during traffic
    await bench.run(3000, accept_rate=0.05)

    def rejoin():
        for link in range(links):
            if link % 5 == 1:
                bench.states[link]["joining"] = 1
                bench.states[link]["clean_since"] = (model.xing + 1) % XING_MOD

    bench.change(rejoin)
    await bench.run(1500, accept_rate=0.12)

    # joins met by accepts on adjacent cycles
    def join_round():
        for link in range(links):
            if bench.states[link]["active"] and bench.rng.random() < 0.4:
                bench.states[link]["joining"] = 1
                since = model.xing - bench.rng.randrange(12)
                bench.states[link]["clean_since"] = since % XING_MOD

    for _ in range(40):
        bench.change(join_round)
        await bench.run(12, accept_rate=0.5)
        await bench.run(20)

    # swap at a named event, with bank 1 using a longer window
    bench.set_control(swap_evid=(bench.evid + 20) % EVID_MOD)
    await bench.run(3)
    bench.arm()
    await bench.run(800, accept_rate=0.05)
    assert model.bank == 1 and not model.armed

    # irregular strobes mark the windows that start before them
    await bench.run(50, accept_rate=0.1)
    await bench.run(9, irregular="early", accept_rate=0.1)
    await bench.run(200, accept_rate=0.1)
    await bench.run(9, irregular="bcid", accept_rate=0.1)
    await bench.run(600, accept_rate=0.05)

    # irregular strobes meet queued accepts whose windows are not yet written
    for round_index in range(24):
        await bench.run(10, accept_rate=0.4)
        await bench.run(9, irregular="early" if round_index % 2 else "bcid", accept_rate=0.4)
        await bench.run(40, accept_rate=0.02)
    assert model.late_marks > 0

    # windows reaching back before the irregular strobe, up to the end of its guard
    while signed16(model.xing - model.guard) < GUARD_SPAN - 12:
        await bench.step(accept_rate=0.02)
    await bench.run(8 * 24, accept_rate=0.3, far=1.0)

    # entries wait past the ring's reach while one builder stalls
    bench.stalled = {0}
    await bench.run(150, accept_rate=0.02, far=0.5)
    await bench.run(8 * 520)
    bench.stalled = set()
    await bench.drain()

    # full queue, sixteen accepts kept and the rest dropped
    bench.stalled = set(range(links))
    bench.exact_level = True
    bench.level = 0
    await bench.run(8 * 20, accept_rate=0.15)
    assert model.counts["accept_lost"] > 0
    bench.stalled = set()
    bench.exact_level = False
    await bench.drain()
    await bench.run(200, accept_rate=0.1)

    # per-link busy of an active link raises combined busy
    bench.change(lambda: setattr(bench, "link_busy", 0b10))
    await bench.run(100)
    bench.change(lambda: setattr(bench, "link_busy", 0))
    bench.set_control(enable=0)
    for _ in range(100):
        await bench.run(20)
        if not any(bench.outstanding):
            break
    await bench.run(20)

    assert bench.counts == model.counts, f"{bench.counts} != {model.counts}"
    assert any(entry["strobe_error"] for _, entry in bench.pushed)
    assert any(entry["accepts_lost"] for _, entry in bench.pushed)
    assert bench.bank_count == [0, 0]
    assert bench.expired_checks > 0 and bench.busy_checks > 0
    dut._log.info(
        "entries %d, split delays lowered %d, quiet checks %d, expired checks %d, counts %s",
        len(bench.pushed),
        model.late_marks,
        bench.quiet_checks,
        bench.expired_checks,
        model.counts,
    )


@cocotb.test()
async def sync_before_first_strobe(dut):
    bench = SyncBench(dut, 29)
    model = bench.model
    links = bench.links
    bench.strobes_from = 1 << 30
    bench.gctrl["enable"] = 1
    bench.gctrl_history = [dict(bench.gctrl)] * 3
    for link in range(links):
        state = bench.states[link]
        state["active"] = int(link % 4 != 3)
        state["joining"] = int(link % 2 == 0)
        state["clean_since"] = 200
    await reset(dut, bench.idle_inputs())

    # accepts before any strobe fill the queue, swap banks at a named event and are dropped when full
    bench.stalled = set(range(links))
    bench.exact_level = True
    bench.set_control(swap_evid=bench.evid + 3)
    await bench.run(4)
    bench.arm()
    bench.accept_cycles = set(range(bench.cycle + 1, bench.cycle + 1 + 3 * 18, 3))
    await bench.run(3 * 18 + 8)
    assert model.counts["accept_lost"] == 2 and model.bank == 1
    bench.exact_level = False
    bench.stalled = set()
    await bench.drain()

    # more of them wait for link 0 through the first strobe, which meets an accept, and through an
    # irregular strobe that must not split them
    bench.stalled = {0}
    first = bench.cycle + 20
    bench.accept_cycles = {first - 12, first - 7, first - 1, first}
    bench.strobes_from = first
    await bench.run(20 + 8 * 5)
    await bench.run(9, irregular="early")
    await bench.run(80, accept_rate=0.05)
    bench.stalled = set()
    await bench.drain()

    # ordinary traffic once strobes run
    await bench.run(600, accept_rate=0.05)
    bench.set_control(enable=0)
    for _ in range(100):
        await bench.run(20)
        if not any(bench.outstanding):
            break
    await bench.run(20)

    entries = [entry for _, entry in bench.pushed]
    lost = [entry for entry in entries if entry["window_lost"]]
    assert len(lost) == 16 + 3 and not any(entry["evid_jump"] or entry["strobe_error"] for entry in lost)
    assert lost[16]["accepts_lost"] and any(entry["bank"] for entry in lost)
    assert not entries[19]["window_lost"] and model.late_marks > 0
    assert any(entry["evid_jump"] for entry in entries)
    assert bench.counts == model.counts, f"{bench.counts} != {model.counts}"
    assert bench.bank_count == [0, 0] and bench.busy_checks > 0
    dut._log.info("entries %d, window-lost %d, counts %s", len(entries), len(lost), model.counts)


def sources(*names):
    return [ROOT / "rtl" / name for name in ("sch_pkg.sv",) + names]


def test_link_ingress():
    run(
        "test_link_unit",
        "sch_link_ingress",
        file_list=None,
        extra_sources=sources("sch_ram_1p.sv", "sch_link_ingress.sv"),
        testcase="ingress_health",
    )


def test_link_rejoin():
    run(
        "test_link_unit",
        "sch_link_ingress",
        file_list=None,
        extra_sources=sources("sch_ram_1p.sv", "sch_link_ingress.sv"),
        testcase="ingress_rejoin_at_strobe",
    )


def test_link_first_strobe():
    run(
        "test_link_unit",
        "sch_link_ingress",
        file_list=None,
        extra_sources=sources("sch_ram_1p.sv", "sch_link_ingress.sv"),
        testcase="ingress_first_strobe",
    )


def test_trigger_sync():
    run(
        "test_link_unit",
        "sch_trigger_sync",
        file_list=None,
        extra_sources=sources("sch_accept_queue.sv", "sch_trigger_sync.sv"),
        testcase="sync_accepts",
    )


def test_trigger_sync_first_strobe():
    run(
        "test_link_unit",
        "sch_trigger_sync",
        file_list=None,
        extra_sources=sources("sch_accept_queue.sv", "sch_trigger_sync.sv"),
        testcase="sync_before_first_strobe",
    )
