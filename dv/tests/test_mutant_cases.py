import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Timer

from model.rod_model import (
    LINK_BASE,
    REG_COEF_CMD,
    REG_AMP_MIN,
    REG_LINK_SCHED,
    REG_STAGING,
    REG_STICKY,
    REG_SWAP_EVID,
    BuildConfig,
)
from tb.bench import Bench, Scenario
from tb.runner import ROOT, TB_TOP, run
from test_filter_pipe import Case, FilterBench, exact_u, filter_sources, plain_coef, run_cases
from test_output_unit import CONFIGS, SOURCES, Env, fill_credit, make_event, sent_after_first
from test_scheduler_unit import REC_DEPTH, SchedulerBench, build_config, start_clock
from test_top_coef_wait import LOAD_WAIT_BOUND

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
    """A raw-heavy link and three plain links, all backlogged, get one fragment per accept in turn."""
    env = await start_output(dut, 83)
    cfg = env.cfg
    rng = env.rng
    raw_link = 2
    await fill_credit(env, [raw_link], 255, 16000)

    # the raw link is in every accept, each plain link in most of them
    env.tready = lambda cycle: False
    accepts = 150
    expected = {link: [] for link in range(cfg.links)}
    for accept in range(accepts):
        links = [link for link in range(cfg.links) if link == raw_link or rng.random() < 0.7]
        for link in links:
            raw_prob = 1.0 if link == raw_link else 0.0
            env.add(make_event(rng, cfg, link, accept, raw_prob, window=cfg.max_window))
            expected[link].append(accept)
    total = sum(len(queue) for queue in expected.values())

    # TREADY is held low until the buffers hold several accepts, because the first grants go to
    # younger accepts on links missing from the first ones. Every head is then complete at its pick.
    await env.until(lambda: sum(env.commits) >= 32, 2000, "the buffers to fill")
    env.tready = lambda cycle: cycle % 2 == 0
    await env.drain(40 * total * cfg.quantum)

    # one fragment per link and accept, each link in accept order
    for link in range(cfg.links):
        sent = [accept for sent_link, accept in env.sent if sent_link == link]
        assert sent == expected[link], f"link {link} sent accepts {sent[:8]}..., expected {expected[link][:8]}..."

    # oldest accept first, round robin within one accept
    model, seen = sent_after_first(env, expected)
    first_wrong = next((index for index, pair in enumerate(zip(seen, model)) if pair[0] != pair[1]), None)
    assert first_wrong is None, f"fragment {first_wrong + 1} is {seen[first_wrong]}, model {model[first_wrong]}"

    # a plain link never gets a whole accept ahead of the raw link
    lead = 0
    raw_sent = 0
    for link, accept in env.sent:
        if link == raw_link:
            raw_sent += 1
        else:
            lead = max(lead, accept - raw_sent)
    raw_bits = env.shipped_bits[raw_link]
    dut._log.info(
        "%d fragments, %d raw bits, %d order checks with %d compares, largest lead over the raw link %d",
        total,
        raw_bits,
        env.order_checks,
        env.order_compares,
        lead,
    )
    assert raw_bits > accepts * cfg.channels * cfg.max_window * cfg.sample_width // 2, "raw data was dropped"
    assert env.order_compares > 0, "the order check never compared two waiting fragments"
    assert lead <= 0, f"a plain link ran {lead} accepts ahead of the raw link"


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
async def sched_blocked_link_keeps_credit(dut):
    """A link held without record room keeps two rounds of credit, and spends it once room returns."""
    cfg = build_config()
    weights = [2, 1] + [1] * (cfg["links"] - 2)
    heavy, light = 0, 1
    bench = SchedulerBench(dut, 19, weights)

    # one pipeline, so both links can take every free feeder
    bench.window = 5
    for link in bench.links[2:]:
        link.saturated = False
    for feeder in bench.feeders[1:]:
        feeder.disabled = True
    held = REC_DEPTH - cfg["frag_words"] + 1
    bench.links[heavy].used = held
    bench.links[heavy].hold_room = True
    await start_clock(dut)
    bench.drive()
    await bench.reset()

    # set again, because the bench clears the record count at reset
    bench.links[heavy].used = held
    await bench.run(600)
    assert all(link == light for _, link, _ in bench.grants), "a link without record room was granted"
    assert len(bench.grants) > 20, f"only {len(bench.grants)} grants while the heavy link was held"

    # Without record room the heavy link is out of the rounds, and the light link takes every
    # free feeder. The heavy link carried its weight from every round, and once it is back the
    # round stays open until it has spent both rounds.
    bench.links[heavy].hold_room = False
    bench.links[heavy].used = 0
    first = len(bench.grants)
    await bench.run(200)
    after = [link for _, link, _ in bench.grants[first:]]
    assert heavy in after, "the heavy link was not served once its room returned"
    start = after.index(heavy)
    expected = [heavy] * (2 * weights[heavy])
    seen = after[start : start + len(expected)]
    assert seen == expected, f"grants {seen} after the release, expected {expected}"


def test_scheduler_blocked_link_keeps_credit():
    run(
        "test_mutant_cases",
        "sch_scheduler",
        file_list=None,
        extra_sources=[ROOT / "rtl" / "sch_pkg.sv", ROOT / "rtl" / "sch_scheduler.sv"],
        seed=19,
        testcase="sched_blocked_link_keeps_credit",
    )


@cocotb.test()
async def coef_load_answers(dut):
    """A record stored in an idle bank comes back through the staging area."""
    bench = Bench(dut, Scenario(seed=67, crossings=300, window=(5, 5)))
    await bench.start()
    rng = bench.rng
    command = (1 << 4) | (2 << 8) | (3 << 12)

    record = [rng.getrandbits(32) for _ in range(20)]
    for word, value in enumerate(record):
        await bench.write(REG_STAGING + 4 * word, value)
    await bench.write(REG_COEF_CMD, 1 | command)
    for word in range(20):
        await bench.write(REG_STAGING + 4 * word, rng.getrandbits(32))

    # A load holds PREADY low until the record is back, and the bus driver waits for it without
    # a limit, so the load runs as its own task under a cycle watchdog. The driver takes the load
    # at the first edge and the task ends one edge after the access cycle with PREADY high, so the
    # watchdog allows these two edges, the setup cycle and the access cycles at the bound.
    load = cocotb.start_soon(bench.write(REG_COEF_CMD, 2 | command))
    limit = 2 + 1 + LOAD_WAIT_BOUND + 1
    assert await bench.wait_until(lambda: load.done(), limit, "the load to answer"), "the load never answered"

    loaded = [await bench.read(REG_STAGING + 4 * word) for word in range(20)]
    wrong = [word for word in range(20) if loaded[word] != record[word]]
    assert not wrong, f"staging words {wrong} differ from the stored record"
    bench.finish(minimum_fragments=0)


def test_coef_load_answers():
    run(
        "test_mutant_cases",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=67,
        testcase="coef_load_answers",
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
