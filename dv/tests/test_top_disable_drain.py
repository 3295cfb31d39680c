import cocotb

from model.rod_model import REG_ACCEPTS, REG_BANK_WINDOW, REG_CTRL, REG_STATUS, BuildConfig
from tb.bench import Bench, Scenario, random_coef
from tb.runner import TB_TOP, run
from test_top_counters import Fragments, meet, quiet

COMPACT = BuildConfig(links=16, channels=6, max_window=9, sample_width=10, pipelines=1)

STATUS_BANK0_IDLE = 1 << 2
STATUS_BANK1_IDLE = 1 << 3

# cycles within which the idle state follows a change of the enable
IDLE_LAG = 4


@cocotb.test()
async def disable_with_events_in_flight(dut):
    """The global enable cleared with accepts around the write and events in flight, the active bank reloaded once drained, then enabled again."""
    scenario = Scenario(seed=347, crossings=3000, latency=24, window=(7, 7), ready_probability=1.0)
    bench = Bench(dut, scenario)
    fragments = Fragments(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    config = bench.config

    # the enable cleared and set with an accept from before the setup cycle to after completion:
    # an accept up to the completing cycle sees the old enable
    await bench.run_until_crossing(bench.plan_from())
    results = []
    for shift in (-9, -1, 0, 1, 2, 3, 9):
        meeting = await meet(bench, REG_CTRL, 0, shift)
        await quiet(bench)
        sent = len(fragments.of_accept(bench, meeting.evid, meeting.target))
        if sent != (0 if meeting.after else config.links):
            bench.error(f"disable, {meeting.describe()}: {sent} fragments")
        results.append(("disable", meeting.accept - meeting.done, sent))

        meeting = await meet(bench, REG_CTRL, 1, shift)
        await quiet(bench)
        sent = len(fragments.of_accept(bench, meeting.evid, meeting.target))
        if sent != (config.links if meeting.after else 0):
            bench.error(f"enable, {meeting.describe()}: {sent} fragments")
        results.append(("enable", meeting.accept - meeting.done, sent))
    dut._log.info(f"accept from the write's completion and fragments sent: {results}")

    # a burst behind a low TREADY leaves link events in flight on bank 0
    first = timing.crossing + 40
    for index in range(10):
        timing.request(first + index)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 2)
    bench.daq.hold(bench.edge, bench.edge + 8 * 80)
    await bench.run_until_crossing(first + 20)
    await bench.write(REG_CTRL, 0)
    await bench.wait_edges(IDLE_LAG + 1)

    # accepts while disabled are ignored
    accepts_before = await bench.read(REG_ACCEPTS)
    for index in range(4):
        timing.request(first + 25 + 3 * index, force=True)
    await bench.run_until_crossing(first + 40)

    # one pipeline reconstructs at most one link event every C cycles, so some of the burst's
    # link events cannot have completed yet
    burst_edges = [cycle for cycle, request, _ in timing.issued if first <= request.crossing < first + 10]
    in_flight = config.links * len(burst_edges) - (bench.edge - burst_edges[0]) // config.channels
    if len(burst_edges) != 10 or in_flight <= 20:
        bench.error(f"{len(burst_edges)} accepts of the burst, at least {in_flight} link events in flight at the store")

    # bank 0 still counts its events, so it refuses a store; bank 1 takes one
    spare = random_coef(bench.rng, config)
    refused = await bench.store_record(0, 2, 3, spare, expect_error=None)
    if not refused:
        bench.error("a store to bank 0 was taken while its link events were still in flight")
    status = await bench.read(REG_STATUS)
    if status & STATUS_BANK0_IDLE or not status & STATUS_BANK1_IDLE:
        bench.error(f"STATUS 0x{status:08x} while disabled with bank 0 events in flight, only bank 1 is idle")
    await bench.store_record(1, 4, 1, random_coef(bench.rng, config), expect_error=False)

    # once drained, both banks are idle and bank 0 takes new records and W = 9
    await quiet(bench)
    status = await bench.read(REG_STATUS)
    if status & (STATUS_BANK0_IDLE | STATUS_BANK1_IDLE) != STATUS_BANK0_IDLE | STATUS_BANK1_IDLE:
        bench.error(f"STATUS 0x{status:08x} after the drain while disabled, both banks are idle")
    accepts_after = await bench.read(REG_ACCEPTS)
    if accepts_after != accepts_before:
        bench.error(f"ACCEPTS moved from {accepts_before} to {accepts_after} while disabled")
    replaced = [(0, 2, 3), (0, 9, 0), (0, 15, 5)]
    for bank, link, channel in replaced:
        await bench.store_record(bank, link, channel, random_coef(bench.rng, config), expect_error=False)
    await bench.write(REG_BANK_WINDOW[0], 9 | (0xFC << 8), expect_error=False)

    # enabled again, the new records and window are in use
    await bench.write(REG_CTRL, 1)
    again = timing.crossing + 30
    timing.plan_poisson(2.0, again, again + 300)
    bench.plan_pulses()
    await bench.run_until_crossing(again + 300)
    await quiet(bench)
    await bench.check_registers()
    windows = {event.window for event in model.events if event.queued is True and event.crossing >= again}
    if windows != {9}:
        bench.error(f"events after the reload ran at W = {sorted(windows)}, expected 9")
    bench.finish(minimum_fragments=config.links * 30)


def test_disable_with_events_in_flight():
    run(
        "test_top_disable_drain",
        "sch_tb_top",
        parameters=COMPACT.parameters(),
        extra_sources=[TB_TOP],
        seed=347,
        testcase="disable_with_events_in_flight",
    )
