import cocotb
from cocotb.triggers import FallingEdge, Timer

from model.rod_model import REG_ERRORS, REG_LINK_CTRL, BuildConfig
from tb.apb_driver import ApbTransfer
from tb.bench import Bench, Scenario
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)
ERRING = 2
CYCLES_PER_CROSSING = 8


async def settle(bench: Bench):
    await FallingEdge(bench.dut.clk_i)
    await Timer(1, unit="ns")


async def write_at(bench: Bench, address: int, data: int, phase: int) -> int:
    """Set up a write the given number of cycles after a strobe; returns the edge at which it completes."""
    while bench.apb.busy or (bench.edge - bench.timing.strobe_cycle) % CYCLES_PER_CROSSING != phase:
        await settle(bench)
    transfer = ApbTransfer(True, address, data, 0xF)
    bench.apb.queue.append(transfer)
    await transfer.done.wait()
    if transfer.error:
        bench.error(f"write of 0x{data:08x} to 0x{address:03x} answered PSLVERR")
    return transfer.edge


@cocotb.test()
async def errored_crossings_around_enable(dut):
    """A link whose every frame is errored, enabled and disabled at every phase of the strobe: ERRORS counts exactly the strobes between."""
    scenario = Scenario(seed=397, crossings=1600, window=(5, 5), delays=[0, 1, 0, 3], links_enabled=[True, True, False, True])
    bench = Bench(dut, scenario)
    await bench.bring_up()
    bench.links.faults[ERRING] = LinkFaults(erroring=[(0, 1 << 20)])
    timing = bench.timing
    strobes = []
    step = timing.step

    def logged(cycle, busy):
        result = step(cycle, busy)
        if result[0]:
            strobes.append(cycle)
        return result

    timing.step = logged
    address = bench.link_address(ERRING, REG_LINK_CTRL)
    await bench.run_until_crossing(timing.crossing + 4)

    outcomes = []
    for enable_phase in range(CYCLES_PER_CROSSING):
        disable_phase = (3 * enable_phase + 5) % CYCLES_PER_CROSSING
        before = await bench.read(bench.link_address(ERRING, REG_ERRORS))
        enabled = await write_at(bench, address, 0x5, enable_phase)
        await bench.run_until_crossing(timing.crossing + 5)
        disabled = await write_at(bench, address, 0x4, disable_phase)
        await bench.run_until_crossing(timing.crossing + 2)
        after = await bench.read(bench.link_address(ERRING, REG_ERRORS))

        # a strobe in the completing cycle of a write sees the state before it
        expected = sum(1 for edge in strobes if enabled < edge <= disabled)
        outcomes.append((enabled - max(edge for edge in strobes if edge <= enabled), after - before, expected))
        if after - before != expected:
            bench.error(
                f"enable completed at edge {enabled}, disable at {disabled}: ERRORS rose by {after - before}, "
                f"{expected} strobes closed errored rows in between"
            )
    dut._log.info(f"cycles from strobe to enable completion, ERRORS step and strobes between: {outcomes}")
    await bench.check_registers()
    bench.finish(minimum_fragments=0)


def test_errored_crossings_around_enable():
    run(
        "test_top_enable_meets_strobe",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=397,
        testcase="errored_crossings_around_enable",
    )
