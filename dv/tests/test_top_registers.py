import cocotb

from model.rod_model import (
    LINK_BASE,
    REG_BANK_WINDOW,
    REG_COEF_CMD,
    REG_CTRL,
    REG_STAGING,
    REG_STICKY,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    REG_TIMING_ERRORS,
    BuildConfig,
)
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

GLOBAL_RW = [0x00C, 0x010, 0x014, 0x018]
LINK_RW = [0x04, 0x08, 0x0C, 0x10]
UNMAPPED = [0x034, 0x03C, 0x048, 0x054, 0x07C, 0x0D0, 0x0FC, 0x110, 0x200, 0x3FC, 0x41C, 0x430, 0x43C, 0x500, 0x800, 0xFFC]
READ_ONLY = [0x000, 0x004, 0x020, 0x028, 0x02C, 0x030, 0x100, 0x104, 0x108, 0x10C, 0x414, 0x418, 0x420, 0x424, 0x428, 0x42C]


@cocotb.test()
async def register_map(dut):
    # reset values, field masks, refused transfers and the coefficient staging round trip
    bench = Bench(dut, Scenario(seed=53, crossings=600, window=(5, 5)))
    await bench.start()
    bench.timing.start(12)
    rng = bench.rng
    config = bench.config

    # reset values, with the first transfer held in reset
    await bench.check_registers()
    for word in range(20):
        await bench.read(REG_STAGING + 4 * word)

    # unmapped addresses and read-only registers
    for address in UNMAPPED:
        await bench.read(address)
        await bench.write(address, rng.getrandbits(32), expect_error=True)
    for address in READ_ONLY:
        await bench.write(address, rng.getrandbits(32), expect_error=True)

    # field masks, byte address bits 1:0 and partial strobes
    # the orbit stays above every BCID that the strobes carry
    for address in GLOBAL_RW:
        value = rng.getrandbits(32)
        if address == 0x00C:
            value = (value & ~0xFFF) | rng.randrange(3564, 4096)
        await bench.write(address, value)
        await bench.read(address | rng.randrange(4))
        await bench.write(address, rng.getrandbits(32), strobe=rng.choice([0x1, 0x3, 0x7, 0xE]), expect_error=True)
        await bench.read(address)

    # an orbit or busy level left at a random value would upset the strobes and busy below
    await bench.write(0x00C, 3564)
    await bench.write(0x014, 0x0C0A)
    for link in range(config.links):
        for offset in LINK_RW:
            await bench.write(bench.link_address(link, offset), rng.getrandbits(32))
            await bench.read(bench.link_address(link, offset))
        await bench.write(bench.link_address(link, 0x00), rng.getrandbits(32) & ~0x3)
        await bench.read(bench.link_address(link, 0x00))

    # window lengths outside 5 to M are refused
    for window in (0, 4, config.max_window + 1, 15):
        await bench.write(REG_BANK_WINDOW[0], window | (0xFD << 8), expect_error=True)
    await bench.write(REG_BANK_WINDOW[1], 5 | (0x80 << 8))
    await bench.read(REG_BANK_WINDOW[1])

    # malformed coefficient commands
    for command in (0, 3, 1 | (config.links << 8), 2 | (config.channels << 12), 3 | (1 << 4)):
        await bench.write(REG_COEF_CMD, command, expect_error=True)
    await bench.read(REG_COEF_CMD)

    # store a record, overwrite the staging area, and load it back
    record = [rng.getrandbits(32) for _ in range(20)]
    for word, value in enumerate(record):
        await bench.write(REG_STAGING + 4 * word, value)
    await bench.write(REG_COEF_CMD, 1 | (1 << 4) | (2 << 8) | (3 << 12))
    for word in range(20):
        await bench.write(REG_STAGING + 4 * word, rng.getrandbits(32))
    await bench.write(REG_COEF_CMD, 2 | (1 << 4) | (2 << 8) | (3 << 12))
    for word in range(20):
        await bench.read(REG_STAGING + 4 * word)
    await bench.read(REG_COEF_CMD)

    # the arm can only be set, and it closes the bank that it points to
    await bench.write(REG_SWAP_EVID, 0x123456)
    await bench.write(REG_SWAP_CTRL, 0)
    await bench.read(REG_SWAP_CTRL)
    await bench.write(REG_CTRL, 1)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.write(REG_SWAP_CTRL, 0)
    await bench.read(REG_SWAP_CTRL)
    await bench.write(REG_COEF_CMD, 1 | (1 << 4), expect_error=True)
    await bench.write(REG_COEF_CMD, 1, expect_error=True)
    await bench.write(REG_BANK_WINDOW[1], 5 | (0xFE << 8), expect_error=True)

    # a short strobe interval sets the sticky timing error, cleared by writing one
    bench.timing.irregular(bench.timing.crossing + 3, period=6)
    await bench.run_until_crossing(bench.timing.crossing + 6)
    await bench.read(REG_STICKY)
    await bench.read(REG_TIMING_ERRORS)
    await bench.write(REG_STICKY, 0x6)
    await bench.read(REG_STICKY)
    await bench.write(REG_STICKY, 0x1)
    await bench.read(REG_STICKY)
    await bench.write(REG_CTRL, 0x3)
    await bench.read(REG_TIMING_ERRORS)
    await bench.read(REG_CTRL)

    # a delay change is refused on an active link and allowed with the enable
    await bench.write(bench.link_address(1, 0x00), 0x4)
    await bench.write(bench.link_address(1, 0x00), 0x305)
    await bench.write(bench.link_address(1, 0x00), 0x205, expect_error=True)
    await bench.write(bench.link_address(1, 0x00), 0x307)
    await bench.write(bench.link_address(1, 0x00), 0x205)
    await bench.read(LINK_BASE + 0x40 + 0x14)
    await bench.check_registers()
    bench.finish(minimum_fragments=0)


def test_register_map():
    run(
        "test_top_registers",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=53,
        testcase="register_map",
    )
