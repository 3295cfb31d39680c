import cocotb

from jtp.model.jtp_model import (
    BANK_BASE,
    BANK_STRIDE,
    REG_ALIGN,
    REG_PROCESSED,
    REG_STATUS,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
)
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp

ORBIT = 40


@cocotb.test()
async def skipped_strobes(dut):
    # ALIGN goes from 4 to 12 across a disable of a few crossings, with a swap armed for the
    # BCID of a crossing that a skipped strobe names, and an ignored and an early strobe among
    # the skipped ones. The swap waits an orbit for the BCID to come again. Accepts name the
    # last crossing processed before the disable, the one after it and the current one.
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
    await bench.set_ctrl(False)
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
    bench.finish(minimum_fragments=9)


def test_realign():
    run_jtp("test_jtp_top_realign", "skipped_strobes", DEFAULT)
