import cocotb

from jtp.model.jtp_model import (
    BANK_BASE,
    BANK_STRIDE,
    CTRL_ENABLE,
    LINK_CTRL,
    REG_ALIGN,
    REG_CTRL,
    REG_INVALID,
    REG_PROCESSED,
    REG_STATUS,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
)
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp
from tb.apb_driver import ApbTransfer

ORBIT = 40


@cocotb.test()
async def skipped_strobes(dut):
    # ALIGN goes from 4 to 12 across a disable of a few crossings, in which link 5 is disabled
    # and a swap is armed for the BCID of a crossing that a skipped strobe names, with an ignored
    # and an early strobe among the skipped ones. The swap waits an orbit for the BCID to come
    # again. Accepts after the enable name the last crossing processed before the disable, the
    # one after it and the current one.
    bench = JtpBench(dut, Scenario(seed=331, orbit=ORBIT, first_bcid=10, delays=[1] * 16, ready_probability=0.8))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    await bench.run_until_crossing(timing.crossing + 12)

    idle = 1 - model.active_bank
    await bench.wait_bank_writable(idle)
    await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x04, 77)
    await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x00, 9)

    # accepts for crossings processed before the disable, held behind a stopped output until
    # the strobes that start nothing are past, so their fragments read the record ring after them
    released = bench.cycle + 8 * 26
    bench.sink.hold(bench.cycle, released)
    held = bench.plan_from(1)
    for index in range(5):
        timing.request(held + index, held + index - 6, force=True)
    await bench.run_until_crossing(held + 5)

    await bench.set_ctrl(False)
    await bench.write(bench.link_address(5, LINK_CTRL), 0x4 | bench.delays[5] << 8)
    offset = timing.crossing - model.crossing
    last = model.last_started
    processing = [record for record in model.records + model.in_flight if record.crossing == last][-1]
    await bench.write(REG_SWAP_BCID, (processing.bcid - 1) % ORBIT)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.write(REG_ALIGN, 12)
    await bench.set_ctrl(True)
    enabled = timing.crossing
    enable_cycle = bench.cycle
    timing.double(enabled + 1)
    timing.irregular(enabled + 2, period=5)
    timing.request(enabled + 2, last + offset, force=True)
    timing.request(enabled + 3, last + 1 + offset, force=True)
    timing.request(enabled + 4, enabled + 4, force=True)

    # the arm holds and nothing is counted while the strobes start nothing
    await bench.run_until_crossing(enabled + 1)
    await bench.read(REG_SWAP_CTRL)
    await bench.read(REG_STATUS)
    await bench.read(REG_PROCESSED)
    await bench.run_until_crossing(enabled + 4)
    await bench.read(REG_PROCESSED)
    await bench.read(REG_SWAP_CTRL)
    await bench.run_until_crossing(enabled + ORBIT + 16)
    await bench.read(REG_SWAP_CTRL)

    # the fifth held fragment cannot fit beside four others, so it is taken after the release
    resumed = [record.start for record in model.records if record.crossing == (last + 1) % (1 << 16)]
    if not resumed or resumed[0] >= released or model.entries[4].outcome != "full":
        bench.error(f"first start after the enable at {resumed}, output released at {released}, held outcomes {[entry.outcome for entry in model.entries[:5]]}")

    swapped = [record for record in model.records if record.bank == idle and record.start > enable_cycle]
    dut._log.info(f"ALIGN 12: {model.skipped} strobes started nothing")
    if model.skipped < 4:
        bench.error(f"{model.skipped} strobes started nothing, the case needs at least 4")
    if not swapped or swapped[0].crossing != (last - 1 + ORBIT) % (1 << 16):
        first = swapped[0].crossing if swapped else None
        bench.error(f"the swap took crossing {first}, the case expects {last - 1 + ORBIT} an orbit after the skipped one")

    # raised by three across a disable of at most two crossings, lowered, and raised by thirteen
    # across a disable longer than the raise, which skips nothing
    for align, wait, skips in ((15, 0, True), (2, 0, False), (15, 20, False)):
        skipped = model.skipped
        await bench.set_ctrl(False)
        if wait:
            await bench.run_until_crossing(timing.crossing + wait)
        await bench.write(REG_ALIGN, align)
        await bench.set_ctrl(True)
        here = timing.crossing
        timing.request(here + 2, here - 6, force=True)
        timing.request(here + 3, here - 17, force=True)
        await bench.run_until_crossing(here + 24)
        if (model.skipped > skipped) != skips:
            bench.error(f"ALIGN {align} after a wait of {wait} crossings: {model.skipped - skipped} strobes started nothing")
        dut._log.info(f"ALIGN {align}: {model.skipped - skipped} strobes started nothing")

    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=14)


