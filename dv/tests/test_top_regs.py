import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model.rod_model import (
    LINK_BASE,
    LINK_STRIDE,
    REG_ACCEPTS,
    REG_BANK_WINDOW,
    REG_COEF_CMD,
    REG_CTRL,
    REG_ID,
    REG_LINK_CLEAN,
    REG_LINK_CTRL,
    REG_LINK_STATUS,
    REG_ORBIT,
    REG_STAGING,
    REG_STATUS,
    REG_STICKY,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    REG_TIMING_ERRORS,
    XING_MOD,
    BuildConfig,
    Header,
    staging_from_coef,
)
from tb.apb_driver import ApbTransfer
from tb.bench import Bench, Scenario, random_coef
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

FULL = 0xFFFFFFFF
STORE = 1
LOAD = 2


def global_registers(config: BuildConfig) -> list:
    """Reset values and access of the global registers: (address, name, access, reset, pattern)."""
    build = config.links | (config.channels << 8) | (config.max_window << 12) | (config.sample_width << 16) | (config.pipelines << 20)
    window = 0xFD00 | min(7, config.max_window)
    registers = [
        (0x000, "ID", "ro", 0x53434844, None),
        (0x004, "BUILD", "ro", build, None),
        (0x008, "CTRL", "rw", 0, None),
        (0x00C, "ORBIT", "rw", 3564, 0xA5C),
        (0x010, "AMP_MIN", "rw", 8, 0xC3A5),
        (0x014, "BUSY_LEVEL", "rw", 0x0C0A, 0x1503),
        (0x018, "SWAP_EVID", "rw", 0, 0xA5C3E1),
        (0x01C, "SWAP_CTRL", "rw", 0, None),
        (0x020, "STATUS", "ro", 0x1C, None),
        (0x024, "STICKY", "w1c", 0, None),
        (0x028, "LIVE", "ro", 0, None),
        (0x02C, "LINK_BUSY", "ro", 0, None),
        (0x030, "BANK_COUNT", "ro", 0, None),
        (0x040, "BANK0_WINDOW", "rw", window, 0xFE05),
        (0x044, "BANK1_WINDOW", "rw", window, 0x0100 | config.max_window),
        (0x050, "COEF_CMD", "rw", 0, None),
        (0x100, "ACCEPTS", "ro", 0, None),
        (0x104, "ACCEPTS_LOST", "ro", 0, None),
        (0x108, "EVID_MISMATCH", "ro", 0, None),
        (0x10C, "TIMING_ERRORS", "ro", 0, None),
    ]
    for word in range(20):
        registers.append((REG_STAGING + 4 * word, f"STAGING{word}", "rw", 0, (0x9E3779B9 * (word + 1)) & FULL))
    return registers


LINK_REGISTERS = [
    (0x00, "LINK_CTRL", "rw", 0x4, 0x0A06),
    (0x04, "LINK_HEALTH", "rw", 0x01000010, 0x00C80033),
    (0x08, "LINK_STUCK", "rw", 0x01000040, 0x1234ABCD),
    (0x0C, "LINK_SCHED", "rw", 1, 0x7),
    (0x10, "LINK_RAW", "rw", 0x08000004, 0x045600A7),
    (0x14, "LINK_STATUS", "ro", 0, None),
    (0x18, "LINK_CLEAN", "ro", 0, None),
    (0x20, "EVENTS", "ro", 0, None),
    (0x24, "ERRORS", "ro", 0, None),
    (0x28, "BUSY_XINGS", "ro", 0, None),
    (0x2C, "RAW_DROPPED", "ro", 0, None),
]

GLOBAL_HOLES = [0x034, 0x038, 0x03C, 0x048, 0x04C, 0x054, 0x07C, 0x0D0, 0x0FC, 0x110, 0x200, 0x3FC]
LINK_HOLES = [0x1C, 0x30, 0x34, 0x38, 0x3C]


def link_register(link: int, offset: int) -> int:
    return LINK_BASE + LINK_STRIDE * link + offset


def all_registers(config: BuildConfig) -> list:
    registers = list(global_registers(config))
    for link in range(config.links):
        for offset, name, access, reset, pattern in LINK_REGISTERS:
            registers.append((link_register(link, offset), f"{name}[{link}]", access, reset, pattern))
    return registers


def coef_command(command: int, bank: int, link: int, channel: int) -> int:
    return command | (bank << 4) | (link << 8) | (channel << 12)

# bank idle follows a change of the enable or the arm within four cycles
IDLE_LAG = 4


async def settle(bench: Bench):
    """Wait for the next falling edge and for the testbench's work at it."""
    await FallingEdge(bench.dut.clk_i)
    await Timer(1, unit="ns")


