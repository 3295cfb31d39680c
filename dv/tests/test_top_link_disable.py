import cocotb

from model.rod_model import REG_LINK_CTRL, BuildConfig, sdiff16
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import Fragments, quiet

DEFAULT = BuildConfig()

# a link whose windows complete long after their accepts, and one whose events wait behind TREADY
LATE_LINK = 5
HELD_LINK = 9
LONG_DELAY = 15


@cocotb.test()
async def disable_before_windows_are_read(dut):
    """Links disabled after accepts that include them, before their windows are written or while their events wait, then enabled again."""
    delays = [(index * 5) % 4 for index in range(DEFAULT.links)]
    delays[LATE_LINK] = LONG_DELAY
    delays[HELD_LINK] = LONG_DELAY
    scenario = Scenario(seed=349, crossings=2400, delays=delays, ready_probability=1.0)
    bench = Bench(dut, scenario)
    fragments = Fragments(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    config = bench.config

    # accepts that name their own crossing, so that the late link writes their last rows 19 crossings on
    first = bench.plan_from()
    early = [first + index for index in range(4)]
    for crossing in early:
        timing.request(crossing, target=crossing, force=True)

    # a burst that backs every link up behind a low TREADY
    held_first = first + 60
    held = [held_first + 2 * index for index in range(12)]
    for crossing in held:
        timing.request(crossing, force=True)

    # accepts while both links are disabled, and after they are enabled again
    # after the enable, accepts whose windows reach back before the first new row come first
    after = [held_first + 80 + 6 * index for index in range(6)]
    reaching = [held_first + 156 + 4 * index for index in range(3)]
    again = [held_first + 200 + 10 * index for index in range(10)]
    for crossing in after:
        timing.request(crossing)
    for crossing in reaching:
        timing.request(crossing, target=crossing - 40)
    for crossing in again:
        timing.request(crossing, target=crossing - 3)
    bench.plan_pulses()

    await bench.run_until_crossing(early[-1] + 2)
    await bench.write(bench.link_address(LATE_LINK, REG_LINK_CTRL), 0x4 | (LONG_DELAY << 8))
    disabled_at = timing.crossing
    if model.crossing - LONG_DELAY > early[0] + 3:
        bench.error(f"the late link's first window was written before the disable in crossing {disabled_at}")

    await bench.run_until_crossing(held_first - 2)
    bench.daq.hold(bench.edge, bench.edge + 8 * 60)
    await bench.run_until_crossing(held[-1] + 2)
    waiting = [event for event in model.events if event.queued is True and event.crossing in held and HELD_LINK not in event.seen]
    await bench.write(bench.link_address(HELD_LINK, REG_LINK_CTRL), 0x4 | (LONG_DELAY << 8))
    if len(waiting) < 6:
        bench.error(f"only {len(waiting)} events of the held link wait when it is disabled")

    await bench.run_until_crossing(held_first + 150)
    for link in (LATE_LINK, HELD_LINK):
        await bench.write(bench.link_address(link, REG_LINK_CTRL), 0x5 | (LONG_DELAY << 8))
    enabled_at = model.crossing
    await bench.run_until_crossing(again[-1] + 30)
    await quiet(bench)
    await bench.check_registers()

    # every accept that included a link gets its fragment, whatever the link did afterwards
    def sent(crossing: int) -> dict:
        events = [event for event in model.events if event.queued is True and event.crossing == crossing]
        if len(events) != 1:
            bench.error(f"{len(events)} queued events in crossing {crossing}")
            return {}
        event = events[0]
        return fragments.by_event.get((event.evid, event.bcid), {})

    for crossings, live in ((early, set(range(config.links))), (held, set(range(config.links)) - {LATE_LINK})):
        for crossing in crossings:
            present = sent(crossing)
            if set(present) != live:
                bench.error(f"accept in crossing {crossing}: fragments of links {sorted(present)}, live were {sorted(live)}")
    for crossing in after:
        present = sent(crossing)
        if set(present) != set(range(config.links)) - {LATE_LINK, HELD_LINK}:
            bench.error(f"accept in crossing {crossing} while two links were disabled: fragments of links {sorted(present)}")

    # once enabled again, a link is live only for windows that start at or after its first new row
    clean_since = enabled_at + 1 - LONG_DELAY
    included = excluded = 0
    named = {crossing: crossing - 40 for crossing in reaching}
    named.update({crossing: crossing - 3 for crossing in again})
    for crossing, target in named.items():
        present = sent(crossing)
        start = target + model.bank_window[0][1]
        expected = sdiff16(start, clean_since) >= 0
        for link in (LATE_LINK, HELD_LINK):
            if (link in present) != expected:
                bench.error(f"accept in crossing {crossing} with window start {start}: link {link} sent {link in present}, joining from {clean_since}")
        included += expected
        excluded += not expected
    dut._log.info(f"after the enable in crossing {enabled_at}: {excluded} accepts before the join, {included} after")
    if not included or not excluded:
        bench.error(f"{excluded} accepts before the join and {included} after it, the test needs both")
    bench.finish(minimum_fragments=config.links * 30)


def test_disable_before_windows_are_read():
    run(
        "test_top_link_disable",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=349,
        testcase="disable_before_windows_are_read",
    )
