import cocotb

from model.rod_model import (
    EV_ACCEPTS_LOST,
    EV_EVID_JUMP,
    EV_RAW_DROPPED,
    EVID_MOD,
    REG_ACCEPTS_LOST,
    REG_LINK_RAW,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    BuildConfig,
    Header,
)
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import Fragments, MeetModel, meet, quiet

DEFAULT = BuildConfig()

HALF_RANGE = EVID_MOD // 2
WINDOWS = ((7, -3), (9, -4))

# links whose bank 1 records request raw samples on every channel
RAW_LINKS = (0, 1, 2, 3)
STARVED_LINK = 1


class Collector:
    def __init__(self, bench: Bench):
        self.bench = bench
        self.headers = []
        bench.daq.on_fragment = self.take

    def take(self, words, edge):
        self.headers.append((edge, Header.unpack(words[0])))
        self.bench.on_fragment(words, edge)


def set_thresholds(bench: Bench):
    for bank in (0, 1):
        for (link, _), coef in bench.coefs[bank].items():
            coef.threshold = -32768 if bank == 1 and link in RAW_LINKS else 32767


async def arm(bench: Bench, named: int, arms: list):
    await bench.write(REG_SWAP_EVID, named % EVID_MOD)
    await bench.write(REG_SWAP_CTRL, 1)
    arms.append((bench.edge, named % EVID_MOD))


def burst(bench: Bench, first: int, evids: list):
    # accepts on adjacent crossings, issued whatever busy says so that the event IDs stay planned
    for index, evid in enumerate(evids):
        bench.timing.request(first + index, evid=evid, offset=(index * 3) % 8, force=True)


def expected_banks(bench: Bench, arms: list) -> dict:
    # replay the swap rule over the queued accepts in order
    bank = 0
    armed = None
    pending = list(arms)
    banks = {}
    for event in bench.model.events:
        if event.queued is not True:
            continue
        while pending and pending[0][0] < event.edge:
            armed = pending.pop(0)[1]
        if armed is not None and (event.evid - armed) % EVID_MOD < HALF_RANGE:
            bank ^= 1
            armed = None
        banks[(event.evid, event.bcid)] = bank
    return banks