async def expect_read(bench: Bench, address: int, expected: int, what: str, mask: int = FULL) -> int:
    value, error = await bench.apb.read(address)
    if error:
        bench.error(f"{what}: read of 0x{address:03x} answered PSLVERR")
    elif (value ^ expected) & mask:
        bench.error(f"{what}: read 0x{value:08x} from 0x{address:03x}, the specification gives 0x{expected & mask:08x}")
    return value


async def expect_write(bench: Bench, address: int, data: int, refused: bool, what: str, strobe: int = 0xF):
    error = await bench.write(address, data, strobe=strobe, expect_error=None)
    if error != refused:
        bench.error(f"{what}: write 0x{data:08x} to 0x{address:03x} with PSTRB 0x{strobe:x} answered PSLVERR={int(error)}")


async def expect_staging(bench: Bench, words: list, what: str):
    for index, word in enumerate(words):
        await expect_read(bench, REG_STAGING + 4 * index, word, f"{what}, staging word {index}")


async def store(bench: Bench, bank: int, link: int, channel: int, words: list, refused: bool, what: str):
    for index, word in enumerate(words):
        await bench.write(REG_STAGING + 4 * index, word)
    await expect_write(bench, REG_COEF_CMD, coef_command(STORE, bank, link, channel), refused, what)


async def load_and_compare(bench: Bench, bank: int, link: int, channel: int, words: list, what: str):
    await expect_write(bench, REG_COEF_CMD, coef_command(LOAD, bank, link, channel), False, what)
    await expect_staging(bench, words, what)


def record_words(bench: Bench) -> list:
    return staging_from_coef(random_coef(bench.rng, bench.config))


def reset_edges_for(bench: Bench, first_cycle_strobe: bool) -> int:
    """Reset length so that the first cycle after reset carries a strobe, when asked."""
    edges = 4
    if first_cycle_strobe and bench.timing.running:
        while (bench.edge + edges + 3 - bench.timing.next_strobe) % 8:
            edges += 1
    return edges


# reset values and access types
async def check_reset_values(bench: Bench):
    for address, name, _, reset, _ in all_registers(bench.config):
        await expect_read(bench, address, reset, f"{name} after reset")


async def check_access(bench: Bench):
    config = bench.config
    registers = all_registers(config)

    # read-write fields hold what is written
    for address, name, access, reset, pattern in registers:
        if access != "rw" or pattern is None:
            continue
        await expect_write(bench, address, pattern, False, name)
        await expect_read(bench, address, pattern, f"{name} after a write")
        await expect_write(bench, address, reset, False, name)

    # read-only registers refuse writes and keep their value
    for address, name, access, reset, _ in registers:
        if access == "ro":
            await expect_write(bench, address, FULL, True, name)
            await expect_read(bench, address, reset, f"{name} after a refused write")

    # control bits with their own rules
    await expect_write(bench, REG_CTRL, 0x2, False, "CTRL clear counters")
    await expect_read(bench, REG_CTRL, 0, "CTRL after a counter clear")
    await expect_write(bench, REG_CTRL, 0x1, False, "CTRL enable")
    await expect_read(bench, REG_CTRL, 1, "CTRL after enable")
    await expect_write(bench, REG_CTRL, 0x0, False, "CTRL disable")
    await expect_write(bench, REG_SWAP_CTRL, 0, False, "SWAP_CTRL zero")
    await expect_read(bench, REG_SWAP_CTRL, 0, "SWAP_CTRL after a write of zero")
    await expect_write(bench, REG_STICKY, 0x7, False, "STICKY")
    await expect_read(bench, REG_STICKY, 0, "STICKY after writing ones to clear bits")

    # unmapped addresses
    holes = list(GLOBAL_HOLES)
    for link in (0, config.links - 1):
        holes += [link_register(link, offset) for offset in LINK_HOLES]
    if config.links < 16:
        holes += [link_register(config.links, offset) for offset, *_ in LINK_REGISTERS]
        holes += [link_register(15, 0x00), link_register(15, 0x20)]
    holes += [0x800, 0xFFC]
    for address in holes:
        _, error = await bench.apb.read(address)
        if not error:
            bench.error(f"read of unmapped 0x{address:03x} answered without PSLVERR")
        await expect_write(bench, address, 0x1, True, f"unmapped 0x{address:03x}")

    # byte strobes other than all four
    for strobe in (0x0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE):
        await expect_write(bench, REG_ORBIT, 0x123, True, "ORBIT", strobe=strobe)
        await expect_write(bench, REG_STAGING, 0x12345678, True, "STAGING0", strobe=strobe)
        await expect_write(bench, link_register(config.links - 1, REG_LINK_CTRL), 0x0305, True, "LINK_CTRL", strobe=strobe)
    await expect_read(bench, REG_ORBIT, 3564, "ORBIT after refused strobes")
    await expect_read(bench, REG_STAGING, 0, "STAGING0 after refused strobes")
    await expect_read(bench, link_register(config.links - 1, REG_LINK_CTRL), 0x4, "LINK_CTRL after refused strobes")

    # address bits 1:0 are ignored
    for low in (1, 2, 3):
        await expect_read(bench, REG_ID | low, 0x53434844, f"ID at 0x{REG_ID | low:03x}")


