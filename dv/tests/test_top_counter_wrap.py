import cocotb
from cocotb.triggers import Timer

from model.rod_model import EV_WINDOW_LOST, RING_REACH, XING_MOD, BuildConfig, Header
from tb.bench import CLOCK_NS, Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import quiet

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)
CYCLES_PER_CROSSING = 8

# the bench counts the first strobe after reset as crossing 0, the block as crossing 1, so the
# block's 16-bit counter wraps when the bench reaches this crossing
WRAP = XING_MOD - 1
OFFSET = -2


async def run_to(bench: Bench, crossing: int):
    while bench.timing.crossing < crossing - 2:
        await Timer(CYCLES_PER_CROSSING * CLOCK_NS * (crossing - 1 - bench.timing.crossing), "ns")
    await bench.run_until_crossing(crossing)


@cocotb.test()
async def oldest_entries_at_counter_wrap(dut):
    """Windows across the wrap of the 16-bit crossing counter, and accepts after it that name crossings at the ring's reach before it."""
    delays = [0, 3, 9, 15]
    scenario = Scenario(seed=409, crossings=WRAP + 700, window=(5, 5), offset=(OFFSET, OFFSET), delays=delays, out_of_time=0.0, prompt_read=True)
    bench = Bench(dut, scenario)
    by_event = {}

    def take(words, edge):
        header = Header.unpack(words[0])
        by_event.setdefault((header.evid, header.bcid), {})[header.link] = header
        bench.on_fragment(words, edge)

    bench.daq.on_fragment = take
    await bench.bring_up()
    timing = bench.timing

    # the joining bits have cleared long before the wrap, then windows that start on either side of it
    timing.request(bench.plan_from())
    spanning = [(WRAP + 6 + index, WRAP - 4 + index) for index in range(0, 12, 2)]
    aged = [(WRAP + 20 + 4 * index, age) for index, age in enumerate((495, 500, 505, 507, 508, 509, 512, 520))]
    for crossing, target in spanning:
        timing.request(crossing, target=target)
    for crossing, age in aged:
        timing.request(crossing, target=crossing - age)
    bench.plan_pulses()

    await run_to(bench, WRAP + 70)
    await quiet(bench)
    await bench.check_registers()

    issued = {request.crossing: (request, evid) for _, request, evid in timing.issued}
    read = lost = 0
    for crossing, target in spanning + [(crossing, crossing - age) for crossing, age in aged]:
        request, evid = issued[crossing]
        fragments = by_event.get((evid, timing.bcid_of(target)), {})
        if len(fragments) != SMALLEST.links:
            bench.error(f"accept in crossing {crossing} naming {target}: {len(fragments)} fragments")
        for link, header in fragments.items():
            age = crossing - (target + OFFSET)
            if age - 2 - delays[link] > RING_REACH and not header.flags & EV_WINDOW_LOST:
                bench.error(f"link {link}: window starting {age} crossings back across the wrap was not lost")
            # read within four crossings of the accept, as the block's reads are at this load
            if age <= RING_REACH - 4 and header.flags & EV_WINDOW_LOST:
                bench.error(f"link {link}: window starting {age} crossings back across the wrap was lost")
            lost += bool(header.flags & EV_WINDOW_LOST)
            read += not header.flags & EV_WINDOW_LOST
    dut._log.info(f"{read} windows read and {lost} lost around the counter wrap")
    if read < SMALLEST.links * 8 or lost < SMALLEST.links * 2:
        bench.error(f"{read} windows read and {lost} lost, too few of either")
    bench.finish(minimum_fragments=SMALLEST.links * 15)


def test_oldest_entries_at_counter_wrap():
    run(
        "test_top_counter_wrap",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=409,
        testcase="oldest_entries_at_counter_wrap",
    )
