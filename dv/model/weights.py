from dataclasses import dataclass

import numpy as np

from model.filter_model import (
    A_SCALE,
    B_SCALE,
    CALIB_SCALE,
    G_SCALE,
    H_SCALE,
    K1_SCALE,
    K2_SCALE,
    MAX_WINDOW,
    Coef,
)

SAMPLE_PERIOD_NS = 25.0

# the correction is fitted within one crossing, where it is applied
FIT_RANGE_NS = 12.5


@dataclass(frozen=True)
class PulseShape:
    """Shaped photomultiplier pulse x^shape exp(shape (1 - x)), x = 1 + t / rise_ns.

    t is measured from the peak, so g(0) = 1 and g is zero before t = -rise_ns.
    """

    shape: float = 4.0

    # gives a FWHM of 50 ns
    rise_ns: float = 42.06

    def value(self, t):
        x = np.maximum(1.0 + np.asarray(t, dtype=float) / self.rise_ns, 0.0)
        return x**self.shape * np.exp(self.shape * (1.0 - x))

    def derivative(self, t):
        x = 1.0 + np.asarray(t, dtype=float) / self.rise_ns
        safe = np.where(x > 0.0, x, 1.0)
        slope = self.value(t) * self.shape * (1.0 / safe - 1.0) / self.rise_ns
        return np.where(x > 0.0, slope, 0.0)

    def fwhm_ns(self) -> float:
        t = np.linspace(-self.rise_ns, 6.0 * self.rise_ns, 700001)
        above = t[self.value(t) >= 0.5]
        return float(above[-1] - above[0])


def default_peak_index(window: int) -> int:
    return window // 2


def sample_times(window: int, peak_index: int, phase_ns: float = 0.0) -> np.ndarray:
    return (np.arange(window) - peak_index) * SAMPLE_PERIOD_NS + phase_ns


def solve_weights(
    shape: PulseShape,
    window: int,
    peak_index: int | None = None,
    phase_ns: float = 0.0,
) -> tuple[np.ndarray, np.ndarray, np.ndarray, np.ndarray]:
    if peak_index is None:
        peak_index = default_peak_index(window)
    t = sample_times(window, peak_index, phase_ns)
    g = shape.value(t)
    slope = shape.derivative(t)

    # unit autocorrelation matrix bordered by the three constraints
    size = window + 3
    system = np.zeros((size, size))
    system[:window, :window] = np.eye(window)
    for column, constraint in enumerate((g, slope, np.ones(window))):
        system[:window, window + column] = constraint
        system[window + column, :window] = constraint

    amplitude_rhs = np.zeros(size)
    amplitude_rhs[window] = 1.0
    phase_rhs = np.zeros(size)
    phase_rhs[window + 1] = -1.0
    a = np.linalg.solve(system, amplitude_rhs)[:window]
    b = np.linalg.solve(system, phase_rhs)[:window]
    return a, b, g, slope


def quantize(values, scale: float, name: str, signed: bool = True) -> list[int]:
    low, high = (-(1 << 15), (1 << 15) - 1) if signed else (0, (1 << 16) - 1)
    result = []
    for value in np.atleast_1d(values):
        code = int(np.rint(value / scale))
        if not low <= code <= high:
            raise ValueError(f"{name} = {value:g} does not fit its 16-bit format")
        result.append(code)
    return result


def padded(values: list[int]) -> list[int]:
    return values + [0] * (MAX_WINDOW - len(values))


def fit_correction(
    shape: PulseShape,
    window: int,
    peak_index: int,
    a: list[int],
    b: list[int],
    span_ns: float = FIT_RANGE_NS,
) -> tuple[float, float]:
    """Fit 1 / u - 1 = k1 tau + k2 tau^2 for noise-free unit pulses, tau from v / u."""
    a_float = np.array(a) * A_SCALE
    b_float = np.array(b) * B_SCALE
    true_phase = np.linspace(-span_ns, span_ns, 201)
    t = sample_times(window, peak_index)
    pulses = shape.value(t[None, :] - true_phase[:, None])
    u = pulses @ a_float
    v = pulses @ b_float
    tau = v / u
    basis = np.stack([tau, tau * tau], axis=1)
    (k1, k2), *_ = np.linalg.lstsq(basis, 1.0 / u - 1.0, rcond=None)
    return float(k1), float(k2)


def make_coef(
    window: int,
    shape: PulseShape | None = None,
    peak_index: int | None = None,
    phase_ns: float = 0.0,
    calib: float = 1.0,
    threshold: int = 100,
    correction: tuple[float, float] | None = None,
) -> Coef:
    shape = shape or PulseShape()
    if peak_index is None:
        peak_index = default_peak_index(window)
    a, b, g, slope = solve_weights(shape, window, peak_index, phase_ns)
    a_code = quantize(a, A_SCALE, "a")
    b_code = quantize(b, B_SCALE, "b")
    g_code = quantize(g, G_SCALE, "g")
    h_code = quantize(-slope, H_SCALE, "h")
    if correction is None:
        correction = fit_correction(shape, window, peak_index, a_code, b_code)
    k1, k2 = correction
    return Coef(
        a=padded(a_code),
        b=padded(b_code),
        g=padded(g_code),
        h=padded(h_code),
        k1=quantize(k1, K1_SCALE, "k1")[0],
        k2=quantize(k2, K2_SCALE, "k2")[0],
        calib=quantize(calib, CALIB_SCALE, "calib", signed=False)[0],
        threshold=threshold,
    )


@dataclass
class SampleGenerator:
    shape: PulseShape
    window: int
    sample_width: int
    peak_index: int | None = None
    pedestal: float = 50.0
    noise: float = 1.5
    jitter_ns: float = 0.0
    pileup_probability: float = 0.0
    pileup_amplitude: float = 200.0
    pileup_crossings: int = 4

    def __post_init__(self):
        if self.peak_index is None:
            self.peak_index = default_peak_index(self.window)

    def analog(self, rng: np.random.Generator, amplitude: float, phase_ns: float) -> np.ndarray:
        t = sample_times(self.window, self.peak_index)
        phase = phase_ns + (rng.normal(0.0, self.jitter_ns) if self.jitter_ns else 0.0)
        signal = self.pedestal + amplitude * self.shape.value(t - phase)

        # out-of-time pulses sit on whole crossings away from the triggered one
        for crossing in range(-self.pileup_crossings, self.pileup_crossings + 1):
            if crossing and rng.random() < self.pileup_probability:
                height = rng.uniform(0.0, self.pileup_amplitude)
                signal += height * self.shape.value(t - crossing * SAMPLE_PERIOD_NS)

        if self.noise:
            signal += rng.normal(0.0, self.noise, self.window)
        return signal

    def digitize(self, signal: np.ndarray) -> list[int]:
        full_scale = (1 << self.sample_width) - 1
        return [int(code) for code in np.clip(np.rint(signal), 0, full_scale)]

    def __call__(self, rng: np.random.Generator, amplitude: float, phase_ns: float = 0.0) -> list[int]:
        return self.digitize(self.analog(rng, amplitude, phase_ns))