async def check_window_limits(bench: Bench):
    config = bench.config
    before = 0xFD00 | min(7, config.max_window)
    for bank, address in enumerate(REG_BANK_WINDOW):
        for window in list(range(0, 5)) + list(range(config.max_window + 1, 16)):
            await expect_write(bench, address, 0xFD00 | window, True, f"BANK{bank}_WINDOW with W = {window}")
        await expect_read(bench, address, before, f"BANK{bank}_WINDOW after refused window lengths")
        for window in (5, config.max_window):
            await expect_write(bench, address, 0xFE00 | window, False, f"BANK{bank}_WINDOW with W = {window}")
            await expect_read(bench, address, 0xFE00 | window, f"BANK{bank}_WINDOW with W = {window}")
        await expect_write(bench, address, before, False, f"BANK{bank}_WINDOW restored")


async def check_link_rules(bench: Bench, link: int):
    """The delay of an active link cannot change, that of a quarantined or disabled one can."""
    address = link_register(link, REG_LINK_CTRL)
    status = link_register(link, REG_LINK_STATUS)
    delay = bench.delays[link]
    other = (delay + 1) % 16
    await expect_write(bench, address, 0x5 | (delay << 8), False, "LINK_CTRL enable with a delay")
    await bench.run_until_crossing(bench.timing.crossing + 20)
    await expect_read(bench, status, 0x1, "LINK_STATUS of an enabled clean link", mask=0x73)

    await expect_write(bench, address, 0x5 | (other << 8), True, "LINK_CTRL delay change on an active link")
    await expect_write(bench, address, 0x4 | (other << 8), True, "LINK_CTRL disable with a delay change on an active link")
    await expect_read(bench, address, 0x5 | (delay << 8), "LINK_CTRL after refused delay changes")
    await expect_read(bench, status, 0x1, "LINK_STATUS after refused delay changes", mask=0x1)
    await expect_write(bench, address, 0x1 | (delay << 8), False, "LINK_CTRL auto-rejoin cleared, same delay")

    await expect_write(bench, address, 0x3 | (delay << 8), False, "LINK_CTRL force quarantine")
    await bench.run_until_crossing(bench.timing.crossing + 4)
    await expect_read(bench, status, 0x12, "LINK_STATUS of a forced link", mask=0x13)
    await expect_write(bench, address, 0x3 | (other << 8), False, "LINK_CTRL delay change on a quarantined link")
    await expect_read(bench, address, 0x3 | (other << 8), "LINK_CTRL after a delay change on a quarantined link")
    await expect_write(bench, address, 0x4, False, "LINK_CTRL disable")
    await expect_read(bench, status, 0x0, "LINK_STATUS of a disabled link", mask=0x77)
    await expect_write(bench, address, 0x4 | (delay << 8), False, "LINK_CTRL delay change on a disabled link")


