import cocotb

from model.rod_model import (
    HEALTH_SLACK_AFTER,
    REG_LINK_CLEAN,
    REG_LINK_CTRL,
    REG_LINK_SCHED,
    REG_LINK_STATUS,
    REG_LINK_STUCK,
    XING_MOD,
    BuildConfig,
    sdiff16,
)
from tb.apb_driver import ApbTransfer
from tb.bench import Scenario
from tb.runner import TB_TOP, run
from test_top_counters import read_counter, settle
from test_top_health import FIRST_CROSSING, STATUS_ACTIVE, STATUS_JOINING, STATUS_QUARANTINED, HealthBench, run_to

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

STROBE_PERIOD = 8
FIRST_STROBE = 12
STUCK_LIMIT = 0x40
LONG_COUNT = 0x100
SHORT_COUNT = 30

# rows lost by each failing link, enough for its score to reach the limit
DEAD_ROWS = 20
PHASE_CROSSINGS = 160

# each write completes this many cycles after a strobe: (link, cycle after the strobe, register)
PHASES = (
    ((1, 0, "stuck"), (2, 1, "stuck"), (3, 4, "stuck")),
    ((1, 7, "stuck"), (2, 2, "stuck"), (3, 6, "ctrl")),
    ((1, 3, "exact"), (2, 5, "exact"), (3, 0, "exact")),
)


def strobe_edge(crossing: int) -> int:
    return FIRST_STROBE + STROBE_PERIOD * crossing


async def transfer_at(bench: HealthBench, transfer: ApbTransfer, setup: int):
    while bench.edge < setup - 1:
        await settle(bench)
    if bench.apb.busy or bench.edge != setup - 1:
        bench.error(f"APB busy or late at edge {bench.edge}, the timed transfer cannot start at {setup}")
    bench.apb.queue.append(transfer)
    await transfer.done.wait()


async def write_completing_at(bench: HealthBench, address: int, data: int, edge: int, latency: int):
    transfer = ApbTransfer(True, address, data, 0xF)
    await transfer_at(bench, transfer, edge - latency)
    if transfer.edge != edge or transfer.error:
        bench.error(f"write 0x{data:08x} to 0x{address:03x} completed at edge {transfer.edge} with PSLVERR {int(transfer.error)}, planned at {edge}")