@cocotb.test()
async def swap_in_accept_bursts(dut):
    """Swaps named inside bursts of accepts on adjacent crossings, across the event ID wrap, over a jump and at the half-range limit."""
    scenario = Scenario(seed=307, crossings=2200, window=(7, 9), offset=(-3, -4), random_channels=0, raw_rate=2, raw_burst=600)
    bench = Bench(dut, scenario)
    collector = Collector(bench)
    bench.build_coefficients()
    set_thresholds(bench)
    bench.timing.next_evid = EVID_MOD - 6
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    arms = []

    # first swap named two past the event ID wrap, in the middle of a burst
    await arm(bench, 2, arms)
    crossing = bench.plan_from()
    start = timing.next_evid
    burst(bench, crossing, [(start + index) % EVID_MOD for index in range(10)])
    plan = [(crossing, 10)]

    # second swap named three ahead, which a jump of seven passes over
    crossing += 200
    second = (start + 10 + 3) % EVID_MOD
    burst(bench, crossing, [(start + 10 + index + (6 if index >= 2 else 0)) % EVID_MOD for index in range(8)])
    plan.append((crossing, 8))
    crossing += 200
    third_first = (start + 10 + 8 + 6) % EVID_MOD
    burst(bench, crossing, [(third_first + index) % EVID_MOD for index in range(8)])
    plan.append((crossing, 8))

    # with the swap named half the range ahead of the burst's first event ID, the burst stays on
    # its bank, and a later jump to the named event ID takes the swap
    crossing += 200
    fourth_first = (third_first + 8) % EVID_MOD
    far = (fourth_first + HALF_RANGE) % EVID_MOD
    burst(bench, crossing, [(fourth_first + index) % EVID_MOD for index in range(4)])
    burst(bench, crossing + 20, [far, (far + 1) % EVID_MOD])
    plan.append((crossing, 6))

    # a swap named behind the next event ID takes effect at once
    crossing += 200
    burst(bench, crossing, [(far + 2 + index) % EVID_MOD for index in range(6)])
    plan.append((crossing, 6))
    bench.plan_pulses()

    # each arm is written once the previous swap is done and before its burst
    await bench.run_until_crossing(plan[1][0] - 40)
    if model.active_bank != 1:
        bench.error("the first swap has not taken place before the second burst")
    await arm(bench, second, arms)

    await bench.run_until_crossing(plan[2][0] - 40)
    if model.active_bank != 0:
        bench.error("the swap over the event ID jump has not taken place")
    await bench.write(bench.link_address(STARVED_LINK, REG_LINK_RAW), 0)
    starved_from = timing.crossing + 2

    await bench.run_until_crossing(plan[3][0] - 40)
    await arm(bench, far, arms)
    await bench.run_until_crossing(plan[3][0] + 10)
    armed = await bench.read(REG_SWAP_CTRL)
    if not armed & 1:
        bench.error("the swap named half the range ahead took effect before the jump to it")

    await bench.run_until_crossing(plan[4][0] - 40)
    if model.active_bank != 1:
        bench.error("the swap at the half-range jump has not taken place")
    await arm(bench, (far + 2 - 40) % EVID_MOD, arms)

    await bench.run_until_crossing(plan[4][0] + 10)
    await bench.drain()
    await bench.check_registers()

    # bank and window of every fragment follow the rule replayed over the accepts
    banks = expected_banks(bench, arms)
    counts = [0, 0]
    for _, header in collector.headers:
        expected = banks.get((header.evid, header.bcid))
        if expected is None:
            bench.error(f"fragment of link {header.link} evid 0x{header.evid:06x} matches no queued accept")
            continue
        window, _ = WINDOWS[expected]
        if header.bank != expected or header.window != window:
            bench.error(f"link {header.link} evid 0x{header.evid:06x}: bank {header.bank} W {header.window}, expected bank {expected} W {window}")
        counts[expected] += 1

        # raw requests exist only on bank 1 of the raw links, and a link with no credit ships none
        if header.raw_mask and (header.bank != 1 or header.link not in RAW_LINKS):
            bench.error(f"link {header.link} evid 0x{header.evid:06x} bank {header.bank} shipped raw mask 0x{header.raw_mask:03x}")
        event = next((item for item in model.events if item.evid == header.evid and item.bcid == header.bcid), None)
        if header.link == STARVED_LINK and event is not None and event.crossing > starved_from and header.raw_mask:
            bench.error(f"link {STARVED_LINK} evid 0x{header.evid:06x} shipped raw mask 0x{header.raw_mask:03x} with a credit burst of zero")
        if header.bank == 1 and header.link == STARVED_LINK and event is not None and event.crossing > starved_from:
            if not header.flags & EV_RAW_DROPPED:
                bench.error(f"link {STARVED_LINK} evid 0x{header.evid:06x} lacks the raw-dropped flag with a credit burst of zero")

    # the swaps fell where the test placed them
    sequence = list(banks.values())
    changes = sum(1 for previous, current in zip(sequence, sequence[1:]) if previous != current)
    jumps = sum(1 for event in model.events if event.queued is True and event.evid_jump)
    dut._log.info(f"fragments by bank {counts}, bank sequence {sequence}, {changes} changes, {jumps} event ID jumps")
    if changes != 4 or len(sequence) != sum(length for _, length in plan):
        bench.error(f"{changes} bank changes over {len(sequence)} queued accepts, the test places 4 over {sum(length for _, length in plan)}")
    flagged = {header.evid for _, header in collector.headers if header.flags & EV_EVID_JUMP}
    if len(flagged) != jumps or jumps != 2:
        bench.error(f"{len(flagged)} event IDs carry the jump flag, {jumps} accepts jumped, the test plans 2")
    bench.expect_all_live()
    bench.finish(minimum_fragments=DEFAULT.links * 30)


