import cocotb

from model.rod_model import EV_BCID_MISMATCH, EV_WINDOW_LOST, RING_REACH, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()

# an orbit a little longer than the ring, so that accepts can name crossings up to the ring's
# reach across the orbit wrap, and the wraps of orbit and ring slots drift against each other
ORBIT = 520
RING_ROWS = 512
OFFSET = -3


class Collector:
    def __init__(self, bench: Bench):
        self.bench = bench
        self.by_event = {}
        bench.daq.on_fragment = self.take

    def take(self, words, edge):
        header = Header.unpack(words[0])
        self.by_event.setdefault((header.evid, header.bcid), {})[header.link] = header
        self.bench.on_fragment(words, edge)


def wrap_accepts(first: int, count: int) -> list:
    # accepts three crossings apart whose windows start in ring slots 505 to 511, so that every
    # window runs over the slot wrap, naming crossings 495 to 519 back
    plan = []
    crossing = first
    while len(plan) < count:
        for slot in range(505, 512):
            age = (crossing + OFFSET - slot) % RING_ROWS
            while age < 495:
                age += RING_ROWS
            if age < ORBIT and age <= crossing:
                plan.append((crossing, age))
                break
        crossing += 3
    return plan


@cocotb.test()
async def oldest_entry_across_wraps(dut):
    """Windows at the ring's reach that run over the slot wrap, named across the orbit wrap, with arrival delays up to 15."""
    delays = [(0, 15, 7, 15, 1, 14, 3, 12)[link % 8] for link in range(DEFAULT.links)]
    scenario = Scenario(seed=311, crossings=2600, orbit=ORBIT, first_bcid=300, delays=delays, prompt_read=True, ready_probability=0.9)
    bench = Bench(dut, scenario)
    collector = Collector(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # ordinary traffic, whose windows start after every link's clean-since crossing, runs windows over several orbit wraps
    first = bench.plan_from()
    timing.request(first)
    timing.plan_poisson(2.0, first + 1, first + 560)

    # directed accepts once the slot wrap comes round
    start = first + 560
    while (start - 491) % RING_ROWS:
        start += 1
    directed = wrap_accepts(start, 10)
    for crossing, age in directed:
        timing.request(crossing, target=crossing - age, offset=crossing % 8)
    last = directed[-1][0]
    timing.plan_poisson(2.0, last + 1, last + 300)
    bench.plan_pulses()
    await bench.run_until_crossing(last + 300)
    await bench.drain()
    await bench.check_registers()

    # the directed windows: some across the orbit wrap, some lost, some read and checked
    issued = {request.crossing: (request, evid) for _, request, evid in timing.issued}
    across_orbit = lost = read = 0
    for crossing, age in directed:
        request, evid = issued[crossing]
        accepted_bcid = timing.bcid_of(request.target)
        across_orbit += accepted_bcid > timing.bcid_of(crossing)
        fragments = collector.by_event.get((evid, accepted_bcid), {})
        if len(fragments) != DEFAULT.links:
            bench.error(f"accept in crossing {crossing} naming {age} back: {len(fragments)} fragments")
        for header in fragments.values():
            if header.flags & EV_WINDOW_LOST:
                lost += 1
            else:
                read += 1
            if age + 3 - 2 - delays[header.link] > RING_REACH and not header.flags & EV_WINDOW_LOST:
                bench.error(f"link {header.link} delay {delays[header.link]}: window starting {age + 3} back was not lost")
    dut._log.info(f"directed {directed}: {across_orbit} named across the orbit wrap, {read} windows read, {lost} lost")
    if across_orbit < 2 or read < DEFAULT.links * 3 or lost < DEFAULT.links:
        bench.error(f"{across_orbit} accepts across the orbit wrap, {read} windows read and {lost} lost, too few")

    # no row is BCID-mismatched, because every link sends its crossing's BCID, orbit wrap included
    for fragments in collector.by_event.values():
        for header in fragments.values():
            if header.flags & EV_BCID_MISMATCH:
                bench.error(f"link {header.link} evid 0x{header.evid:06x}: BCID-mismatch flag on a clean link")
    wraps = (model.crossing + 300) // ORBIT
    dut._log.info(f"{len(collector.by_event)} events over about {wraps} orbits")
    bench.expect_all_live()
    bench.finish(minimum_fragments=DEFAULT.links * 30)


def test_oldest_entry_across_wraps():
    run(
        "test_top_orbit_wrap",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=311,
        testcase="oldest_entry_across_wraps",
    )