async def check_bank_rules(bench: Bench) -> dict:
    """Store, load and window rules of idle and busy banks, without accepts; returns what each bank holds."""
    config = bench.config
    last_link = config.links - 1
    last_channel = config.channels - 1
    held = {}

    # both banks take stores while the block is disabled
    for bank, link, channel in ((0, last_link, last_channel), (1, 0, 0), (0, 1, 1), (1, 2, 2)):
        words = record_words(bench)
        await store(bench, bank, link, channel, words, False, f"store to bank {bank} while disabled")
        held[(bank, link, channel)] = words
    for (bank, link, channel), words in held.items():
        await load_and_compare(bench, bank, link, channel, words, f"load of bank {bank} link {link} channel {channel}")
    await expect_read(bench, REG_COEF_CMD, coef_command(LOAD, 1, 2, 2), "COEF_CMD after a load")

    # malformed commands
    for command in (0, 3):
        await expect_write(bench, REG_COEF_CMD, coef_command(command, 1, 0, 0), True, f"COEF_CMD command {command}")
    await expect_write(bench, REG_COEF_CMD, coef_command(STORE, 1, 0, config.channels), True, "COEF_CMD channel C")
    if config.links < 16:
        await expect_write(bench, REG_COEF_CMD, coef_command(STORE, 1, config.links, 0), True, "COEF_CMD link L")
    await expect_read(bench, REG_COEF_CMD, coef_command(LOAD, 1, 2, 2), "COEF_CMD after refused commands")
    await expect_read(bench, REG_STATUS, 0x1C, "STATUS while disabled", mask=0x1F)

    # enabled: only bank 1 is idle
    await expect_write(bench, REG_CTRL, 1, False, "CTRL enable")
    await expect_read(bench, REG_STATUS, 0x08, "STATUS enabled", mask=0x0F)
    spare = record_words(bench)
    await store(bench, 0, last_link, last_channel, spare, True, "store to the active bank")
    await expect_write(bench, REG_COEF_CMD, coef_command(LOAD, 0, last_link, last_channel), True, "load from the active bank")
    await expect_write(bench, REG_BANK_WINDOW[0], 0xFE05, True, "BANK0_WINDOW of the active bank")
    words = record_words(bench)
    await store(bench, 1, 0, 0, words, False, "store to the idle bank while enabled")
    held[(1, 0, 0)] = words
    await load_and_compare(bench, 1, 0, 0, words, "load from the idle bank while enabled")
    await expect_write(bench, REG_BANK_WINDOW[1], 0xFE05, False, "BANK1_WINDOW of the idle bank")
    await expect_write(bench, REG_BANK_WINDOW[1], 0xFD00 | min(7, config.max_window), False, "BANK1_WINDOW restored")

    # armed towards bank 1: neither bank is idle
    await expect_write(bench, REG_SWAP_EVID, 0x654321, False, "SWAP_EVID")
    await expect_write(bench, REG_SWAP_CTRL, 1, False, "SWAP_CTRL arm")
    await expect_write(bench, REG_SWAP_CTRL, 0, False, "SWAP_CTRL zero while armed")
    await expect_read(bench, REG_SWAP_CTRL, 1, "SWAP_CTRL armed after a write of zero")
    await expect_read(bench, REG_STATUS, 0x2, "STATUS armed", mask=0x0F)
    await store(bench, 1, 0, 0, spare, True, "store to the bank a swap is armed towards")
    await expect_write(bench, REG_COEF_CMD, coef_command(LOAD, 1, 0, 0), True, "load from the bank a swap is armed towards")
    await expect_write(bench, REG_BANK_WINDOW[1], 0xFE05, True, "BANK1_WINDOW while armed")
    await expect_staging(bench, spare, "staging after a refused load")

    # disabled and drained: both banks idle again, and the refused stores wrote nothing
    await expect_write(bench, REG_CTRL, 0, False, "CTRL disable")
    await bench.wait_edges(IDLE_LAG)
    await expect_read(bench, REG_STATUS, 0x0E, "STATUS disabled and armed", mask=0x0F)
    await load_and_compare(bench, 1, 0, 0, held[(1, 0, 0)], "bank 1 after a refused store")
    await load_and_compare(bench, 0, last_link, last_channel, held[(0, last_link, last_channel)], "bank 0 after a refused store")
    return held


async def check_quiet_registers(bench: Bench):
    """Status and counters that strobes alone cannot move keep their reset values while every link is disabled."""
    for address, name, _, reset, _ in global_registers(bench.config):
        if name in ("STATUS", "LIVE", "LINK_BUSY", "BANK_COUNT", "ACCEPTS", "ACCEPTS_LOST", "EVID_MISMATCH", "STICKY"):
            await expect_read(bench, address, reset, f"{name} with strobes running and no link enabled")


