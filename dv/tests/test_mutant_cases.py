import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Timer

from model.rod_model import (
    LINK_BASE,
    REG_AMP_MIN,
    REG_LINK_SCHED,
    REG_STAGING,
    REG_STICKY,
    REG_SWAP_EVID,
    BuildConfig,
)
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_filter_pipe import Case, FilterBench, exact_u, filter_sources, plain_coef, run_cases
from test_output_unit import CONFIGS, SOURCES, Env, fill_credit, make_event

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)


async def start_output(dut, seed):
    # reset is driven before the first clock edge, whatever state the flops start in
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start())
    env = Env(dut, random.Random(seed))
    env.drive_idle()
    dut.raw_rate_i.value = 0
    dut.raw_burst_i.value = 0
    dut.event_i.value = 0
    dut.result_i.value = 0
    dut.reserve_link_i.value = 0
    cocotb.start_soon(env.loop())
    await env.reset(3)
    await env.cycles(1)
    return env


@cocotb.test()
async def output_shares_with_raw(dut):
    """Two backlogged links, one with raw words, get equal words while both have fragments."""
    env = await start_output(dut, 83)
    cfg = env.cfg
    raw_link, plain_link = 0, 1
    await fill_credit(env, [raw_link], 255, 16000)

    # TREADY at half rate keeps both links backlogged at the arbiter
    env.tready = lambda cycle: cycle % 2 == 0
    fragments = 120
    evid = 0
    for _ in range(fragments):
        for link, raw_prob in ((raw_link, 1.0), (plain_link, 0.0)):
            env.add(make_event(env.rng, cfg, link, evid, raw_prob, window=cfg.max_window))
            evid += 1
    await env.drain(40 * fragments * cfg.quantum)

    sent = {raw_link: 0, plain_link: 0}
    left = {raw_link: fragments, plain_link: fragments}
    spread = 0
    for _, link, last in env.handshakes:
        sent[link] += 1
        left[link] -= int(last)
        if all(left.values()):
            spread = max(spread, abs(sent[raw_link] - sent[plain_link]))
    raw_bits = env.shipped_bits[raw_link]
    dut._log.info("%d and %d words, %d raw bits, largest spread %d words", *sent.values(), raw_bits, spread)
    assert raw_bits > fragments * cfg.channels * cfg.max_window * cfg.sample_width // 2, "raw data was dropped"
    assert spread <= 2 * cfg.quantum, f"word spread {spread} over two quanta of {cfg.quantum}"


def test_output_shares_with_raw():
    run(
        "test_mutant_cases",
        "sch_output_tb",
        parameters=CONFIGS["small"],
        file_list=None,
        extra_sources=SOURCES,
        seed=9,
        testcase="output_shares_with_raw",
    )


@cocotb.test()
async def sticky_kept_by_other_writes(dut):
    """Writes elsewhere and refused writes leave the sticky bits set."""
    bench = Bench(dut, Scenario(seed=61, crossings=600, window=(5, 5)))
    await bench.start()
    bench.timing.start(12)

    # a short strobe interval sets the timing error
    bench.timing.irregular(bench.timing.crossing + 3, period=6)
    await bench.run_until_crossing(bench.timing.crossing + 6)
    await bench.read(REG_STICKY)

    # data bits 2:0 set, on other registers
    for address in (REG_AMP_MIN, REG_SWAP_EVID, REG_STAGING, LINK_BASE + REG_LINK_SCHED):
        await bench.write(address, 0x7)
        await bench.read(REG_STICKY)

    # a write refused for its strobes clears nothing, and the bus then idles on the address
    await bench.write(REG_STICKY, 0x7, strobe=0x3, expect_error=True)
    await bench.wait_edges(16)
    await bench.read(REG_STICKY)
    bench.finish(minimum_fragments=0)


def test_sticky_kept_by_other_writes():
    run(
        "test_mutant_cases",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=61,
        testcase="sticky_kept_by_other_writes",
    )


def reciprocal_cases(rng: np.random.Generator, count: int, sample_width: int, window: int) -> list[Case]:
    full_scale = (1 << sample_width) - 1
    phase_terms = window - 3
    cases = []
    for index in range(count):
        # u in reciprocal segment 30 or 31, at any mantissa
        segment = 30 + index % 2
        exponent = int(rng.integers(23, 25))
        mantissa = (1 << 23) | (segment << 17) | int(rng.integers(0, 1 << 17))
        u = mantissa << (exponent - 23)
        a, samples = exact_u(u, full_scale)
        samples[0] = int(rng.integers(1, 200))

        # v of 3 to 7 times u, so that one LSB of r1 moves t by about one LSB
        ratio = float(rng.uniform(3.0, 7.0)) * float(rng.choice([-1.0, 1.0]))
        phase_samples = [int(value) for value in rng.integers(full_scale - 63, full_scale, phase_terms)]
        weights = [round(ratio * u / phase_terms / sample) for sample in phase_samples]
        b = [0, 0, 0] + [int(np.clip(weight, -32768, 32767)) for weight in weights]
        v = sum(weight * sample for weight, sample in zip(b[3:], phase_samples))

        # a strong quadratic correction and a calib that puts E near full scale without clamping it
        k1 = int(rng.integers(-32768, 32768))
        k2 = int(rng.integers(8192, 32768))
        t = (v << 20) // u
        factor = (1 << 30) + ((k1 * t) >> 6) + ((k2 * ((t * t) >> 16)) >> 10)
        target = float(rng.uniform(0.6, 0.97)) * (1 << 19)
        calib = int(np.clip(target * (1 << 52) / (u * factor), 1, 65535))

        coef = plain_coef(a=a, b=b, k1=k1, k2=k2, calib=calib, threshold=int(rng.integers(-2000, 2000)))
        cases.append(Case(coef, samples + phase_samples, window))
    return cases


@cocotb.test()
async def filter_reciprocal_segments(dut):
    """Channels whose u falls in reciprocal segments 30 and 31, with a large phase."""
    rng = np.random.default_rng(31)
    bench = FilterBench(dut, random.Random(31))
    await bench.start()

    # send many channels, because a one-LSB error in r1 moves E by 0.2 LSB at most
    cases = reciprocal_cases(rng, 1536, bench.sample_width, bench.max_window)
    latency = await run_cases(bench, cases, rng)
    dut._log.info("%d channels, latency %d cycles", len(cases), latency)


def test_filter_reciprocal_segments():
    run(
        "test_mutant_cases",
        "sch_filter_tb",
        parameters={"SAMPLE_W": 10, "MAX_WINDOW": 9},
        file_list=None,
        extra_sources=filter_sources(),
        seed=31,
        testcase="filter_reciprocal_segments",
    )