@cocotb.test()
async def rejoin_count_lowered(dut):
    # the rejoin count, or auto-rejoin, of a quarantined link is changed in mid clean run at several cycles of a crossing
    scenario = Scenario(seed=641, crossings=PHASE_CROSSINGS * len(PHASES) + 600, window=(5, 5), delays=[0, 1, 2, 3])
    bench = HealthBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    delays = bench.delays

    # setup to completion of a plain write
    probe = ApbTransfer(True, bench.link_address(0, REG_LINK_SCHED), 1, 0xF)
    setup = bench.edge + 4
    await transfer_at(bench, probe, setup)
    latency = probe.edge - setup

    first = bench.plan_from()
    plans = []
    for phase, writes in enumerate(PHASES):
        base = first + PHASE_CROSSINGS * phase
        for index, (link, cycle, kind) in enumerate(writes):
            faults = bench.links.faults[link]
            faults.dead = faults.dead + [(base, base + DEAD_ROWS)]
            clean_start = base + DEAD_ROWS
            crossing = clean_start + 50 + 6 * index
            plans.append((link, cycle, kind, crossing, clean_start))

            # accepts after the write in its own crossing, in the next strobe's cycle, and once rejoined
            if cycle < STROBE_PERIOD - 1:
                timing.request(crossing, target=crossing - 25, offset=STROBE_PERIOD - 1, force=True)
            timing.request(crossing + 1, target=crossing - 24, offset=0, force=True)
            timing.request(crossing + 2, target=crossing - 23, offset=2, force=True)
    timing.plan_poisson(0.5, first, first + PHASE_CROSSINGS * len(PHASES))
    bench.plan_pulses()

    results = []
    for index, (link, cycle, kind, crossing, clean_start) in enumerate(plans):
        delay = delays[link]
        stuck_address = bench.link_address(link, REG_LINK_STUCK)
        ctrl_address = bench.link_address(link, REG_LINK_CTRL)

        # links released by auto-rejoin have it cleared, and a short count, before their phase fails them
        if index % len(PHASES[0]) == 0:
            for other, _, other_kind, _, other_start in plans[index : index + len(PHASES[0])]:
                if other_kind == "ctrl":
                    if timing.crossing >= other_start - DEAD_ROWS:
                        bench.error(f"link {other} is prepared at crossing {timing.crossing}, after its outage")
                    await bench.write(bench.link_address(other, REG_LINK_CTRL), 0x1 | (delays[other] << 8))
                    await bench.write(bench.link_address(other, REG_LINK_STUCK), STUCK_LIMIT | (SHORT_COUNT << 16))

        # clean run after the row that the next strobe closes
        next_run = crossing - delay - clean_start + 1
        if kind == "stuck":
            address, data = stuck_address, STUCK_LIMIT | (SHORT_COUNT << 16)
        elif kind == "exact":
            address, data = stuck_address, STUCK_LIMIT | (next_run << 16)
        else:
            address, data = ctrl_address, 0x5 | (delay << 8)
        done = strobe_edge(crossing) + cycle
        await write_completing_at(bench, address, data, done, latency)
        status, read_edge = await read_counter(bench, bench.link_address(link, REG_LINK_STATUS))
        rejoin_edge = strobe_edge(crossing + 1)
        if read_edge < rejoin_edge and status & (STATUS_ACTIVE | STATUS_QUARANTINED) != STATUS_QUARANTINED:
            bench.error(f"link {link}: LINK_STATUS 0x{status:08x} at edge {read_edge}, before the strobe after the write at {done}")
        results.append((link, cycle, kind, done, rejoin_edge, clean_start))

        await run_to(bench, crossing + 3)
        status, _ = await read_counter(bench, bench.link_address(link, REG_LINK_STATUS))
        if status & (STATUS_ACTIVE | STATUS_QUARANTINED | STATUS_JOINING) != STATUS_ACTIVE | STATUS_JOINING:
            bench.error(f"link {link}: LINK_STATUS 0x{status:08x} two crossings after its rejoin, expected active and joining")
        clean, _ = await read_counter(bench, bench.link_address(link, REG_LINK_CLEAN))
        since = (clean_start + FIRST_CROSSING) % XING_MOD
        if clean >> 16 != since:
            bench.error(f"link {link}: LINK_CLEAN 0x{clean:08x}, clean-since crossing {since} expected")
        await bench.write(stuck_address, STUCK_LIMIT | (LONG_COUNT << 16))

    await run_to(bench, first + PHASE_CROSSINGS * len(PHASES) + 20)
    await bench.drain()
    await bench.check_registers()

    # the model rejoins at the strobe after the write, and so must the block
    checked = 0
    for link, cycle, kind, done, rejoin_edge, clean_start in results:
        rejoins = [change for change in model.changes_of(link) if change[3] and done - 64 < change[0] < done + 64]
        if [change[0] for change in rejoins] != [rejoin_edge]:
            bench.error(f"model: link {link} rejoined at edges {[change[0] for change in rejoins]} for a {kind} write at {done}, expected {rejoin_edge}")
        for event in model.events:
            if event.queued is not True or not done < event.edge <= rejoin_edge + 2 * STROBE_PERIOD:
                continue
            fragments = bench.fragments_of(event)
            if event.edge <= rejoin_edge:
                if link in fragments or any(header.live >> link & 1 for _, header, _ in fragments.values()):
                    bench.error(f"{event.describe()}: link {link} live although the write at {done} leaves it out until {rejoin_edge}")
            elif event.edge > rejoin_edge + HEALTH_SLACK_AFTER and sdiff16(event.start, clean_start) >= 0:
                if link not in fragments:
                    bench.error(f"{event.describe()}: no fragment of link {link}, which rejoined at {rejoin_edge}")
                checked += 1
    if checked < len(results):
        bench.error(f"only {checked} accepts judged after the rejoins")
    dut._log.info("writes completed at cycles after the strobe: " + ", ".join(f"link {link} +{cycle} {kind}" for link, cycle, kind, *_ in results))
    bench.finish(minimum_fragments=SMALLEST.links * 15)


def test_rejoin_count_lowered():
    run(
        "test_top_rejoin_count",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=641,
        testcase="rejoin_count_lowered",
    )