async def register_map(dut, seed: int):
    bench = Bench(dut, Scenario(seed=seed, crossings=1500, delays=[2] * 16, out_of_time=0.0))
    await bench.start()
    timing = bench.timing
    config = bench.config

    # the first read is held in reset
    await check_reset_values(bench)
    await check_access(bench)
    await check_window_limits(bench)
    held = await check_bank_rules(bench)

    timing.start(bench.edge + 4)
    await bench.run_until_crossing(4)
    await check_link_rules(bench, 1)

    # a store held in reset lands in the first cycle after it, from the cleared staging area
    await settle(bench)
    bench.assert_reset(reset_edges_for(bench, False))
    await expect_write(bench, REG_COEF_CMD, coef_command(STORE, 0, 1, 1), False, "store held through reset")
    await expect_read(bench, REG_SWAP_CTRL, 0, "SWAP_CTRL after reset")
    await load_and_compare(bench, 0, 1, 1, [0] * 20, "bank 0 after a store held through reset")
    await load_and_compare(bench, 1, 2, 2, held[(1, 2, 2)], "bank 1 across a reset")

    # a store, a strobe and an accept in the first cycle after reset
    await settle(bench)
    edges = reset_edges_for(bench, True)
    first_cycle = bench.edge + edges + 3
    crossing = timing.crossing + 1 + (first_cycle - timing.next_strobe) // 8
    timing.request(crossing, target=crossing - 5, offset=0, force=True)
    bench.assert_reset(edges)
    await settle(bench)
    while bench.release_edge is None or bench.edge < bench.release_edge:
        await settle(bench)
    if bench.edge != first_cycle - 1:
        bench.error(f"reset ended before edge {bench.edge + 1}, the test planned edge {first_cycle}")
    await expect_write(bench, REG_COEF_CMD, coef_command(STORE, 1, 2, 2), False, "store in the first cycle after reset")
    await load_and_compare(bench, 1, 2, 2, [0] * 20, "bank 1 after a store in the first cycle after reset")
    await load_and_compare(bench, 0, 1, 1, [0] * 20, "bank 0 after the second reset")
    await bench.run_until_crossing(crossing + 4)
    issued = [cycle for cycle, request, _ in timing.issued if request.crossing == crossing]
    if issued != [first_cycle]:
        bench.error(f"the accept planned for edge {first_cycle} was issued at {issued}")
    await expect_read(bench, REG_ACCEPTS, 0, "ACCEPTS after an accept while disabled")
    await expect_read(bench, REG_TIMING_ERRORS, 0, "TIMING_ERRORS after a strobe in the first cycle")
    await check_quiet_registers(bench)

    problems = list(bench.errors) + list(bench.model.errors) + list(bench.daq.errors)
    if bench.daq.fragments:
        problems.append(f"{bench.daq.fragments} fragments left a block that was never given links")
    dut._log.info(f"{len(all_registers(config))} registers checked, {len(problems)} problems")
    if problems:
        raise AssertionError(f"{len(problems)} problems, the first ones:\n" + "\n".join(problems[:40]))


@cocotb.test()
async def register_map_default(dut):
    """Reset values, access types, refusals and the first cycle after reset, at the default build."""
    await register_map(dut, 89)


@cocotb.test()
async def register_map_smallest(dut):
    """The same at the smallest build, where link addresses from 4 up are unmapped."""
    await register_map(dut, 97)


