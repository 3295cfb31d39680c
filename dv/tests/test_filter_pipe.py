import json
import random
from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model.filter_model import (
    A_SCALE,
    B_SCALE,
    COEF_BITS,
    ENERGY_SCALE,
    FLAG_ENERGY_CLAMPED,
    FLAG_PHASE_CLAMPED,
    MAX_WINDOW,
    PHASE_SCALE,
    RECIPROCAL_TABLE,
    Coef,
    pack_record,
    reciprocal,
    reconstruct,
    reconstruct_float,
    unpack_record,
)
from model.weights import SAMPLE_PERIOD_NS, PulseShape, SampleGenerator, make_coef, solve_weights
from tb.runner import ROOT, run

SAMPLE_SLOT_W = 12
TAG_W = 4
AMP_MIN_W = 16
RECORD_W = 64
LINKS = 16
CLOCK_NS = 4
DRAIN_CYCLES = 80
TB_WRAPPER = ROOT / "dv" / "tb" / "sch_filter_tb.sv"
ACCURACY_DIR = ROOT / "build" / "accuracy"

FLAG_NAMES = [
    "sample low",
    "sample high",
    "energy clamped",
    "phase clamped",
    "quality clamped",
    "phase invalid",
]

# accuracy target
ENERGY_LIMIT_LSB = 1.0
PHASE_LIMIT_NS = 0.1
PHASE_RANGE_NS = 25.0
AMPLITUDE_FLOOR = 50.0

# With a_1 = 1300, b_1 = 10399, S_1 = 1023 and S_2 = 1, these b_2 put t the given number of LSB
# below 2^23. From 128 down, rounding to 2^-8 ns carries tau past 2^15 - 1.
PHASE_TOP_A = 1300
PHASE_TOP_B = 10399
PHASE_TOP_CASES = [(861, 129), (862, 128), (943, 64), (1023, 1)]
FINE_TOP = 1 << 23


def fine_phase(samples: list[int], window: int, coef: Coef, amp_min: int) -> int | None:
    """t before its clamp, or None when the phase is invalid."""
    u = sum(coef.a[i] * samples[i] for i in range(window))
    v = sum(coef.b[i] * samples[i] for i in range(window))
    if u <= 0 or u < (amp_min << 12):
        return None
    r1, n = reciprocal(u)
    return (v * r1 + (1 << (n + 2))) >> (n + 3)


def pack(fields) -> int:
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def unpack(word: int, widths: list[int]) -> list[int]:
    values = []
    shift = sum(widths)
    for width in widths:
        shift -= width
        values.append((word >> shift) & ((1 << width) - 1))
    return values


def pack_array(values, width: int) -> int:
    return pack((value, width) for value in reversed(list(values)))


def unpack_array(word: int, count: int, width: int) -> list[int]:
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


@dataclass
class Channel:
    link: int
    channel: int
    bank: int
    window: int
    samples: list[int]
    first: bool = False
    last: bool = False

    def packed(self) -> int:
        return pack(
            [
                (self.link, TAG_W),
                (self.channel, TAG_W),
                (self.first, 1),
                (self.last, 1),
                (self.bank, 1),
                (self.window, TAG_W),
                (pack_array(self.samples, SAMPLE_SLOT_W), MAX_WINDOW * SAMPLE_SLOT_W),
            ]
        )


RESULT_WIDTHS = [TAG_W, TAG_W, 1, 1, TAG_W, 1, RECORD_W, MAX_WINDOW * SAMPLE_SLOT_W]


COEF_GROUP_W = MAX_WINDOW * COEF_BITS


def coef_ab(coef: Coef) -> int:
    return pack([(pack_array(coef.b, COEF_BITS), COEF_GROUP_W), (pack_array(coef.a, COEF_BITS), COEF_GROUP_W)])


def coef_gh(coef: Coef) -> int:
    return pack([(pack_array(coef.h, COEF_BITS), COEF_GROUP_W), (pack_array(coef.g, COEF_BITS), COEF_GROUP_W)])


def coef_misc(coef: Coef) -> int:
    return pack((value, COEF_BITS) for value in (coef.threshold, coef.calib, coef.k2, coef.k1))


COEF_PORTS = {
    "ab": (coef_ab, 2 * COEF_GROUP_W),
    "gh": (coef_gh, 2 * COEF_GROUP_W),
    "misc": (coef_misc, 4 * COEF_BITS),
}


@dataclass
class Sent:
    cycle: int
    item: Channel
    amp_min: int