@cocotb.test()
async def swap_named_at_a_dropped_accept(dut):
    """The accept that carries the named event ID finds the queue full, and the next queued one jumps back before it."""
    delays = [1] * DEFAULT.links
    delays[3] = 15
    scenario = Scenario(seed=313, crossings=1600, window=(7, 9), offset=(-3, -4), delays=delays)
    bench = Bench(dut, scenario)
    collector = Collector(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # sixteen accepts that name their own crossing fill the queue, because link 3 writes their
    # last rows 19 crossings later. the next two, the first with the named event ID, are dropped.
    crossing = bench.plan_from()
    named = (timing.next_evid + 16) % EVID_MOD
    for index in range(18):
        timing.request(crossing + index, target=crossing + index, evid=(named - 16 + index) % EVID_MOD, force=True)
    back = crossing + 400
    timing.request(back, evid=(named - 40) % EVID_MOD, force=True)
    timing.request(back + 20, evid=(named + 10) % EVID_MOD, force=True)
    bench.plan_pulses()
    await bench.run_until_crossing(crossing - 20)
    await bench.write(REG_SWAP_EVID, named)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.run_until_crossing(crossing + 30)
    await quiet(bench)
    if timing.crossing >= back - 4:
        bench.error(f"the queue drained only by crossing {timing.crossing}, too late for the accept in {back}")
    armed = await bench.read(REG_SWAP_CTRL)
    if not armed & 1:
        bench.error("the swap took effect at an accept that the full queue dropped")
    await bench.run_until_crossing(back + 30)
    await quiet(bench)
    lost = await bench.read(REG_ACCEPTS_LOST)
    await bench.check_registers()

    # the accept that jumps back keeps bank 0 and carries the accepts-lost flag, the next takes bank 1
    expected = {(named - 40) % EVID_MOD: (0, True), (named + 10) % EVID_MOD: (1, False)}
    expected.update({(named - 16 + index) % EVID_MOD: (0, False) for index in range(16)})
    seen = {}
    for _, header in collector.headers:
        seen.setdefault(header.evid, set()).add((header.bank, bool(header.flags & EV_ACCEPTS_LOST)))
    for evid, outcome in expected.items():
        if seen.get(evid) != {outcome}:
            bench.error(f"evid 0x{evid:06x}: fragments with bank and accepts-lost flag {sorted(seen.get(evid, []))}, expected {outcome}")
    for evid in (named, (named + 1) % EVID_MOD):
        if evid in seen:
            bench.error(f"evid 0x{evid:06x} was dropped on a full queue and still sent fragments")
    if lost != 2:
        bench.error(f"ACCEPTS_LOST is {lost}, two accepts found the queue full")
    bench.finish(minimum_fragments=DEFAULT.links * 18)


@cocotb.test()
async def swap_evid_rewritten_while_armed(dut):
    """SWAP_EVID written again while the swap is armed: the swap follows the value in the register."""
    scenario = Scenario(seed=317, crossings=1600, window=(7, 9), offset=(-3, -4))
    bench = Bench(dut, scenario)
    collector = Collector(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    # armed far ahead, then moved to the fourth accept of a run of eight
    crossing = bench.plan_from()
    start = timing.next_evid
    for index in range(8):
        timing.request(crossing + 4 * index, evid=(start + index) % EVID_MOD, force=True)
    await bench.write(REG_SWAP_EVID, (start + 5000) % EVID_MOD)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.run_until_crossing(crossing - 30)
    await bench.write(REG_SWAP_EVID, (start + 3) % EVID_MOD)

    # armed again towards bank 0 far ahead, then moved behind the accepts already sent
    later = crossing + 100
    for index in range(4):
        timing.request(later + 4 * index, evid=(start + 8 + index) % EVID_MOD, force=True)
    bench.plan_pulses()
    await bench.run_until_crossing(later - 40)
    await bench.write(REG_SWAP_EVID, (start + 9000) % EVID_MOD)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.run_until_crossing(later - 20)
    await bench.write(REG_SWAP_EVID, start % EVID_MOD)
    await bench.run_until_crossing(later + 20)
    await quiet(bench)
    await bench.check_registers()

    expected = {(start + index) % EVID_MOD: int(3 <= index < 8) for index in range(12)}
    seen = {}
    for _, header in collector.headers:
        seen.setdefault(header.evid, set()).add(header.bank)
    for evid, bank in expected.items():
        if seen.get(evid) != {bank}:
            bench.error(f"evid 0x{evid:06x}: banks {sorted(seen.get(evid, []))}, expected {bank}")
    if model.active_bank != 0:
        bench.error("the second swap did not take place")
    bench.finish(minimum_fragments=DEFAULT.links * 12)


@cocotb.test()
async def swap_evid_write_meets_accept(dut):
    """SWAP_EVID moved onto an accept's event ID while armed, with the accept from before the setup cycle to after completion."""
    scenario = Scenario(seed=331, crossings=2400, latency=24, window=(7, 9), offset=(-3, -4))
    bench = Bench(dut, scenario)
    bench.model = MeetModel(bench.config)
    fragments = Fragments(bench)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    await bench.run_until_crossing(bench.plan_from())

    results = []
    for shift in (-12, -2, -1, 0, 1, 2, 3, 4, 12):
        bank = model.active_bank
        await bench.write(REG_SWAP_EVID, (timing.next_evid + 5000) % EVID_MOD)
        await bench.write(REG_SWAP_CTRL, 1)

        # the accept carries the event ID that the write names, so only a write before it swaps at it
        meeting = await meet(bench, REG_SWAP_EVID, timing.next_evid, shift)
        follow = timing.crossing + 6
        timing.request(follow, force=True)
        await bench.run_until_crossing(follow + 1)
        follow_evid = timing.issued[-1][2]
        follow_target = timing.issued[-1][1].target
        await quiet(bench)

        banks = {header.bank for header, _ in fragments.of_accept(bench, meeting.evid, meeting.target).values()}
        following = {header.bank for header, _ in fragments.of_accept(bench, follow_evid, follow_target).values()}
        if banks != {bank ^ meeting.after} or following != {bank ^ 1}:
            bench.error(f"SWAP_EVID, {meeting.describe()}: banks {sorted(banks)} then {sorted(following)}, the bank before was {bank}")
        results.append((meeting.accept - meeting.done, sorted(banks)))
    dut._log.info(f"accept from the write's completion and the bank it took: {results}")
    bench.finish(minimum_fragments=bench.config.links * 18)


def test_swap_evid_write_meets_accept():
    run(
        "test_top_swap_burst",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=331,
        testcase="swap_evid_write_meets_accept",
    )


def test_swap_evid_rewritten_while_armed():
    run(
        "test_top_swap_burst",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=317,
        testcase="swap_evid_rewritten_while_armed",
    )


def test_swap_named_at_a_dropped_accept():
    run(
        "test_top_swap_burst",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=313,
        testcase="swap_named_at_a_dropped_accept",
    )


def test_swap_in_accept_bursts():
    run(
        "test_top_swap_burst",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=307,
        testcase="swap_in_accept_bursts",
    )
