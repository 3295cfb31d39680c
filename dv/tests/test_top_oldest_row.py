import cocotb

from model.rod_model import EV_WINDOW_LOST, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

WINDOW = 5
OFFSET = -2
SPACING = 4
STROBE_PERIOD = 8

# window starts this many crossings before the accept's crossing
AGES = (509, 510, 511, 512)


class AgeBench(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.lost = {}

    def on_fragment(self, words, edge):
        header = Header.unpack(words[0])
        self.lost.setdefault(header.evid, set()).add((header.link, bool(header.flags & EV_WINDOW_LOST)))
        super().on_fragment(words, edge)


@cocotb.test()
async def windows_at_ring_reach(dut):
    # windows that start 509 to 512 crossings back, accepted in every cycle of a crossing, alone and
    # behind an event whose last row is written by the next strobe
    scenario = Scenario(seed=701, crossings=2200, window=(WINDOW, WINDOW), delays=[0] * SMALLEST.links, prompt_read=True)
    bench = AgeBench(dut, scenario)
    await bench.bring_up()
    timing = bench.timing

    # every window starts after the links' clean-since crossings
    crossing = timing.crossing + 600
    plans = []
    for age in AGES:
        for cycle in range(STROBE_PERIOD):
            timing.request(crossing, target=crossing - age - OFFSET, offset=cycle, force=True)
            plans.append(("alone", age, cycle, crossing))
            crossing += SPACING
    for age in (510, 511):
        for cycle in range(STROBE_PERIOD):
            timing.request(crossing - 1, target=crossing - 2, offset=cycle, force=True)
            timing.request(crossing, target=crossing - age - OFFSET, offset=cycle, force=True)
            plans.append(("behind", age, cycle, crossing))
            crossing += SPACING
    bench.plan_pulses()
    await bench.run_until_crossing(crossing + 20)
    await bench.drain()
    await bench.check_registers()

    summary = []
    for kind, age, cycle, planned in plans:
        issued = [evid for _, request, evid in timing.issued if request.crossing == planned]
        outcome = bench.lost.get(issued[0], set()) if issued else set()
        kept = sum(1 for _, lost in outcome if not lost)
        summary.append(f"{kind} {age}+{cycle}: {kept}/{len(outcome)} copied")
        if len(outcome) != SMALLEST.links:
            bench.error(f"{kind} accept of age {age} in cycle {cycle}: {len(outcome)} fragments")
    dut._log.info("; ".join(summary))
    bench.expect_all_live()
    bench.finish(minimum_fragments=SMALLEST.links * len(plans))


def test_windows_at_ring_reach():
    run(
        "test_top_oldest_row",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=701,
        testcase="windows_at_ring_reach",
    )