@dataclass
class FilterBench:
    dut: object
    rng: random.Random
    store: dict = field(default_factory=dict)
    amp_min: int = 8
    # minimum of bank 1 where it differs from bank 0
    amp_min_bank1: int | None = None
    reset_level: int = 0
    cycle: int = 0
    stimulus: deque = field(default_factory=deque)
    sent: list = field(default_factory=list)
    received: list = field(default_factory=list)
    reads: dict = field(default_factory=lambda: {port: [] for port in COEF_PORTS})
    pending: dict = field(default_factory=lambda: {port: None for port in COEF_PORTS})
    reached: set = field(default_factory=set)

    def __post_init__(self):
        self.sample_width = int(self.dut.SAMPLE_W.value)
        self.max_window = int(self.dut.MAX_WINDOW.value)
        self.channels = int(self.dut.CHANNELS.value)
        self.full_scale = (1 << self.sample_width) - 1

    async def start(self):
        # reset is applied before the first clock edge, since the flops start from random values
        self.dut.rst_ni.value = 0
        self.dut.chan_valid_i.value = 0
        self.dut.clk_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset(4)

    async def reset(self, cycles: int):
        self.reset_level = 0
        for _ in range(cycles):
            await self.step()
            assert int(self.dut.result_valid_o.value) == 0, "result valid during reset"
        self.reset_level = 1
        for port in COEF_PORTS:
            self.pending[port] = None

    @property
    def bank_amp_min(self) -> tuple[int, int]:
        return (self.amp_min, self.amp_min if self.amp_min_bank1 is None else self.amp_min_bank1)

    def coefficients(self, bank: int, link: int, channel: int) -> Coef:
        return self.store[(bank, link, channel)]

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.dut.rst_ni.value = self.reset_level

        # coefficient answers, one cycle after each read
        for port, (encode, width) in COEF_PORTS.items():
            address = self.pending[port]
            if address is None:
                data = self.rng.getrandbits(width)
            else:
                data = encode(self.coefficients(*address))
            getattr(self.dut, f"coef_{port}_i").value = data

        item = self.stimulus.popleft() if self.stimulus else None
        if item is None:
            self.dut.chan_valid_i.value = 0
            self.dut.chan_i.value = self.rng.getrandbits(len(self.dut.chan_i))
        else:
            self.dut.chan_valid_i.value = 1
            self.dut.chan_i.value = item.packed()
            if self.reset_level:
                self.sent.append(Sent(self.cycle, item, self.bank_amp_min[item.bank]))
        self.dut.amp_min_i.value = self.bank_amp_min[0] | (self.bank_amp_min[1] << AMP_MIN_W)

        await ReadOnly()
        if int(self.dut.result_valid_o.value):
            self.received.append((self.cycle, int(self.dut.result_o.value)))
        for port in COEF_PORTS:
            request = int(getattr(self.dut, f"coef_{port}_rd_o").value)
            valid, bank, link, channel = unpack(request, [1, 1, TAG_W, TAG_W])
            self.pending[port] = (bank, link, channel) if valid else None
            if valid and self.reset_level:
                self.reads[port].append((bank, link, channel))

    async def drain(self, cycles: int = DRAIN_CYCLES):
        while self.stimulus:
            await self.step()
        for _ in range(cycles):
            await self.step()

    def queue_event(self, link: int, bank: int, window: int, samples: list[list[int]], gaps=None):
        count = len(samples)
        for channel, values in enumerate(samples):
            if gaps:
                self.stimulus.extend([None] * gaps())
            padded = list(values[:window])
            padded += [self.rng.getrandbits(self.sample_width) for _ in range(MAX_WINDOW - window)]
            self.stimulus.append(
                Channel(
                    link=link,
                    channel=channel,
                    bank=bank,
                    window=window,
                    samples=padded,
                    first=channel == 0,
                    last=channel == count - 1,
                )
            )

    def check(self, reads: bool = True) -> int:
        assert len(self.received) == len(self.sent), (
            f"{len(self.sent)} channels sent, {len(self.received)} results"
        )
        latencies = {got[0] - sent.cycle for sent, got in zip(self.sent, self.received)}
        assert len(latencies) <= 1, f"latency not fixed: {sorted(latencies)}"

        errors = []
        for sent, (_, word) in zip(self.sent, self.received):
            item = sent.item
            link, channel, first, last, window, raw_request, record, samples = unpack(word, RESULT_WIDTHS)
            where = f"link {item.link} channel {item.channel} bank {item.bank} window {item.window}"
            tags = (link, channel, first, last, window)
            if tags != (item.link, item.channel, item.first, item.last, item.window):
                errors.append(f"{where}: tags passed as {tags}")
            received_samples = unpack_array(samples, MAX_WINDOW, SAMPLE_SLOT_W)
            if received_samples[: item.window] != item.samples[: item.window]:
                errors.append(f"{where}: samples {received_samples} sent {item.samples}")

            coef = self.coefficients(item.bank, item.link, item.channel)
            expected = reconstruct(item.samples, item.window, self.sample_width, coef, sent.amp_min)
            self.note_corners(expected, item.window)
            fine = fine_phase(item.samples, item.window, coef, sent.amp_min)
            if fine is not None and FINE_TOP - 128 <= fine < FINE_TOP:
                self.reached.add("phase clamped by rounding")
            if record != pack_record(expected, item.channel) or raw_request != expected.raw_request:
                seen, _ = unpack_record(record)
                seen.raw_request = bool(raw_request)
                errors.append(
                    f"{where}: samples {item.samples[: item.window]} amp_min {sent.amp_min} {coef}: "
                    f"expected {expected}, seen {seen} with channel {record & 0xF}"
                )
        if errors:
            shown = "\n".join(errors[:6])
            raise AssertionError(f"{len(errors)} of {len(self.sent)} results wrong, first ones:\n{shown}")

        if reads:
            addresses = [(sent.item.bank, sent.item.link, sent.item.channel) for sent in self.sent]
            for port, seen in self.reads.items():
                assert seen == addresses, f"reads of coefficient group {port} do not follow the channels"
        return latencies.pop() if latencies else 0

    def note_corners(self, expected, window: int):
        for bit, name in enumerate(FLAG_NAMES):
            if expected.flags >> bit & 1:
                self.reached.add(name)
        sign = "positive" if expected.energy > 0 else "negative" if expected.energy < 0 else "zero"
        self.reached.add(f"energy {sign}")
        if expected.flags & FLAG_ENERGY_CLAMPED:
            self.reached.add(f"energy clamped {sign}")
        if expected.flags & FLAG_PHASE_CLAMPED:
            self.reached.add(f"phase clamped {'positive' if expected.phase > 0 else 'negative'}")
        self.reached.add(f"raw request {expected.raw_request}")
        self.reached.add(f"window {window}")

    def clear(self):
        self.sent.clear()
        self.received.clear()
        for reads in self.reads.values():
            reads.clear()


