from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from model.rod_model import REG_COEF_CMD, REG_STAGING, REG_STATUS, REG_SWAP_CTRL, REG_SWAP_EVID, BuildConfig
from tb.bench import Bench, Scenario, random_coef
from tb.runner import TB_TOP, run

TWO_PIPES = BuildConfig(links=7, channels=11, max_window=7, sample_width=11, pipelines=2)

# wait states of the specification's registers section
LOAD_WAIT_BOUND = 3
COMMAND_WAIT_BOUND = 1

COEF_STORE = 1
COEF_LOAD = 2

# commands issued while waiting for a swap or a drain
MAX_COMMANDS = 400


@dataclass
class BusTransfer:
    address: int
    write: bool
    data: int
    error: bool
    waits: int
    edge: int


class WaitMonitor:
    """Counts the wait states of every APB transfer from the port signals alone."""

    def __init__(self, bench: Bench):
        self.bench = bench
        self.transfers = []

    async def run(self):
        dut = self.bench.dut
        waits = 0
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()

            # the bus signals here are those that the next rising edge samples
            if not (int(dut.psel_i.value) and int(dut.penable_i.value)):
                waits = 0
                continue
            if not int(dut.pready_o.value):
                waits += 1
                continue
            self.transfers.append(
                BusTransfer(
                    address=int(dut.paddr_i.value),
                    write=bool(int(dut.pwrite_i.value)),
                    data=int(dut.pwdata_i.value),
                    error=bool(int(dut.pslverr_o.value)),
                    waits=waits,
                    edge=self.bench.edge,
                )
            )
            waits = 0


def coef_command(command: int, bank: int, link: int, channel: int) -> int:
    return command | (bank << 4) | (link << 8) | (channel << 12)


async def random_commands(bench: Bench, count: int, stats: dict):
    # stores and loads to random banks, each load read back from the staging area
    rng = bench.rng
    config = bench.config
    for _ in range(count):
        bank = rng.randrange(2)
        link = rng.randrange(config.links)
        channel = rng.randrange(config.channels)
        armed = bench.model.swap_armed
        if rng.random() < 0.5:
            await bench.store_record(bank, link, channel, random_coef(rng, config), expect_error=None)
        else:
            error = await bench.write(REG_COEF_CMD, coef_command(COEF_LOAD, bank, link, channel), expect_error=None)
            if not error:
                for word in rng.sample(range(20), 4):
                    await bench.read(REG_STAGING + 4 * word)
        if armed:
            stats["armed"] += 1


@cocotb.test()
async def coef_wait_under_traffic(dut):
    """Every coefficient store and load keeps within its PREADY bound through traffic and two swaps."""
    bench = Bench(dut, Scenario(seed=241, crossings=3000, window=(7, 6), ready_probability=0.5))
    monitor = WaitMonitor(bench)
    cocotb.start_soon(monitor.run())
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    stats = {"armed": 0}

    # both pipelines read the active bank while commands go to both banks
    first = bench.plan_from()
    for start in range(first + 50, first + 2400, 300):
        for index in range(3):
            timing.request(start + index)
    timing.plan_poisson(1.0, first, first + 2400)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 100)
    traffic_edge = bench.edge
    await random_commands(bench, 60, stats)

    # commands while a swap is armed, through the swap, and while the old bank drains
    for target in (1, 0):
        evid = (timing.next_evid + 6) & 0xFFFFFF
        await bench.write(REG_SWAP_EVID, evid)
        await bench.write(REG_SWAP_CTRL, 1)
        for _ in range(MAX_COMMANDS):
            if model.active_bank == target:
                break
            await random_commands(bench, 1, stats)
        for _ in range(MAX_COMMANDS):
            if model.bank_idle(1 - target) is True:
                break
            await random_commands(bench, 1, stats)
        if model.active_bank != target or model.bank_idle(1 - target) is not True:
            bench.error(f"the swap to bank {target} or the drain of the other bank took over {MAX_COMMANDS} commands")
        await random_commands(bench, 40, stats)
        await bench.read(REG_STATUS)

    await bench.run_until_crossing(first + 2400)
    await bench.drain()

    # every coefficient command under traffic against its bound
    commands = [
        transfer
        for transfer in monitor.transfers
        if transfer.write and transfer.address == REG_COEF_CMD and transfer.edge > traffic_edge
    ]
    kinds = {"load": [], "store": [], "refused": []}
    for transfer in commands:
        if transfer.error:
            kinds["refused"].append(transfer)
        elif transfer.data & 0x3 == COEF_LOAD:
            kinds["load"].append(transfer)
        elif transfer.data & 0x3 == COEF_STORE:
            kinds["store"].append(transfer)
    for kind, transfers in kinds.items():
        bound = LOAD_WAIT_BOUND if kind == "load" else COMMAND_WAIT_BOUND
        for transfer in transfers:
            if transfer.waits > bound:
                bench.error(
                    f"{kind} 0x{transfer.data:08x} completed at edge {transfer.edge} after {transfer.waits} wait "
                    f"states, the bound is {bound}"
                )
        longest = max((transfer.waits for transfer in transfers), default=None)
        dut._log.info(f"{len(transfers)} {kind} commands, longest wait {longest} states")
        if len(transfers) < 10:
            bench.error(f"only {len(transfers)} {kind} commands, the test needs at least 10")
    dut._log.info(f"{stats['armed']} commands while a swap was armed")
    if stats["armed"] < 2:
        bench.error(f"only {stats['armed']} commands while a swap was armed")
    if model.active_bank != 0:
        bench.error("the swap back to bank 0 never took place")
    bench.finish(minimum_fragments=TWO_PIPES.links * 40)


def test_coef_wait_under_traffic():
    run(
        "test_top_coef_wait",
        "sch_tb_top",
        parameters=TWO_PIPES.parameters(),
        extra_sources=[TB_TOP],
        seed=241,
        testcase="coef_wait_under_traffic",
    )
