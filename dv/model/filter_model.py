from dataclasses import dataclass, field

MAX_WINDOW = 9
COEF_BITS = 16
ENERGY_BITS = 20
PHASE_BITS = 16
FINE_PHASE_BITS = 24
QUALITY_MAX = (1 << 16) - 1

# record flags, bits 11:4 of a record
FLAG_SAMPLE_LOW = 1 << 0
FLAG_SAMPLE_HIGH = 1 << 1
FLAG_ENERGY_CLAMPED = 1 << 2
FLAG_PHASE_CLAMPED = 1 << 3
FLAG_QUALITY_CLAMPED = 1 << 4
FLAG_PHASE_INVALID = 1 << 5

# scale of one LSB
A_SCALE = 2.0**-12
B_SCALE = 2.0**-8
G_SCALE = 2.0**-14
H_SCALE = 2.0**-19
K1_SCALE = 2.0**-20
K2_SCALE = 2.0**-24
CALIB_SCALE = 2.0**-14
ENERGY_SCALE = 2.0**-4
PHASE_SCALE = 2.0**-8

RECIPROCAL_TABLE = [((1 << 22) + 64 + k) // (128 + 2 * k) for k in range(65)]


@dataclass
class Coef:
    a: list[int] = field(default_factory=lambda: [0] * MAX_WINDOW)
    b: list[int] = field(default_factory=lambda: [0] * MAX_WINDOW)
    g: list[int] = field(default_factory=lambda: [0] * MAX_WINDOW)
    h: list[int] = field(default_factory=lambda: [0] * MAX_WINDOW)
    k1: int = 0
    k2: int = 0
    calib: int = 1 << 14
    threshold: int = 0


@dataclass
class ChannelResult:
    energy: int
    phase: int
    quality: int
    flags: int
    raw_request: bool


def clamp(value: int, low: int, high: int) -> tuple[int, bool]:
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


def clamp_signed(value: int, bits: int) -> tuple[int, bool]:
    return clamp(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def to_signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def reciprocal(u: int) -> tuple[int, int]:
    """Return (r1, n) with r1 / 2^(n+23) close to 1 / u, for u > 0."""
    n = u.bit_length() - 1
    m = u << (23 - n) if n <= 23 else u >> (n - 23)
    j = (m >> 17) - 64
    f = (m & 0x1FFFF) >> 1
    upper = RECIPROCAL_TABLE[j]
    lower = RECIPROCAL_TABLE[j + 1]
    r0 = upper - (((upper - lower) * f) >> 16)
    e = m * r0
    d = ((1 << 39) - e) >> 16
    r1 = (r0 * d) >> 14
    return r1, n


def reconstruct(
    samples: list[int],
    window: int,
    sample_width: int,
    coef: Coef,
    amp_min: int,
) -> ChannelResult:
    s = [int(sample) for sample in samples[:window]]
    a, b, g, h = ([int(value) for value in values[:window]] for values in (coef.a, coef.b, coef.g, coef.h))
    k1, k2, calib, threshold = (int(value) for value in (coef.k1, coef.k2, coef.calib, coef.threshold))
    pedestal = s[0]
    flags = 0

    # sample flags
    full_scale = (1 << sample_width) - 1
    if any(sample == 0 for sample in s):
        flags |= FLAG_SAMPLE_LOW
    if any(sample == full_scale for sample in s):
        flags |= FLAG_SAMPLE_HIGH

    # amplitude and phase sums
    u = sum(a[i] * s[i] for i in range(window))
    v = sum(b[i] * s[i] for i in range(window))

    # phase, kept at 2^-16 ns for the correction
    if u <= 0 or u < (amp_min << 12):
        fine = 0
        tau = 0
        flags |= FLAG_PHASE_INVALID
    else:
        r1, n = reciprocal(u)
        fine, fine_clamped = clamp_signed((v * r1 + (1 << (n + 2))) >> (n + 3), FINE_PHASE_BITS)
        tau, clamped = clamp_signed((fine + (1 << 7)) >> 8, PHASE_BITS)
        if clamped or fine_clamped:
            flags |= FLAG_PHASE_CLAMPED

    # correction and energy
    factor = (1 << 30) + ((k1 * fine) >> 6) + ((k2 * ((fine * fine) >> 16)) >> 10)
    amplitude = (u * factor + (1 << 29)) >> 30
    energy = (amplitude * calib + (1 << 21)) >> 22
    energy, clamped = clamp_signed(energy, ENERGY_BITS)
    if clamped:
        flags |= FLAG_ENERGY_CLAMPED

    # quality factor
    quality_clamped = False
    u_q, clamped = clamp_signed((u + (1 << 8)) >> 9, 16)
    quality_clamped |= clamped
    v_q, clamped = clamp_signed((v + (1 << 8)) >> 9, 16)
    quality_clamped |= clamped
    square_sum = 0
    for i in range(window):
        residual = ((s[i] - pedestal) << 18) - 2 * u_q * g[i] - v_q * h[i]
        q, clamped = clamp_signed((residual + (1 << 13)) >> 14, 16)
        quality_clamped |= clamped
        square_sum += q * q
    quality, clamped = clamp(square_sum >> 8, 0, QUALITY_MAX)
    quality_clamped |= clamped
    if quality_clamped:
        flags |= FLAG_QUALITY_CLAMPED

    return ChannelResult(
        energy=energy,
        phase=tau,
        quality=quality,
        flags=flags,
        raw_request=energy >= 16 * threshold,
    )


def reconstruct_float(
    samples: list[int],
    window: int,
    coef: Coef,
    amp_min: float,
) -> tuple[float, float]:
    s = [float(sample) for sample in samples[:window]]
    u = sum(coef.a[i] * A_SCALE * s[i] for i in range(window))
    v = sum(coef.b[i] * B_SCALE * s[i] for i in range(window))
    if u <= 0.0 or u < amp_min:
        tau = 0.0
    else:
        tau = v / u
    corrected = u * (1.0 + coef.k1 * K1_SCALE * tau + coef.k2 * K2_SCALE * tau * tau)
    return corrected * coef.calib * CALIB_SCALE, tau


# record layout
def pack_record(result: ChannelResult, channel: int, extra_flags: int = 0) -> int:
    flags = (result.flags | extra_flags) & 0xFF
    return (
        ((result.energy & 0xFFFFF) << 44)
        | ((result.phase & 0xFFFF) << 28)
        | ((result.quality & 0xFFFF) << 12)
        | (flags << 4)
        | (channel & 0xF)
    )


def unpack_record(word: int) -> tuple[ChannelResult, int]:
    result = ChannelResult(
        energy=to_signed(word >> 44, ENERGY_BITS),
        phase=to_signed(word >> 28, PHASE_BITS),
        quality=(word >> 12) & 0xFFFF,
        flags=(word >> 4) & 0xFF,
        raw_request=False,
    )
    return result, word & 0xF