# coefficient sets
def random_coef(rng: np.random.Generator, bits: int = 16) -> Coef:
    def draw(count):
        return [int(value) for value in rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), count)]

    return Coef(
        a=draw(MAX_WINDOW),
        b=draw(MAX_WINDOW),
        g=draw(MAX_WINDOW),
        h=draw(MAX_WINDOW),
        k1=draw(1)[0],
        k2=draw(1)[0],
        calib=int(rng.integers(0, 1 << 16)),
        threshold=draw(1)[0],
    )


def solved_coef(rng: np.random.Generator, window: int, solved: dict) -> Coef:
    if window not in solved:
        solved[window] = make_coef(window)
    base = solved[window]
    return Coef(
        a=list(base.a),
        b=list(base.b),
        g=list(base.g),
        h=list(base.h),
        k1=base.k1,
        k2=base.k2,
        calib=int(rng.integers(1 << 12, 1 << 16)),
        threshold=int(rng.integers(-200, 3000)),
    )


def with_junk(coef: Coef, window: int, rng: np.random.Generator) -> Coef:
    """Fill the positions at and above the window with noise, which the pipeline must ignore."""
    for values in (coef.a, coef.b, coef.g, coef.h):
        for i in range(window, MAX_WINDOW):
            values[i] = int(rng.integers(-(1 << 15), 1 << 15))
    return coef


# channel samples
def pulse_samples(rng: np.random.Generator, window: int, sample_width: int) -> list[int]:
    full_scale = (1 << sample_width) - 1
    generator = SampleGenerator(
        PulseShape(),
        window,
        sample_width,
        pedestal=float(rng.uniform(5, 120)),
        noise=float(rng.choice([0.0, 1.5, 4.0])),
        jitter_ns=2.0,
        pileup_probability=0.15,
        pileup_amplitude=0.3 * full_scale,
    )
    draw = rng.random()
    if draw < 0.05:
        amplitude = 0.0
    elif draw < 0.15:
        amplitude = rng.uniform(-20, 20)
    elif draw < 0.25:
        amplitude = rng.uniform(-0.3, -0.02) * full_scale
    elif draw < 0.40:
        amplitude = rng.uniform(0.8, 1.4) * full_scale
    else:
        amplitude = float(np.exp(rng.uniform(0.0, np.log(full_scale))))
    return generator(rng, amplitude, float(rng.uniform(-40, 40)))


