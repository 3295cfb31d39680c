import cocotb

from model.rod_model import (
    EVID_MOD,
    REG_BANK_COUNT,
    REG_EVENTS,
    REG_LINK_BUSY,
    REG_STATUS,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    BuildConfig,
)
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import quiet

DEFAULT = BuildConfig()

ACCEPTS = 20
ON_BANK_ONE = 6


@cocotb.test()
async def counts_behind_a_stalled_output(dut):
    """With TREADY low from the start, the record FIFO room fixes how many fragments complete, and so the bank counts and queue entries."""
    scenario = Scenario(seed=383, crossings=1400, window=(7, 9), random_channels=0, threshold_fraction=10.0)
    bench = Bench(dut, scenario)
    await bench.bring_up()
    config = bench.config
    timing = bench.timing

    # every link is granted as many fragments as its record FIFO holds, and no more
    held = config.record_fifo_depth // config.fragment_words
    on_bank_zero = ACCEPTS - ON_BANK_ONE
    first = bench.plan_from()
    for index in range(ACCEPTS):
        timing.request(first + 2 * index, force=True)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 20)
    await bench.write(REG_SWAP_EVID, (timing.next_evid + on_bank_zero) % EVID_MOD)
    await bench.write(REG_SWAP_CTRL, 1)
    bench.daq.hold(bench.edge, bench.edge + 8 * 300)
    await bench.run_until_crossing(first + 2 * ACCEPTS + 100)

    counts = await bench.read(REG_BANK_COUNT)
    status = await bench.read(REG_STATUS)
    link_busy = await bench.read(REG_LINK_BUSY)
    events = [await bench.read(bench.link_address(link, REG_EVENTS)) for link in range(config.links)]
    expected_counts = (config.links * (on_bank_zero - held), config.links * ON_BANK_ONE)
    in_derandomizer = min(ACCEPTS - held, 8)
    in_queue = ACCEPTS - held - in_derandomizer
    busy = in_derandomizer + in_queue >= 10
    seen_counts = (counts & 0xFFF, counts >> 16 & 0xFFF)
    dut._log.info(
        f"BANK_COUNT {seen_counts}, STATUS 0x{status:08x}, LINK_BUSY 0x{link_busy:04x}, EVENTS {events}; "
        f"expected {expected_counts}, {in_queue} queue entries, busy {busy}, {held} fragments a link"
    )
    if seen_counts != expected_counts:
        bench.error(f"BANK_COUNT gives {seen_counts} link events in flight, the stall leaves {expected_counts}")
    if status >> 16 & 0x1F != in_queue or status & 0x1 != 1:
        bench.error(f"STATUS 0x{status:08x}: {status >> 16 & 0x1F} queue entries and bank {status & 1}, expected {in_queue} and bank 1")
    if events != [held] * config.links:
        bench.error(f"EVENTS {events} with the output stalled, each link's record FIFO holds {held} fragments")
    if link_busy != (((1 << config.links) - 1) if busy else 0):
        bench.error(f"LINK_BUSY 0x{link_busy:04x} with {in_derandomizer + in_queue} events of each link waiting")

    await bench.run_until_crossing(first + 2 * ACCEPTS + 320)
    await quiet(bench)
    await bench.check_registers()
    bench.finish(minimum_fragments=config.links * ACCEPTS)


def test_counts_behind_a_stalled_output():
    run(
        "test_top_frozen_counts",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=383,
        testcase="counts_behind_a_stalled_output",
    )
