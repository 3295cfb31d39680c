import random

import cocotb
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
