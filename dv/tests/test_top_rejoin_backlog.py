import cocotb

from model.rod_model import EV_MISSING, EV_WINDOW_LOST, ROW_FLAGS, BuildConfig, sdiff16
from tb.bench import Scenario
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run
from test_top_health import HealthBench, check_live, check_quarantine, queued_events, run_to

DEFAULT = BuildConfig()
FAILING = 6


@cocotb.test()
async def rejoin_during_backlog(dut):
    """A link dies inside the windows of queued events and rejoins while TREADY is low and every other link is backlogged."""
    scenario = Scenario(seed=331, crossings=2400, rejoin_count=48, ready_probability=1.0)
    bench = HealthBench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    config = bench.config

    first = bench.plan_from()
    failure = first + 80
    recovery = failure + 30
    bench.links.faults[FAILING] = LinkFaults(dead=[(failure, recovery)])

    # accepts that name their own crossing straddle the failure, one falls in the quarantine, and
    # accepts after the rejoin have windows that start after the clean-since crossing. all are
    # issued whatever busy says.
    delay = bench.delays[FAILING]
    rejoin = recovery + delay + scenario.rejoin_count + 2
    straddling = list(range(failure - 4, failure + 4))
    quarantined = failure + 45
    late = [rejoin + 6, rejoin + 12, rejoin + 40]
    for crossing in straddling + [quarantined]:
        timing.request(crossing, target=crossing, force=True)
    for crossing in late:
        timing.request(crossing, target=crossing - 2, force=True)

    # 1.5 MHz around the stall and 8 MHz through it, of which busy stops most
    timing.plan_poisson(1.5, first, failure - 20)
    timing.plan_poisson(8.0, failure - 20, rejoin + 80)
    timing.plan_poisson(1.5, rejoin + 80, failure + 500)
    bench.plan_pulses()

    # TREADY low from before the failure until well after the rejoin
    await run_to(bench, failure - 20)
    hold_start = bench.edge
    bench.daq.hold(hold_start, hold_start + 8 * (rejoin + 80 - (failure - 20)))
    await run_to(bench, rejoin + 80)
    busy_links = sum(1 for link in range(config.links) if bench.link_busy_seen[link])
    await run_to(bench, failure + 520)
    await bench.drain()
    await bench.check_registers()

    # the failing link's straddling windows carry the missing flag, the others' are clean
    for event in queued_events(bench):
        if event.crossing not in straddling:
            continue
        fragments = bench.fragments_of(event)
        for link in range(config.links):
            if link not in fragments:
                bench.error(f"{event.describe()}: no fragment of link {link}")
                continue
            header = fragments[link][1]
            expected = EV_MISSING if link == FAILING and event.start + event.window - 1 >= failure and event.start < recovery else 0
            if header.flags & ROW_FLAGS != expected and not header.flags & EV_WINDOW_LOST:
                bench.error(f"link {link} {event.describe()}: row flags 0x{header.flags & ROW_FLAGS:02x}, expected 0x{expected:02x}")

    # the quarantined link is left out of the accept in its quarantine
    for event in queued_events(bench):
        if event.crossing == quarantined:
            fragments = bench.fragments_of(event)
            if FAILING in fragments or len(fragments) != config.links - 1:
                bench.error(f"{event.describe()}: fragments of links {sorted(fragments)} while link {FAILING} is quarantined")

    # the rejoined link is live in the forced accepts, while the others' fragments still wait
    spans = model.changes_of(FAILING)
    for crossing in late:
        events = [event for event in queued_events(bench) if event.crossing == crossing]
        if not events:
            bench.error(f"the forced accept in crossing {crossing} was not queued")
            continue
        event = events[0]
        clean_since = model.links[FAILING].clean_since
        if sdiff16(event.start, clean_since) < 0:
            bench.error(f"{event.describe()}: window starts before the clean-since crossing {clean_since}")
        if FAILING not in bench.fragments_of(event):
            bench.error(f"{event.describe()}: no fragment of the rejoined link {FAILING}")

    for link in range(config.links):
        if link != FAILING:
            _, excluded = check_live(bench, link)
            if excluded:
                bench.error(f"healthy link {link} was left out of {excluded} events")
    check_quarantine(bench, FAILING, minimum=1)
    vetoed = len(timing.vetoed)
    dut._log.info(f"changes of link {FAILING}: {spans}; {busy_links} links busy during the hold, {vetoed} accepts vetoed by busy")
    if busy_links < config.links - 1 or vetoed < 10:
        bench.error(f"{busy_links} links raised busy and {vetoed} accepts were vetoed, the hold must back every link up")
    bench.finish(minimum_fragments=config.links * 20)


def test_rejoin_during_backlog():
    run(
        "test_top_rejoin_backlog",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=331,
        testcase="rejoin_during_backlog",
    )
