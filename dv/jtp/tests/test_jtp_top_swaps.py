import cocotb
import pytest

from jtp.model.jtp_model import (
    BANK_BASE,
    BANK_STRIDE,
    CTRL_ENABLE,
    CTRL_TOWERS,
    REG_CTRL,
    REG_STATUS,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
)
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp

ORBIT = 24


async def arm(bench: JtpBench, crossing: int, seed: int):
    # new seeds in the idle bank and a swap armed for the crossing whose processing the strobe of
    # driver crossing index crossing starts
    model = bench.model
    idle = 1 - model.active_bank
    await bench.wait_bank_writable(idle)
    await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x04, seed)
    await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x00, 1 + seed % 30)
    await bench.write(REG_SWAP_BCID, (bench.timing.bcid_of(crossing) - model.align) % bench.timing.orbit)
    await bench.write(REG_SWAP_CTRL, 1)


async def check_arm(bench: JtpBench):
    await bench.read(REG_SWAP_CTRL)
    await bench.read(REG_STATUS)


@cocotb.test()
async def swaps_at_odd_strobes(dut):
    # swaps armed while the enable is clear, at a crossing that the next strobe cuts, at an early
    # strobe, and next to an ignored strobe; accepts read the records of the swapped crossings
    bench = JtpBench(dut, Scenario(seed=241, orbit=ORBIT, first_bcid=10, ready_probability=0.9, towers=True))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    align = model.align

    # armed while disabled: no strobe starts processing, so the swap waits for the BCID after
    # the enable
    await bench.write(REG_CTRL, CTRL_TOWERS)
    crossing = timing.crossing + 4
    await arm(bench, crossing, 101)
    await bench.run_until_crossing(crossing + 2)
    await check_arm(bench)
    await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    target = crossing + ORBIT
    timing.request(target + 1, target - align, offset=2)
    await bench.run_until_crossing(target + 2)
    await check_arm(bench)

    # the swapped crossing is cut by an early strobe, or its own strobe comes early, or an
    # ignored strobe follows its strobe
    for round, (period, early_before, double) in enumerate([(5, False, False), (8, True, False), (8, False, True), (3, True, True)]):
        await bench.wait_until(lambda: not model.armed, 8 * 2 * ORBIT, "the swap")
        crossing = timing.crossing + 6
        await arm(bench, crossing, 200 + round)
        timing.irregular(crossing, period=period)
        if early_before:
            timing.irregular(crossing - 1, period=4)
        if double:
            timing.double(crossing)
        timing.request(crossing + 1, crossing - align, offset=1)
        timing.request(crossing + 2, crossing - align - 1, offset=4)
        await bench.run_until_crossing(crossing + 3)
        await check_arm(bench)
    await bench.run_until_crossing(timing.crossing + 10)
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=9)


@cocotb.test()
async def swap_in_first_crossings(dut):
    # a swap armed before the first strobe after reset for a crossing processed at the third
    # strobe, one of the first A, whose record is invalid but carries the new bank
    bench = JtpBench(dut, Scenario(seed=243, orbit=ORBIT, first_bcid=5, towers=True))
    await bench.start()
    timing = bench.timing
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    await bench.configure_links()
    await arm(bench, 2, 300)
    await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    await check_arm(bench)
    timing.start(bench.cycle + 4)
    # accepts for the crossings processed at the second to the eighth strobe
    for crossing in range(1, 8):
        timing.request(crossing, crossing - 3, offset=3, force=True)
    await bench.run_until_crossing(12)
    await check_arm(bench)
    await bench.drain()
    await bench.check_counters()
    swapped = [record for record in bench.model.records if record.bank == 1]
    if not swapped or swapped[0].valid:
        bench.error(f"the swap did not land on an invalid crossing: {[(record.crossing, record.valid, record.bank) for record in bench.model.records]}")
    bench.finish(minimum_fragments=7)


@cocotb.test()
async def drain_after_swap(dut):
    # writes to the bank swapped away from, completing from 29 to 34 cycles after the strobe of
    # the swap: refused before cycle s + 32 and taken from it on
    bench = JtpBench(dut, Scenario(seed=245, orbit=ORBIT, first_bcid=3, ready_probability=0.9))
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    taken = {}
    for round, delay in enumerate(range(29, 35)):
        await bench.wait_until(lambda: not model.armed, 8 * 2 * ORBIT, "the swap")
        old = model.active_bank
        await arm(bench, timing.crossing + 3, 400 + round)
        await bench.wait_until(lambda: model.active_bank != old, 8 * 8, "the swap")
        swap = model.swap_cycle
        transfer = await bench.transfer_at(swap + delay, True, BANK_BASE + BANK_STRIDE * old + 0x20, 0x100 + round)
        taken[transfer.edge - swap] = not transfer.error
        await bench.read(BANK_BASE + BANK_STRIDE * old + 0x20)
        await bench.read(REG_STATUS)
    bench.dut._log.info(f"bank writes taken by cycle after the swap {taken}")
    if not {31, 32} <= set(taken):
        bench.error(f"the writes missed the end of the drain: {taken}")
    bench.finish()


@pytest.mark.parametrize("testcase", ["swaps_at_odd_strobes", "swap_in_first_crossings", "drain_after_swap"])
def test_swaps(testcase):
    run_jtp("test_jtp_top_swaps", testcase, DEFAULT)
