import cocotb
import pytest

from jtp.model.jtp_model import (
    BANK_BASE,
    BANK_OFFSETS,
    BANK_STRIDE,
    CTRL_CLEAR,
    CTRL_ENABLE,
    LINK_CTRL,
    LINK_HEALTH,
    LINK_STUCK,
    REG_ALIGN,
    REG_BUSY_LEVEL,
    REG_CTRL,
    REG_ORBIT,
    REG_STICKY,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
    TABLE_BASE,
    TABLE_STRIDE,
)
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp

RW_GLOBAL = [REG_CTRL, REG_ORBIT, REG_ALIGN, REG_BUSY_LEVEL, REG_SWAP_BCID]


async def out_of_reset(bench: JtpBench):
    await bench.start()
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")


async def read_all(bench: JtpBench):
    for address in range(0, 0x1000, 4):
        await bench.read(address)


@cocotb.test()
async def reset_values(dut):
    # every word of the map once: values, read-only and unmapped answers
    bench = JtpBench(dut, Scenario(seed=3))
    await out_of_reset(bench)
    await read_all(bench)
    bench.finish()


@cocotb.test()
async def read_write(dut):
    bench = JtpBench(dut, Scenario(seed=5))
    config = bench.config
    rng = bench.rng
    await out_of_reset(bench)

    # reserved bits read as zero and fields hold what was written
    for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5):
        for address in RW_GLOBAL:
            data = pattern & ~CTRL_ENABLE if address == REG_CTRL else pattern
            await bench.write(address, data)
            await bench.read(address)
        for link in range(config.links):
            for offset in (LINK_HEALTH, LINK_STUCK):
                await bench.write(bench.link_address(link, offset), pattern)
                await bench.read(bench.link_address(link, offset))
            await bench.write(bench.link_address(link, LINK_CTRL), pattern & ~0x701)
            await bench.read(bench.link_address(link, LINK_CTRL))
        for offset in BANK_OFFSETS:
            await bench.write(BANK_BASE + BANK_STRIDE + offset, pattern)
            await bench.write(BANK_BASE + offset, pattern)
        for offset in range(0, 0x30 * config.links, 4):
            if rng.random() < 0.25:
                await bench.write(TABLE_BASE + TABLE_STRIDE + offset, pattern)
                await bench.write(TABLE_BASE + offset, pattern)
    await bench.write(REG_ALIGN, 4)
    await read_all(bench)

    # writes with a partial PSTRB, to read-only words and to unmapped words
    for strobe in (0x0, 0x1, 0x7, 0xE):
        await bench.write(REG_ORBIT, 100, strobe)
        await bench.write(BANK_BASE + BANK_STRIDE, 7, strobe)
    for address in (0x000, 0x004, 0x020, 0x028, 0x100, 0x11C, 0x12C, 0x0FC, 0x300, 0x3FC, 0x40C, 0x410, 0x420, 0x414, 0xB00, 0xFFC):
        await bench.write(address, 0xFFFFFFFF)
    await bench.write(REG_ORBIT, 15)
    await bench.write(REG_ORBIT, 16)
    await bench.write(REG_ORBIT, 3564)

    # SWAP_CTRL with bit 0 clear does nothing, and the arm blocks both banks
    await bench.write(REG_SWAP_CTRL, 0)
    await bench.read(REG_SWAP_CTRL)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.read(REG_SWAP_CTRL)
    await bench.read(0x020)
    await bench.write(BANK_BASE + BANK_STRIDE, 9)
    await bench.write(TABLE_BASE + TABLE_STRIDE, 9)
    await bench.write(REG_SWAP_CTRL, 0)
    await bench.read(REG_SWAP_CTRL)
    await read_all(bench)
    bench.finish()


@cocotb.test()
async def refusals(dut):
    scenario = Scenario(seed=7, delays=[link % 4 for link in range(16)])
    bench = JtpBench(dut, scenario)
    config = bench.config
    await bench.start()
    bench.timing.start(12)
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")

    # alignment against the delays of enabled links
    await bench.write(bench.link_address(3, LINK_CTRL), 0x5 | 3 << 8)
    await bench.write(REG_ALIGN, 3)
    await bench.write(REG_ALIGN, 0)
    await bench.write(REG_ALIGN, 4)
    await bench.write(bench.link_address(2, LINK_CTRL), 0x5 | 4 << 8)
    await bench.write(bench.link_address(2, LINK_CTRL), 0x4 | 4 << 8)
    await bench.write(REG_ALIGN, 5)
    await bench.write(bench.link_address(2, LINK_CTRL), 0x5 | 4 << 8)
    await bench.write(REG_ALIGN, 4)
    await bench.write(REG_ALIGN, 5)

    # the delay of an active link, and of a force-quarantined one
    await bench.write(REG_CTRL, CTRL_ENABLE)
    await bench.write(REG_ALIGN, 6)
    await bench.write(bench.link_address(3, LINK_CTRL), 0x5 | 1 << 8)
    await bench.write(bench.link_address(3, LINK_CTRL), 0x4 | 1 << 8)
    await bench.write(bench.link_address(3, LINK_CTRL), 0x7 | 3 << 8)
    await bench.write(bench.link_address(3, LINK_CTRL), 0x7 | 1 << 8)
    await bench.read(bench.link_address(3, LINK_CTRL))
    await bench.write(bench.link_address(3, LINK_CTRL), 0x5 | 1 << 8)
    await bench.read(bench.link_address(3, 0x0C))

    # the bank in use, both banks while armed, and the drain after a swap
    for round in range(4):
        active = bench.model.active_bank
        idle = 1 - active
        await bench.write(BANK_BASE + BANK_STRIDE * active + 0x04, 100 + round)
        await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x04, 200 + round)
        await bench.write(REG_SWAP_BCID, bench.upcoming_bcid(6))
        await bench.write(REG_SWAP_CTRL, 1)
        await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x04, 300 + round)
        await bench.write(TABLE_BASE + TABLE_STRIDE * idle + 0x30, 0x10005)
        await bench.wait_until(lambda: bench.model.active_bank != active, 400, "the swap")
        await bench.wait_cycles(18 + round)
        for step in range(8):
            await bench.write(BANK_BASE + BANK_STRIDE * active + 0x20, 0x1000 + step)
            await bench.read(0x020)
        await bench.read(BANK_BASE + BANK_STRIDE * active + 0x20)

    # the sticky bits, their clear and the counter clear
    bench.timing.irregular(bench.timing.crossing + 2, period=6)
    await bench.wait_cycles(64)
    await bench.read(REG_STICKY)
    await bench.write(REG_STICKY, 0x7)
    await bench.read(REG_STICKY)
    await bench.read(0x124)
    await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR)
    await bench.read(REG_CTRL)
    await bench.wait_cycles(16)
    bench.timing.stop()
    await bench.wait_cycles(64)
    await read_all(bench)
    bench.finish()


@pytest.mark.parametrize("testcase", ["reset_values", "read_write", "refusals"])
def test_registers(testcase):
    run_jtp("test_jtp_top_registers", testcase, DEFAULT)


@pytest.mark.parametrize("testcase", ["reset_values", "read_write"])
def test_registers_8_links(testcase):
    run_jtp("test_jtp_top_registers", testcase, LINKS_8)
