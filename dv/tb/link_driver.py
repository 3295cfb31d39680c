from dataclasses import dataclass, field

import numpy as np

from model.weights import SAMPLE_PERIOD_NS, PulseShape

# crossings kept ahead of the first one, for frames that a delayed link sends early
MARGIN = 16

# a pulse is added from two crossings before its peak to eight after it
PULSE_SPAN = range(-2, 9)


@dataclass
class LinkFaults:
    frame_error: float = 0.0
    bcid_slip: float = 0.0
    drop: float = 0.0
    double: float = 0.0
    dead: list = field(default_factory=list)
    erroring: list = field(default_factory=list)
    slipping: list = field(default_factory=list)

    def in_spans(self, spans, crossing: int) -> bool:
        return any(first <= crossing < last for first, last in spans)


def physics_amplitudes(rng: np.random.Generator, count: int, full_scale: int) -> np.ndarray:
    # mostly small pulses, with near-zero, negative and saturating ones mixed in
    kind = rng.random(count)
    amplitude = rng.uniform(0.0, 30.0, count)
    amplitude = np.where(kind > 0.45, rng.uniform(30.0, 0.4 * full_scale, count), amplitude)
    amplitude = np.where(kind > 0.85, rng.uniform(0.4 * full_scale, 0.95 * full_scale, count), amplitude)
    amplitude = np.where(kind > 0.97, rng.uniform(full_scale, 2.0 * full_scale, count), amplitude)
    amplitude = np.where(kind < 0.05, rng.uniform(-20.0, 0.0, count), amplitude)
    return amplitude


class LinkDriver:

    def __init__(self, config, rng: np.random.Generator, crossings: int, bcid_of, delays: list[int], shape=None):
        self.config = config
        self.rng = rng
        self.crossings = crossings
        self.bcid_of = bcid_of
        self.delays = list(delays)
        self.shape = shape or PulseShape()
        self.full_scale = (1 << config.sample_width) - 1
        self.faults = [LinkFaults() for _ in range(config.links)]
        self.pedestal = rng.uniform(20.0, 60.0, (config.links, config.channels))
        self.pedestal[:, 0] = 2.0
        self.noise = 1.5
        self.analog = np.zeros((config.links, 0, config.channels))
        self.extend(crossings)
        self.digital = None
        self.planned = {}
        self.enabled = [True] * config.links

    # samples
    def extend(self, crossing: int):
        config = self.config
        missing = crossing + MARGIN + 1 - self.analog.shape[1]
        if missing <= 0:
            return
        missing = max(missing, 1024)
        baseline = self.pedestal[:, None, :] + self.rng.normal(0.0, self.noise, (config.links, missing, config.channels))
        self.analog = np.concatenate([self.analog, baseline], axis=1)
        self.crossings = self.analog.shape[1] - MARGIN
        self.digital = None

    def add_pulses(self, links, crossing: int, amplitude: np.ndarray, phase_ns: np.ndarray):
        for offset in PULSE_SPAN:
            index = crossing + offset + MARGIN
            if 0 <= index < self.analog.shape[1]:
                t = offset * SAMPLE_PERIOD_NS - phase_ns
                self.analog[links, index, :] += amplitude * self.shape.value(t)

    def add_triggered(self, targets, amplitudes=None, phase_range: float = 25.0, links=None):
        config = self.config
        links = list(range(config.links)) if links is None else list(links)
        if targets:
            self.extend(max(targets) + PULSE_SPAN.stop)
        for target in targets:
            shape = (len(links), config.channels)
            if amplitudes is None:
                amplitude = physics_amplitudes(self.rng, shape[0] * shape[1], self.full_scale).reshape(shape)
            else:
                amplitude = amplitudes(self.rng, shape)
            phase = self.rng.uniform(-phase_range, phase_range, shape)
            self.add_pulses(links, target, amplitude, phase)

    def add_out_of_time(self, probability: float, height: float = 200.0):
        config = self.config
        hits = np.argwhere(self.rng.random((config.links, self.crossings, config.channels)) < probability)
        for link, crossing, channel in hits:
            amplitude = self.rng.uniform(0.0, height)
            phase = self.rng.uniform(-12.5, 12.5)
            for offset in PULSE_SPAN:
                index = crossing + offset + MARGIN
                if index < self.analog.shape[1]:
                    self.analog[link, index, channel] += amplitude * self.shape.value(offset * SAMPLE_PERIOD_NS - phase)

    def digitize(self):
        self.digital = np.clip(np.rint(self.analog), 0, self.full_scale).astype(np.int64)

    def frame(self, link: int, crossing: int) -> int:
        config = self.config
        samples = self.digital[link, crossing + MARGIN]
        data = 0
        for channel in range(config.channels):
            data |= int(samples[channel]) << (channel * config.sample_width)
        bcid = self.bcid_of(crossing) & 0xFF
        return data | (bcid << (config.channels * config.sample_width))

    # per crossing and cycle
    def on_strobe(self, cycle: int, crossing: int, interval: int):
        if self.digital is None:
            self.digitize()
        rng = self.rng
        for link in range(self.config.links):
            if not self.enabled[link]:
                continue
            target = crossing - self.delays[link]
            if target + MARGIN < 0:
                continue
            if target >= self.crossings:
                self.extend(target)
                self.digitize()
            faults = self.faults[link]
            if faults.in_spans(faults.dead, target) or rng.random() < faults.drop:
                continue
            data = self.frame(link, target)
            error = int(faults.in_spans(faults.erroring, target) or rng.random() < faults.frame_error)
            slip = rng.random() < faults.bcid_slip
            if slip or faults.in_spans(faults.slipping, target):
                data ^= 1 << (self.config.channels * self.config.sample_width)
            first = int(rng.integers(interval))
            self.planned.setdefault(cycle + first, []).append((link, data, error))
            if interval > 1 and rng.random() < faults.double:
                second = int(rng.integers(first + 1, interval)) if first + 1 < interval else None
                if second is not None:
                    self.planned.setdefault(cycle + second, []).append((link, data ^ 1, 0))

    def step(self, cycle: int) -> list:
        return self.planned.pop(cycle, [])