# reset under traffic
class ResetMonitor:
    """Checks the outputs in every cycle that the testbench holds in reset."""

    def __init__(self, bench: Bench):
        self.bench = bench
        self.cycles = 0
        self.held_cycles = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        bench = self.bench
        dut = bench.dut
        all_links = (1 << bench.config.links) - 1
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if not (bench.in_reset and bench.edge > 2 and (bench.release_edge is None or bench.edge < bench.release_edge)):
                continue
            self.cycles += 1
            if int(dut.busy_o.value) != 1 or int(dut.link_busy_o.value) != all_links:
                bench.error(f"busy_o {dut.busy_o.value}, link_busy_o {dut.link_busy_o.value} in reset")
            if int(dut.m_axis_tvalid_o.value):
                bench.error("TVALID high in reset")
            if int(dut.psel_i.value) and int(dut.penable_i.value):
                self.held_cycles += 1
                if int(dut.pready_o.value):
                    bench.error("PREADY high in reset")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under traffic and backpressure, then reload and traffic again."""
    scenario = Scenario(seed=83, crossings=3200, ready_probability=0.6)
    bench = Bench(dut, scenario)
    monitor = ResetMonitor(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(1.0, first, first + 500)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 300)
    before = model.fragments_seen
    cycles_before = monitor.cycles

    # a read held through reset, then a strobe, the read and an accept in the first cycle after it
    await settle(bench)
    edges = reset_edges_for(bench, True) + 16
    first_cycle = bench.edge + edges + 3
    crossing = timing.crossing + 1 + (first_cycle - timing.next_strobe) // 8
    for planned in [planned for planned in timing.requests if planned >= timing.crossing]:
        del timing.requests[planned]
    timing.request(crossing, target=crossing - scenario.latency, offset=0, force=True)
    bench.assert_reset(edges)
    value = await expect_read(bench, REG_ID, 0x53434844, "ID read held through reset")
    dut._log.info(f"read of ID held through reset returned 0x{value:08x} at edge {bench.edge}, first cycle {first_cycle}")
    if monitor.held_cycles == 0:
        bench.error("no APB access was held in reset")

    # software reloads both banks and restarts
    await bench.configure()
    restart = bench.plan_from()
    timing.plan_poisson(1.0, restart, restart + 500)
    bench.plan_pulses()
    await bench.run_until_crossing(restart + 500)
    await bench.drain()
    await bench.check_registers()

    issued = [cycle for cycle, request, _ in timing.issued if request.crossing == crossing]
    if issued != [first_cycle]:
        bench.error(f"the accept planned for edge {first_cycle} was issued at {issued}")
    if monitor.cycles - cycles_before < edges - 2:
        bench.error(f"{monitor.cycles - cycles_before} cycles were checked in reset, it lasted {edges}")
    after = model.fragments_seen - before
    if before == 0 or after < bench.config.links * 5:
        bench.error(f"{before} fragments before the reset and {after} after it")
    bench.finish(minimum_fragments=bench.config.links * 10)


# delay writes and the events that a link still holds
STROBE_PERIOD = 8
LEAD = 48
HOLD_FOREVER = 1 << 40


class Headers:
    """Headers of every fragment that the DAQ monitor takes, by event, passed on to the model."""

    def __init__(self, bench: Bench):
        self.bench = bench
        self.by_event = {}
        bench.daq.on_fragment = self.take

    def take(self, words, edge):
        header = Header.unpack(words[0])
        self.by_event.setdefault((header.evid, header.bcid), []).append(header)
        self.bench.on_fragment(words, edge)

    def live_masks(self, evid: int, target: int) -> set:
        headers = self.by_event.get((evid, self.bench.timing.bcid_of(target)), [])
        return {header.live for header in headers}


def plan_accept_at(bench: Bench, edge: int, back: int) -> tuple[int, int]:
    """Request an accept that the timing driver issues at the given edge; returns its crossing and the crossing it names."""
    timing = bench.timing
    distance = edge - timing.strobe_cycle
    crossing = timing.crossing + distance // STROBE_PERIOD
    timing.request(crossing, target=crossing - back, offset=distance % STROBE_PERIOD, force=True)
    return crossing, crossing - back


async def idle_apb(bench: Bench):
    await settle(bench)
    while bench.apb.busy:
        await settle(bench)


async def quiet(bench: Bench, crossings: int = 4):
    await bench.drain()
    await bench.run_until_crossing(bench.timing.crossing + crossings)


async def delay_write_held_events(dut, seed: int, disable: bool):
    """Delay writes are refused while the link holds events, and taken once they have left."""
    bench = Bench(dut, Scenario(seed=seed, crossings=1400))
    await bench.bring_up()
    timing = bench.timing
    link = 5
    delay = bench.delays[link]
    other = delay + 2
    address = link_register(link, REG_LINK_CTRL)

    # the stream stops, and the output, derandomizer and queue of every link fill up
    bench.daq.hold(bench.edge, HOLD_FOREVER)
    first = bench.plan_from()
    for crossing in range(first, first + 40, 2):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 44)
    for _ in range(12):
        if int(dut.link_busy_o.value) >> link & 1:
            break
        crossing = timing.crossing + 1
        timing.request(crossing, target=crossing - bench.scenario.latency, force=True)
        await bench.run_until_crossing(crossing + 2)
    else:
        bench.error(f"link {link} never became busy with the stream stopped")

    # The last accept names the crossing before its own, so rows of its window are written after
    # the delay write. Those rows would take the new delay if the write were taken.
    last = timing.crossing + 2
    timing.request(last, target=last - 1, offset=0, force=True)
    await bench.run_until_crossing(last)
    if disable:
        await expect_write(bench, address, 0x4 | (delay << 8), False, "LINK_CTRL disable with held events")
        await bench.run_until_crossing(timing.crossing + 4)
        await expect_write(bench, address, 0x4 | (other << 8), True, "LINK_CTRL delay change on a disabled link with held events")
        await expect_write(bench, address, 0x5 | (other << 8), True, "LINK_CTRL enable and delay change with held events")
        await expect_read(bench, address, 0x4 | (delay << 8), "LINK_CTRL after refused writes to a disabled link")
    else:
        await expect_write(bench, address, 0x3 | (delay << 8), False, "LINK_CTRL force quarantine")
        await expect_write(bench, address, 0x3 | (other << 8), True, "LINK_CTRL delay change on a quarantined link with held events")
        await expect_read(bench, address, 0x3 | (delay << 8), "LINK_CTRL after a refused delay change")

    # once every fragment has left, the delay changes, and an enable may change it back
    bench.daq.holds.clear()
    await bench.drain()
    await expect_write(bench, address, 0x4 | (other << 8), False, "LINK_CTRL disable and delay change on a drained link")
    await expect_read(bench, address, 0x4 | (other << 8), "LINK_CTRL after a delay change")
    await expect_write(bench, address, 0x5 | (delay << 8), False, "LINK_CTRL enable with the link's own delay")

    restart = bench.plan_from()
    timing.plan_poisson(1.0, restart, restart + 300)
    bench.plan_pulses()
    await bench.run_until_crossing(restart + 320)
    await bench.drain()
    bench.finish(minimum_fragments=bench.config.links * 20)


async def delay_write_meets_accept(dut, seed: int):
    """A force quarantine and a delay change back to back, with an accept placed around them.

    The accept names the crossing before its own, so its window is still being written when the
    delay write is decided. The write must be refused exactly when the accept includes the link.
    """
    bench = Bench(dut, Scenario(seed=seed, crossings=2600))
    headers = Headers(bench)
    await bench.bring_up()
    timing = bench.timing
    link = 2
    delay = bench.delays[link]
    other = delay + 3
    address = link_register(link, REG_LINK_CTRL)
    await bench.run_until_crossing(bench.plan_from())

    outcomes = []
    for shift in range(-8, 11):
        await quiet(bench)
        await idle_apb(bench)
        setup = bench.edge + LEAD
        crossing, target = plan_accept_at(bench, setup + shift, back=1)
        while bench.edge < setup - 1:
            await settle(bench)
        force = ApbTransfer(True, address, 0x3 | (delay << 8), 0xF)
        change = ApbTransfer(True, address, 0x3 | (other << 8), 0xF)
        bench.apb.queue.extend([force, change])
        await change.done.wait()
        await bench.run_until_crossing(crossing + 1)
        issued = [(cycle, evid) for cycle, request, evid in timing.issued if request.crossing == crossing]
        if len(issued) != 1 or issued[0][0] != setup + shift:
            bench.error(f"shift {shift}: the accept planned for edge {setup + shift} was issued as {issued}")
            continue
        await quiet(bench)

        masks = headers.live_masks(issued[0][1], target)
        included = {mask >> link & 1 for mask in masks}
        if force.error or len(included) != 1:
            bench.error(f"shift {shift}: force quarantine PSLVERR={int(force.error)}, live bits of link {link} {sorted(included)}")
            continue
        included = bool(included.pop())
        outcomes.append((shift, included, change.error))
        if change.error != included:
            bench.error(f"shift {shift}: the accept {'includes' if included else 'leaves out'} link {link} and the delay write answered PSLVERR={int(change.error)}")

        # back to the link's own delay, enabled and joined
        written = delay if change.error else other
        await expect_write(bench, address, 0x4 | (written << 8), False, f"shift {shift}: LINK_CTRL disable")
        await expect_write(bench, address, 0x5 | (delay << 8), False, f"shift {shift}: LINK_CTRL enable")
        await bench.run_until_crossing(timing.crossing + 12)

    dut._log.info("shift, accept includes the link, write refused: " + ", ".join(f"{s} {int(i)} {int(r)}" for s, i, r in outcomes))
    if not any(included for _, included, _ in outcomes) or all(included for _, included, _ in outcomes):
        bench.error("the accepts did not straddle the quarantine, so the sweep tested one side only")
    bench.finish(minimum_fragments=bench.config.links * 15)


async def until(bench: Bench, condition, limit: int, what: str) -> bool:
    for _ in range(limit):
        if condition():
            return True
        await settle(bench)
    bench.error(f"timed out after {limit} cycles waiting for {what}")
    return False


async def delay_write_meets_rejoin(dut, seed: int):
    """A link scored out with auto-rejoin set, and a delay change swept over the strobe that ends its clean run.

    A strobe in the third to fifth access cycle of the write neither rejoins the link nor counts, so
    the write is taken and the clean run starts again under the new delay. A strobe in the second
    access cycle or earlier rejoins the link, and the write is refused.
    """
    rejoin_count = 12
    bench = Bench(dut, Scenario(seed=seed, crossings=2000, rejoin_count=rejoin_count))
    headers = Headers(bench)
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    link = 6
    health = model.links[link]
    base = bench.delays[link]
    address = link_register(link, REG_LINK_CTRL)
    status_address = link_register(link, REG_LINK_STATUS)
    clean_address = link_register(link, REG_LINK_CLEAN)
    await bench.run_until_crossing(bench.plan_from())

    outcomes = []
    for lead in range(-3, 8):
        await quiet(bench)
        await until(bench, lambda: health.active, 4000, f"link {link} to rejoin")
        await idle_apb(bench)
        old = bench.links.delays[link]
        new = base + 1 if old == base else base

        # about twenty errored rows quarantine the link by its score, then its clean run starts
        errored = timing.crossing + 2 - old
        bench.links.faults[link] = LinkFaults(erroring=[(errored, errored + 20)])
        await until(bench, lambda: health.quarantined and health.cause_score, 400, f"link {link} to be scored out")
        await until(bench, lambda: health.quarantined and health.clean_run == rejoin_count - 2, 800, f"the clean run of link {link}")
        await idle_apb(bench)

        # the write's first access cycle falls lead cycles before the strobe that would rejoin the link
        closing = timing.next_strobe + timing.interval(timing.crossing + 1)
        access = closing - lead
        while bench.edge < access - 2:
            await settle(bench)
        change = ApbTransfer(True, address, 0x5 | (new << 8), 0xF)
        bench.apb.queue.append(change)
        await change.done.wait()
        written = timing.crossing
        if change.edge != access + 4:
            bench.error(f"lead {lead}: the delay write planned to start at edge {access} completed at {change.edge}")
            continue
        if not change.error:
            bench.links.delays[link] = new
        expect_refused = lead <= 1
        outcomes.append((lead, change.error))
        if change.error != expect_refused:
            bench.error(f"lead {lead}: the delay write answered PSLVERR={int(change.error)}, expected {int(expect_refused)}")

        # an accept two crossings on includes the link only if it rejoined before the write
        crossing = timing.crossing + 2
        timing.request(crossing, target=crossing - 1, force=True)
        status, _ = await bench.apb.read(status_address)
        if (status & 0x3) != (0x1 if change.error else 0x2):
            bench.error(f"lead {lead}: LINK_STATUS 0x{status:08x} after the delay write with PSLVERR={int(change.error)}")
        await bench.run_until_crossing(crossing + 1)
        evid = [evid for _, request, evid in timing.issued if request.crossing == crossing]
        await quiet(bench)
        masks = headers.live_masks(evid[0], crossing - 1) if len(evid) == 1 else set()
        if {mask >> link & 1 for mask in masks} != {int(change.error)}:
            bench.error(f"lead {lead}: live masks {sorted(masks)} of the accept after the delay write")
        if change.error:
            continue

        # the link comes back only after a whole clean run of rows written under the new delay
        while True:
            status, _ = await bench.apb.read(status_address)
            if status & 0x1 or timing.crossing > written + 4 * rejoin_count:
                break
        value, _ = await bench.apb.read(clean_address)
        since = value >> 16
        first_row = (written - new) % XING_MOD
        if not status & 0x1 or (since - first_row) % XING_MOD >= rejoin_count * 4:
            bench.error(f"lead {lead}: LINK_STATUS 0x{status:08x}, clean-since crossing {since}, first row under the new delay {first_row}")
        elif timing.crossing - written < rejoin_count:
            bench.error(f"lead {lead}: link {link} was back {timing.crossing - written} crossings after the delay write")

    dut._log.info("strobe lead over the first access cycle, write refused: " + ", ".join(f"{lead} {int(refused)}" for lead, refused in outcomes))
    if len(outcomes) != 11:
        bench.error(f"only {len(outcomes)} of 11 delay writes were placed")
    bench.finish(minimum_fragments=bench.config.links * 8)


@cocotb.test()
async def delay_write_quarantined(dut):
    """A delay write to a force-quarantined link that holds events behind a stopped stream."""
    await delay_write_held_events(dut, 137, disable=False)


@cocotb.test()
async def delay_write_disabled(dut):
    """Delay writes to a disabled link that holds events behind a stopped stream."""
    await delay_write_held_events(dut, 149, disable=True)


@cocotb.test()
async def delay_write_accept_race(dut):
    """Delay writes right after a force quarantine, with an accept from eight cycles before to ten after it."""
    await delay_write_meets_accept(dut, 139)


@cocotb.test()
async def delay_write_rejoin_race(dut):
    """Delay writes to a scored-out link, with the strobe that ends its clean run from three cycles before the write to seven after."""
    await delay_write_meets_rejoin(dut, 151)


def run_regs(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_regs",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_register_map_default():
    run_regs(DEFAULT, "register_map_default", 89)


def test_register_map_smallest():
    run_regs(SMALLEST, "register_map_smallest", 97)


def test_reset_in_traffic():
    run_regs(DEFAULT, "reset_in_traffic", 83)


def test_delay_write_quarantined():
    run_regs(DEFAULT, "delay_write_quarantined", 137)


def test_delay_write_disabled():
    run_regs(DEFAULT, "delay_write_disabled", 149)


def test_delay_write_accept_race():
    run_regs(DEFAULT, "delay_write_accept_race", 139)


def test_delay_write_rejoin_race():
    run_regs(DEFAULT, "delay_write_rejoin_race", 151)