def random_samples(rng: np.random.Generator, window: int, sample_width: int) -> list[int]:
    full_scale = (1 << sample_width) - 1
    draw = rng.random()
    if draw < 0.05:
        return [0] * window
    if draw < 0.10:
        return [full_scale] * window
    if draw < 0.15:
        return [int(rng.integers(0, full_scale + 1))] * window
    if draw < 0.6:
        return [int(value) for value in rng.integers(0, full_scale + 1, window)]
    return pulse_samples(rng, window, sample_width)


def event_gaps(rng: np.random.Generator):
    def gap():
        draw = rng.random()
        if draw < 0.75:
            return 0
        if draw < 0.97:
            return int(rng.integers(1, 5))
        return int(rng.integers(10, 40))

    return gap


def exact_u(u: int, full_scale: int) -> tuple[list[int], list[int]]:
    """Amplitude weights and samples 1 and 2 that give exactly u, with every other sample zero."""
    sign = -1 if u < 0 else 1
    magnitude = abs(u)
    if magnitude <= 32767:
        return [0, sign * magnitude, 0], [0, 1, 0]
    return [0, sign * (magnitude // full_scale), sign], [0, full_scale, magnitude % full_scale]


@dataclass
class Case:
    coef: Coef
    samples: list[int]
    window: int


def plain_coef(a=None, b=None, g=None, h=None, k1=0, k2=0, calib=1 << 14, threshold=0) -> Coef:
    def fill(values):
        values = [int(value) for value in values or []]
        return values + [0] * (MAX_WINDOW - len(values))

    return Coef(a=fill(a), b=fill(b), g=fill(g), h=fill(h), k1=k1, k2=k2, calib=calib, threshold=threshold)


def corner_cases(rng: np.random.Generator, sample_width: int, max_window: int, amp_min: int) -> list[Case]:
    full_scale = (1 << sample_width) - 1
    windows = range(5, max_window + 1)
    cases = []

    def some_window():
        return int(rng.choice(list(windows)))

    def samples_with(window, values):
        samples = [int(value) for value in rng.integers(1, full_scale, window)]
        for index, value in values.items():
            samples[index] = value
        return samples

    # minimum amplitude edges, u = 2^12 x S_1
    for level in (amp_min - 1, amp_min, amp_min + 1, 0, 1):
        if 0 <= level <= full_scale:
            for b1 in (0, 300, -300):
                window = some_window()
                coef = plain_coef(a=[0, 4096], b=[0, b1], g=list(rng.integers(-9000, 9000, window)))
                cases.append(Case(coef, samples_with(window, {1: level}), window))

    # negative amplitudes
    for level in (1, amp_min, full_scale):
        window = some_window()
        coef = plain_coef(a=[0, -4096], b=[0, 500], calib=int(rng.integers(1, 1 << 16)))
        cases.append(Case(coef, samples_with(window, {1: min(max(level, 1), full_scale)}), window))

    # reciprocal segments and octave edges
    limit = 32767 * full_scale
    targets = []
    for octave in range(0, limit.bit_length()):
        for delta in (-1, 0, 1, 255, 256, 511):
            targets.append((1 << octave) + delta)
        for segment in (1, 31, 63):
            edge = ((64 + segment) << octave) >> 6
            targets += [edge - 1, edge, edge + 1]
    targets += [int(value) for value in rng.integers(1, limit, 200)]
    for target in targets:
        if not 1 <= target <= limit:
            continue
        weights, levels = exact_u(target, full_scale)
        window = some_window()
        samples = [int(rng.integers(0, full_scale + 1))] + levels[1:] + [0] * (window - 3)
        coef = plain_coef(
            a=weights,
            b=[int(value) for value in rng.integers(-32768, 32768, 3)],
            g=list(rng.integers(-20000, 20000, window)),
            h=list(rng.integers(-20000, 20000, window)),
            k1=int(rng.integers(-32768, 32768)),
            k2=int(rng.integers(-32768, 32768)),
            calib=int(rng.integers(0, 1 << 16)),
        )
        cases.append(Case(coef, samples, window))

    # phase clamping from a tiny amplitude
    for b1 in (32767, -32768, 1, -1):
        window = some_window()
        coef = plain_coef(a=[0, 1], b=[0, b1])
        cases.append(Case(coef, samples_with(window, {1: 1}), window))

    # phase clamped by rounding alone, and the last t below it
    for b2, distance in PHASE_TOP_CASES:
        window = some_window()
        coef = plain_coef(a=[0, PHASE_TOP_A], b=[0, PHASE_TOP_B, b2])
        samples = samples_with(window, {1: 1023, 2: 1})
        fine = fine_phase(samples, window, coef, 0)
        assert fine == FINE_TOP - distance, f"t is {fine}, the case needs 2^23 - {distance}"
        cases.append(Case(coef, samples, window))

    # energy clamping at both signs
    for sign in (1, -1):
        for window in windows:
            coef = plain_coef(a=[sign * 32767 if sign > 0 else -32768] * window, calib=0xFFFF)
            cases.append(Case(coef, [full_scale] * window, window))

    # quality saturation
    for window in windows:
        coef = plain_coef(a=[0, 4096], g=[32767] * window, h=[-32768] * window)
        cases.append(Case(coef, [0] + [full_scale] * (window - 1), window))
        coef = plain_coef(a=[0, 4096])
        cases.append(Case(coef, [full_scale] + [0] * (window - 1), window))

    # raw threshold edges, E = 16 x S_1 exactly
    for level in (0, 1, 100, full_scale):
        for offset in (-1, 0, 1):
            window = some_window()
            coef = plain_coef(a=[0, 4096], threshold=level + offset)
            cases.append(Case(coef, samples_with(window, {1: level}), window))
        window = some_window()
        coef = plain_coef(a=[0, -4096], threshold=-level)
        cases.append(Case(coef, samples_with(window, {1: level}), window))

    # sample flags at the last sample of the window
    for window in windows:
        for value in (0, full_scale):
            coef = random_coef(rng)
            cases.append(Case(coef, samples_with(window, {window - 1: value}), window))
            cases.append(Case(coef, [value] * window, window))

    # out-of-time pulses alone
    for crossing in (-2, -1, 1, 2):
        for window in windows:
            coef = make_coef(window)
            t = (np.arange(window) - window // 2 - crossing) * SAMPLE_PERIOD_NS
            analog = 40.0 + 0.8 * full_scale * PulseShape().value(t)
            cases.append(Case(coef, [int(value) for value in np.clip(np.rint(analog), 0, full_scale)], window))

    for case in cases:
        with_junk(case.coef, case.window, rng)
    return cases


async def run_cases(bench: FilterBench, cases: list[Case], rng: np.random.Generator) -> int:
    addresses = [
        (bank, link, channel) for bank in (0, 1) for link in range(LINKS) for channel in range(bench.channels)
    ]
    gap = event_gaps(rng)
    latency = None
    for start in range(0, len(cases), len(addresses)):
        bench.store.clear()
        for case, (bank, link, channel) in zip(cases[start : start + len(addresses)], addresses):
            bench.store[(bank, link, channel)] = case.coef
            bench.stimulus.extend([None] * gap())
            junk = rng.integers(0, bench.full_scale + 1, MAX_WINDOW - case.window)
            padded = case.samples + [int(value) for value in junk]
            bench.stimulus.append(
                Channel(
                    link=link,
                    channel=channel,
                    bank=bank,
                    window=case.window,
                    samples=padded,
                    first=bool(rng.random() < 0.5),
                    last=bool(rng.random() < 0.5),
                )
            )
        await bench.drain()
        measured = bench.check()
        assert latency is None or measured == latency, f"latency moved from {latency} to {measured}"
        latency = measured
        bench.clear()
    return latency


def fill_store(bench: FilterBench, rng: np.random.Generator) -> dict:
    windows = {}
    solved = {}
    span = bench.max_window - 4
    for bank in (0, 1):
        for link in range(LINKS):
            window = 5 + (link + 2 * bank) % span
            windows[(bank, link)] = window
            for channel in range(bench.channels):
                kind = link % 4
                if kind < 2:
                    coef = solved_coef(rng, window, solved)
                elif kind == 2:
                    coef = random_coef(rng)
                else:
                    coef = random_coef(rng, bits=int(rng.integers(4, 15)))
                bench.store[(bank, link, channel)] = with_junk(coef, window, rng)
    return windows


@cocotb.test()
async def filter_random(dut):
    seed = cocotb.RANDOM_SEED
    rng = np.random.default_rng(seed)
    bench = FilterBench(dut, random.Random(seed))
    await bench.start()
    windows = fill_store(bench, rng)

    latency = None
    for amp_min, amp_min_bank1 in ((8, 50), (0, 0xFFFF), (1, 8), (50, 0), (0xFFFF, 1), (8, 8)):
        bench.amp_min = amp_min
        bench.amp_min_bank1 = amp_min_bank1
        gap = event_gaps(rng)
        for _ in range(40):
            link = int(rng.integers(0, LINKS))
            bank = int(rng.integers(0, 2))
            window = windows[(bank, link)]
            make = pulse_samples if link % 4 < 2 else random_samples
            samples = [make(rng, window, bench.sample_width) for _ in range(bench.channels)]
            bench.queue_event(link, bank, window, samples, gap)
        await bench.drain()
        measured = bench.check()
        assert latency is None or measured == latency, f"latency moved from {latency} to {measured}"
        latency = measured
        bench.clear()
    dut._log.info("latency %d cycles", latency)


@cocotb.test()
async def filter_corners(dut):
    seed = cocotb.RANDOM_SEED + 1
    rng = np.random.default_rng(seed)
    bench = FilterBench(dut, random.Random(seed))
    await bench.start()
    for amp_min in (8, 0, 1, 300, bench.full_scale - 1, 0xFFFF):
        bench.amp_min = amp_min
        cases = corner_cases(rng, bench.sample_width, bench.max_window, amp_min)
        await run_cases(bench, cases, rng)

    wanted = set(FLAG_NAMES) | {f"window {window}" for window in range(5, bench.max_window + 1)}
    wanted |= {f"energy clamped {sign}" for sign in ("positive", "negative")}
    wanted |= {f"phase clamped {sign}" for sign in ("positive", "negative")}
    wanted |= {"energy zero", "raw request True", "raw request False", "phase clamped by rounding"}
    assert wanted <= bench.reached, f"corners not reached: {sorted(wanted - bench.reached)}"


@cocotb.test()
async def filter_reset(dut):
    seed = cocotb.RANDOM_SEED + 2
    rng = np.random.default_rng(seed)
    bench = FilterBench(dut, random.Random(seed))
    await bench.start()
    windows = fill_store(bench, rng)

    for round_index in range(4):
        gap = event_gaps(rng)
        for _ in range(12):
            link = int(rng.integers(0, LINKS))
            bank = int(rng.integers(0, 2))
            window = windows[(bank, link)]
            samples = [pulse_samples(rng, window, bench.sample_width) for _ in range(bench.channels)]
            bench.queue_event(link, bank, window, samples, gap)

        # stop mid-traffic, keep what came out before the reset, then reset with channels still offered
        for _ in range(int(rng.integers(20, 120))):
            await bench.step()
        del bench.sent[len(bench.received) :]
        bench.check(reads=False)
        bench.clear()
        await bench.reset(int(rng.integers(1, 4)) + round_index % 2)

        # the first cycle after reset carries a channel
        bench.stimulus = deque(item for item in bench.stimulus if item is not None)
        await bench.drain()
        bench.check()
        bench.clear()


# accuracy against the float64 model
def accuracy_samples(rng: np.random.Generator, window: int, sample_width: int) -> list[int]:
    full_scale = (1 << sample_width) - 1
    pedestal = float(rng.uniform(20, 80))
    generator = SampleGenerator(
        PulseShape(),
        window,
        sample_width,
        pedestal=pedestal,
        noise=1.5,
        pileup_probability=0.05,
        pileup_amplitude=100.0,
    )
    if rng.random() < 0.5:
        amplitude = float(np.exp(rng.uniform(np.log(40.0), np.log(full_scale))))
    else:
        amplitude = float(rng.uniform(0.5, 1.05)) * (full_scale - pedestal)
    return generator(rng, amplitude, float(rng.uniform(-32, 32)))


def accuracy_figures(entries, amp_min: int) -> list[dict]:
    rows = {}
    for key, coef, samples, energy, phase, exact in entries:
        window = len(samples)
        energy_float, phase_float = reconstruct_float(samples, window, coef, amp_min)
        amplitude = sum(coef.a[i] * A_SCALE * samples[i] for i in range(window))
        row = rows.setdefault(
            key,
            {
                "correction": key[0],
                "window": window,
                "channels": 0,
                "within": 0,
                "energy_lsb": 0.0,
                "phase_ns": 0.0,
                "worst": None,
                "mismatches": 0,
            },
        )
        if abs(phase_float) > PHASE_RANGE_NS or amplitude <= AMPLITUDE_FLOOR:
            continue
        row["channels"] += 1
        row["mismatches"] += 0 if exact else 1
        energy_error = abs(energy - energy_float / ENERGY_SCALE)
        phase_error = abs(phase * PHASE_SCALE - phase_float)
        row["within"] += energy_error <= ENERGY_LIMIT_LSB and phase_error <= PHASE_LIMIT_NS
        if energy_error > row["energy_lsb"]:
            row["energy_lsb"] = energy_error
            row["worst"] = [round(amplitude, 1), round(phase_float, 2)]
        row["phase_ns"] = max(row["phase_ns"], phase_error)
    return [rows[key] for key in sorted(rows)]


@cocotb.test()
async def filter_accuracy(dut):
    seed = cocotb.RANDOM_SEED
    rng = np.random.default_rng(seed)
    bench = FilterBench(dut, random.Random(seed))
    bench.amp_min = 8
    count = int(cocotb.plusargs.get("accuracy_channels", 3000))
    await bench.start()

    # bank 0 carries the fitted correction and bank 1 none, so the amplitude path is also seen alone
    corrections = {0: "fitted", 1: "none"}
    for window in range(5, bench.max_window + 1):
        fitted = make_coef(window)
        plain = make_coef(window, correction=(0.0, 0.0))
        for channel in range(bench.channels):
            bench.store[(0, window, channel)] = fitted
            bench.store[(1, window, channel)] = plain
        for index in range(count):
            samples = accuracy_samples(rng, window, bench.sample_width)
            for bank in corrections:
                bench.queue_event(window, bank, window, [samples])
                bench.stimulus[-1].channel = index % bench.channels
    await bench.drain()

    assert len(bench.received) == len(bench.sent), "results lost"
    entries = []
    for sent, (_, word) in zip(bench.sent, bench.received):
        item = sent.item
        coef = bench.coefficients(item.bank, item.link, item.channel)
        record = unpack(word, RESULT_WIDTHS)[6]
        seen, _ = unpack_record(record)
        expected = reconstruct(item.samples, item.window, bench.sample_width, coef, bench.amp_min)
        exact = record == pack_record(expected, item.channel)
        key = (corrections[item.bank], item.window)
        entries.append((key, coef, item.samples[: item.window], seen.energy, seen.phase, exact))

    figures = {"sample_width": bench.sample_width, "rows": accuracy_figures(entries, bench.amp_min)}
    Path(cocotb.plusargs["accuracy_file"]).write_text(json.dumps(figures, indent=1))


# model checks that need no simulator
def test_reciprocal_table():
    for k, value in enumerate(RECIPROCAL_TABLE):
        exact = Fraction(1 << 21, 64 + k)
        assert value == int(exact + Fraction(1, 2)), f"T[{k}] = {value}, 2^21 / {64 + k} = {float(exact)}"


def test_reciprocal_precision():
    rng = np.random.default_rng(3)
    mantissas = [(1 << 23) + (segment << 17) + offset for segment in range(64) for offset in (0, 1, 1 << 16)]
    mantissas += [int(value) for value in rng.integers(1 << 23, 1 << 24, 20000)] + [(1 << 24) - 1]
    worst = 0.0
    for u in mantissas:
        r1, n = reciprocal(u)
        worst = max(worst, abs(r1 * u / 2.0 ** (n + 23) - 1.0))
    assert worst < 2.0**-20, f"reciprocal relative error {worst:.3g}"


@pytest.mark.parametrize("window", range(5, MAX_WINDOW + 1))
def test_weights(window):
    assert abs(PulseShape().fwhm_ns() - 50.0) < 0.1
    a, b, g, slope = solve_weights(PulseShape(), window)
    assert abs(a @ g - 1.0) < 1e-9 and abs(a @ slope) < 1e-9 and abs(a.sum()) < 1e-9
    assert abs(b @ g) < 1e-9 and abs(b @ slope + 1.0) < 1e-9 and abs(b.sum()) < 1e-9

    coef = make_coef(window)
    a_q = np.array(coef.a[:window]) * A_SCALE
    b_q = np.array(coef.b[:window]) * B_SCALE
    assert abs(a_q @ g - 1.0) < window * 2.0**-12
    assert abs(b_q @ slope + 1.0) < window * 2.0**-8 * np.abs(slope).max()
    assert all(value == 0 for value in coef.a[window:] + coef.b[window:])


def test_model_phase_against_float():
    rng = np.random.default_rng(5)
    compared = 0
    for sample_width in (10, 12):
        for window in range(5, MAX_WINDOW + 1):
            coef = make_coef(window)
            for _ in range(300):
                samples = accuracy_samples(rng, window, sample_width)
                result = reconstruct(samples, window, sample_width, coef, 8)
                _, phase_float = reconstruct_float(samples, window, coef, 8)
                amplitude = sum(coef.a[i] * A_SCALE * samples[i] for i in range(window))
                if abs(phase_float) <= PHASE_RANGE_NS and amplitude > AMPLITUDE_FLOOR:
                    assert abs(result.phase * PHASE_SCALE - phase_float) < PHASE_LIMIT_NS
                    compared += 1
    assert compared > 1000


# simulations
BUILDS = [(10, 9), (11, 9), (12, 9), (10, 5), (11, 6), (12, 7)]
UNIT_TESTS = "filter_random,filter_corners,filter_reset"


def filter_sources() -> list[Path]:
    rtl = ROOT / "rtl"
    units = sorted(rtl.glob("sch_filter_*.sv")) + sorted(rtl.glob("sch_recip*.sv"))
    return [rtl / "sch_pkg.sv"] + units + [TB_WRAPPER]


def simulate(sample_width: int, max_window: int, testcase: str, plusargs=None):
    run(
        "test_filter_pipe",
        "sch_filter_tb",
        parameters={"SAMPLE_W": sample_width, "MAX_WINDOW": max_window},
        file_list=None,
        extra_sources=filter_sources(),
        seed=100 + sample_width * 10 + max_window,
        testcase=testcase,
        plusargs=plusargs,
    )


@pytest.mark.parametrize("sample_width,max_window", BUILDS)
def test_filter_pipe(sample_width, max_window):
    simulate(sample_width, max_window, UNIT_TESTS)


def test_filter_accuracy():
    ACCURACY_DIR.mkdir(parents=True, exist_ok=True)
    lines = [
        f"{'N':>3} {'correction':>10} {'W':>3} {'channels':>9} {'max dE (LSB)':>13} {'max dtau (ns)':>14} "
        f"{'within (%)':>11} {'worst at A, tau':>18} {'bit-exact':>10}"
    ]
    failures = []
    for sample_width in (10, 11, 12):
        target = ACCURACY_DIR / f"accuracy_{sample_width}.json"
        target.unlink(missing_ok=True)
        try:
            simulate(sample_width, MAX_WINDOW, "filter_accuracy", [f"+accuracy_file={target}"])
        except (AssertionError, RuntimeError) as error:
            lines.append(f"{sample_width:>3}   simulation failed")
            failures.append(f"N {sample_width}: simulation failed ({str(error).splitlines()[0]})")
            continue
        for row in json.loads(target.read_text())["rows"]:
            worst = row["worst"] or ["-", "-"]
            name = f"N {sample_width} {row['correction']} W {row['window']}"
            lines.append(
                f"{sample_width:>3} {row['correction']:>10} {row['window']:>3} {row['channels']:>9} "
                f"{row['energy_lsb']:>13.2f} {row['phase_ns']:>14.4f} "
                f"{100.0 * row['within'] / max(row['channels'], 1):>11.2f} "
                f"{str(worst[0]) + ', ' + str(worst[1]):>18} "
                f"{'yes' if row['mismatches'] == 0 else row['mismatches']:>10}"
            )
            if row["channels"] < 100:
                failures.append(f"{name}: only {row['channels']} channels in range")
            if row["energy_lsb"] > ENERGY_LIMIT_LSB:
                failures.append(f"{name}: energy off by {row['energy_lsb']:.2f} LSB")
            if row["phase_ns"] > PHASE_LIMIT_NS:
                failures.append(f"{name}: phase off by {row['phase_ns']:.4f} ns")
            if row["mismatches"]:
                failures.append(f"{name}: {row['mismatches']} records differ from the model")
    table = "\n".join(lines)
    (ACCURACY_DIR / "accuracy.txt").write_text(table + "\n")
    print("\n" + table)
    assert not failures, "accuracy target missed:\n" + "\n".join(failures)
