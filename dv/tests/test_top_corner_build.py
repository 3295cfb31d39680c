import cocotb
import numpy as np

from model.filter_model import (
    FLAG_ENERGY_CLAMPED,
    FLAG_PHASE_INVALID,
    FLAG_QUALITY_CLAMPED,
    FLAG_SAMPLE_HIGH,
    FLAG_SAMPLE_LOW,
    to_signed,
)
from model.rod_model import EV_RAW_DROPPED, EVID_MOD, REG_SWAP_CTRL, REG_SWAP_EVID, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

# four links of twelve 12-bit channels, the largest window, two pipelines and the small output FIFOs
CORNER = BuildConfig(links=4, channels=12, max_window=9, sample_width=12, pipelines=2, record_fifo_depth=32, raw_fifo_depth=32)

RECORD_FLAGS = (
    ("sample low", FLAG_SAMPLE_LOW),
    ("sample high", FLAG_SAMPLE_HIGH),
    ("energy clamped", FLAG_ENERGY_CLAMPED),
    ("quality clamped", FLAG_QUALITY_CLAMPED),
    ("phase invalid", FLAG_PHASE_INVALID),
)


class Collector:
    def __init__(self, bench: Bench):
        self.bench = bench
        self.fragments = []
        bench.daq.on_fragment = self.take

    def take(self, words, edge):
        self.fragments.append((Header.unpack(words[0]), list(words)))
        self.bench.on_fragment(words, edge)

    def records(self, config: BuildConfig):
        for header, words in self.fragments:
            for channel in range(config.channels):
                if 1 + channel // 2 < len(words):
                    yield header, (words[1 + channel // 2] >> (64 * (channel % 2))) & ((1 << 64) - 1)


def extreme_amplitudes(full_scale: int):
    # near zero, negative, ordinary, just below full scale and far past it
    def draw(rng: np.random.Generator, shape):
        kind = rng.random(shape)
        amplitude = rng.uniform(-60.0, 0.0, shape)
        amplitude = np.where(kind > 0.25, rng.uniform(0.0, 50.0, shape), amplitude)
        amplitude = np.where(kind > 0.45, rng.uniform(50.0, 400.0, shape), amplitude)
        amplitude = np.where(kind > 0.60, rng.uniform(0.8 * full_scale, full_scale, shape), amplitude)
        amplitude = np.where(kind > 0.75, rng.uniform(full_scale, 3.0 * full_scale, shape), amplitude)
        return amplitude

    return draw


@cocotb.test()
async def extreme_amplitudes_twelve_bits(dut):
    """Negative, near-zero and full-scale pulses on 12-bit samples at W = 9, then at W = 5 after a swap."""
    scenario = Scenario(seed=313, crossings=1600, window=(9, 5), offset=(-4, -2), amp_min=16, ready_probability=0.8)
    bench = Bench(dut, scenario)
    collector = Collector(bench)
    await bench.bring_up()
    config = bench.config
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(2.0, first, first + 500)
    for index in range(4):
        timing.request(first + 500 + index)
    timing.plan_poisson(2.0, first + 504, first + 900)
    bench.plan_pulses(amplitudes=extreme_amplitudes(bench.links.full_scale))
    await bench.run_until_crossing(first + 450)
    await bench.write(REG_SWAP_EVID, (timing.next_evid + 6) % EVID_MOD)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.run_until_crossing(first + 900)
    await bench.drain()
    await bench.check_registers()

    seen = {name: 0 for name, _ in RECORD_FLAGS}
    negative = 0
    windows = {}
    for header, record in collector.records(config):
        flags = (record >> 4) & 0xFF
        for name, flag in RECORD_FLAGS:
            seen[name] += bool(flags & flag)
        negative += to_signed(record >> 44, 20) < 0
    for header, _ in collector.fragments:
        windows[header.window] = windows.get(header.window, 0) + 1
    dut._log.info(f"record flags {seen}, {negative} negative energies, fragments by window {windows}")
    for name in ("sample low", "sample high", "phase invalid"):
        if seen[name] < 50:
            bench.error(f"only {seen[name]} records carry the {name} flag")
    if negative < 50 or windows.get(9, 0) < 20 or windows.get(5, 0) < 20:
        bench.error(f"{negative} negative energies and fragments by window {windows}, too few")
    bench.expect_all_live()
    bench.finish(minimum_fragments=config.links * 40)


@cocotb.test()
async def full_raw_small_fifos(dut):
    """Full-raw events on adjacent crossings into 32-word record and raw FIFOs, with TREADY held low and then released."""
    scenario = Scenario(seed=317, crossings=1400, window=(9, 9), random_channels=0, raw_rate=255, raw_burst=0xFFFF)
    bench = Bench(dut, scenario)
    collector = Collector(bench)
    bench.build_coefficients()
    for bank in (0, 1):
        for coef in bench.coefs[bank].values():
            coef.threshold = -32768
    await bench.bring_up()
    config = bench.config
    timing = bench.timing

    first = bench.plan_from()
    for index in range(10):
        timing.request(first + index, offset=(5 * index) % 8)
    for pair in range(10):
        timing.request(first + 200 + 20 * pair)
        timing.request(first + 201 + 20 * pair)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 2)
    bench.daq.hold(bench.edge, bench.edge + 8 * 150)
    await bench.run_until_crossing(first + 420)
    await bench.drain()
    await bench.check_registers()

    shipped = sum(link.raw_channels_shipped for link in bench.model.links)
    dropped = sum(link.raw_channels_dropped for link in bench.model.links)
    flagged = sum(1 for header, _ in collector.fragments if header.flags & EV_RAW_DROPPED)
    dut._log.info(f"{shipped} raw channels shipped, {dropped} dropped, {flagged} fragments flag a drop")
    if shipped < config.links * config.channels * 10 or dropped == 0 or flagged == 0:
        bench.error(f"{shipped} raw channels shipped and {dropped} dropped: the hold must fill the raw FIFOs and the paced pairs must ship")
    bench.expect_all_live()
    bench.finish(minimum_fragments=config.links * 30)


def run_corner(testcase: str, seed: int):
    run(
        "test_top_corner_build",
        "sch_tb_top",
        parameters=CORNER.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_extreme_amplitudes_twelve_bits():
    run_corner("extreme_amplitudes_twelve_bits", 313)


def test_full_raw_small_fifos():
    run_corner("full_raw_small_fifos", 317)