async def reset_and_enable(bench: JtpBench):
    # reset in the cycle after a strobe, with the enable written in the first cycle after it
    timing = bench.timing
    strobe = timing.strobe_cycle
    await bench.wait_until(lambda: timing.strobe_cycle != strobe, 16, "a strobe")
    bench.timing.requests = {}
    bench.reset_hooks = [lambda cycle: bench.apb.queue.append(ApbTransfer(True, REG_CTRL, CTRL_ENABLE))]
    bench.assert_reset(2)
    await bench.wait_cycles(3)
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    await bench.wait_until(lambda: bench.model.enable, 64, "the enable")
    await bench.configure_links()
    here = timing.crossing
    for offset in range(1, 12, 2):
        timing.request(here + offset + 1, here + offset - 2, force=True)
    await bench.run_until_crossing(here + 16)
    await bench.read(REG_PROCESSED)
    await bench.read(REG_INVALID)


@cocotb.test()
async def resets_near_starts(dut):
    # Resets that leave the latest start at or just before the crossing the next strobes would
    # name: right after a start at A = 1, and among strobes that start nothing after ALIGN is
    # raised from 4 to 12. Reset forgets the latest start, so the first strobes after each reset
    # start processing under the reset value of A, the first four of them invalid.
    bench = JtpBench(dut, Scenario(seed=333, align=1, delays=[0] * 16, ready_probability=0.9))
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    await bench.run_until_crossing(timing.crossing + 10)
    await reset_and_enable(bench)
    first = [record for record in model.records if record.start > model.reset_cycle][:1]
    if not first or first[0].valid:
        bench.error("no invalid record started right after the reset at A = 1")

    await bench.set_ctrl(False)
    await bench.write(REG_ALIGN, 12)
    await bench.set_ctrl(True)
    skipped = model.skipped
    await bench.run_until_crossing(timing.crossing + 2)
    if model.skipped == skipped:
        bench.error("no strobe started nothing before the second reset")
    await reset_and_enable(bench)
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=8)


@cocotb.test()
async def disable_among_skipped(dut):
    # Accepts for crossings processed before a disable wait behind a stopped output. ALIGN goes
    # from 4 to 12, and the block is disabled again among the strobes that start nothing. Their
    # crossings' processing has started, so they keep their records, while an accept queued
    # after the enable expires at the second disable.
    bench = JtpBench(dut, Scenario(seed=335, delays=[1] * 16, ready_probability=0.9))
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    await bench.run_until_crossing(timing.crossing + 12)
    released = bench.cycle + 8 * 24
    bench.sink.hold(bench.cycle, released)
    held = bench.plan_from(1)
    for index in range(5):
        timing.request(held + index, held + index - 6, force=True)
    await bench.run_until_crossing(held + 5)

    await bench.set_ctrl(False)
    await bench.write(REG_ALIGN, 12)
    await bench.set_ctrl(True)
    enabled = timing.crossing
    timing.request(enabled + 1, enabled + 1, force=True)
    await bench.run_until_crossing(enabled + 2)
    if model.first_processed is not None or model.skipped == 0:
        bench.error(f"the second disable came after the first start ({model.skipped} strobes started nothing)")
    await bench.set_ctrl(False)
    await bench.run_until_crossing(timing.crossing + 1)
    await bench.set_ctrl(True)
    await bench.run_until_crossing(timing.crossing + 30)
    await bench.drain()
    await bench.check_counters()
    outcomes = [entry.outcome for entry in model.entries]
    dut._log.info(f"outcomes {outcomes}")
    if outcomes != ["full"] * 5 + ["expired"]:
        bench.error(f"outcomes {outcomes}, the case expects five whole fragments and one expired")
    bench.finish(minimum_fragments=6)


def test_realign():
    run_jtp("test_jtp_top_realign", "skipped_strobes", DEFAULT)


def test_realign_resets():
    run_jtp("test_jtp_top_realign", "resets_near_starts", DEFAULT)


def test_realign_second_disable():
    run_jtp("test_jtp_top_realign", "disable_among_skipped", DEFAULT)
