import cocotb
import pytest

from jtp.model.jtp_model import QUEUE_DEPTH, REG_ACCEPTS_LOST, REG_BUSY_LEVEL, REG_STATUS, REG_STICKY, STICKY_LOST
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp

# processing starts 15 crossings after the accepted one, so no record is written and no entry is
# taken while the sixteen accepts of a burst arrive
ALIGN = 15
AGE_MARGIN = 64
DEFAULT_LEVEL = 12
POSITIONS = range(8)

# accepts the trigger sends while busy_o is low after the level is reached, before it gives up
SPARE = 2


class AllowanceTrigger:
    # after the accept that reaches the busy level, one accept in the strobe cycle of every later
    # crossing until the allowance is used; accepts in a cycle with busy_o high count against it

    def __init__(self, bench: JtpBench):
        self.timing = bench.timing
        self.step = self.timing.step
        self.timing.step = self.wrapped
        self.busy = {}
        self.level_crossing = None
        self.level_cycle = None
        self.allowance = 0
        self.counted = 0
        self.uncounted = 0
        self.last_cycle = None
        self.done = True

    def arm(self, level_crossing: int, allowance: int):
        self.level_crossing = level_crossing
        self.level_cycle = None
        self.allowance = allowance
        self.counted = 0
        self.uncounted = 0
        self.last_cycle = None
        self.done = False

    def wrapped(self, cycle: int, busy: bool):
        timing = self.timing
        self.busy[cycle] = int(busy)
        signals = self.step(cycle, busy)
        strobe, strobe_bcid, strobe_evid, accept, _, _ = signals
        if self.done:
            return signals
        if accept and timing.crossing == self.level_crossing:
            self.level_cycle = cycle
            self.last_cycle = cycle
            return signals
        if self.level_cycle is None or not strobe or timing.strobe_cycle != cycle:
            return signals

        if busy and self.counted == self.allowance or not busy and self.uncounted == SPARE:
            self.done = True
            return signals
        if busy:
            self.counted += 1
        else:
            self.uncounted += 1
        self.done = busy and self.counted == self.allowance
        self.last_cycle = cycle
        evid = timing.next_evid
        timing.issued.append((cycle, None, evid))
        timing.next_evid = (evid + 1) & 0xFFFFFF
        return strobe, strobe_bcid, strobe_evid, 1, timing.bcid_of(timing.crossing), evid


async def burst(bench: JtpBench, trigger: AllowanceTrigger, level: int, position: int):
    # level accepts on consecutive crossings with the output stopped, the last of them in the
    # given cycle of its crossing, then the trigger's whole allowance
    timing = bench.timing
    model = bench.model
    case = f"level {level}, level reached in cycle {position} of its crossing"
    if model.busy_level != level:
        await bench.write(REG_BUSY_LEVEL, level | AGE_MARGIN << 16)
    entries_before = len(model.entries)
    issued_before = len(timing.issued)
    lost_before = await bench.read(REG_ACCEPTS_LOST)

    first = bench.plan_from(3)
    last = first + level - 1
    for crossing in range(first, last):
        timing.request(crossing, crossing, offset=bench.rng.randrange(8))
    timing.request(last, last, offset=position)
    trigger.arm(last, QUEUE_DEPTH - level)
    bench.sink.hold(bench.cycle, 1 << 40)
    await bench.wait_until(lambda: trigger.done, 8 * (level + 24), f"the end of the burst ({case})")
    await bench.wait_cycles(8)
    await bench.read(REG_STATUS)
    bench.sink.holds = []
    await bench.drain()

    # busy_o rises in the cycle after the accept that reaches the level and stays up
    reached = trigger.level_cycle
    if reached is None:
        bench.error(f"{case}: the accept that reaches the level was never sent")
        return
    if trigger.busy[reached]:
        bench.error(f"{case}: busy_o high in cycle {reached} of the accept that reaches the level")
    late = [cycle for cycle in range(reached + 1, max(trigger.last_cycle, reached + 1) + 1) if not trigger.busy[cycle]]
    if late:
        bench.error(f"{case}: accept in cycle {reached}, busy_o low in cycles {late[:8]}")

    # no accept lost, and a whole fragment for every one
    lost = await bench.read(REG_ACCEPTS_LOST) - lost_before
    sticky = await bench.read(REG_STICKY)
    if lost or sticky >> STICKY_LOST & 1:
        bench.error(f"{case}: {lost} accepts lost, STICKY 0x{sticky:x}")
        await bench.write(REG_STICKY, 1 << STICKY_LOST)
    sent = len(timing.issued) - issued_before
    entries = model.entries[entries_before:]
    outcomes = [entry.outcome for entry in entries]
    if sent != QUEUE_DEPTH + trigger.uncounted or len(entries) != sent or outcomes != ["full"] * sent:
        bench.error(f"{case}: {sent} accepts sent, {len(entries)} queued, outcomes {outcomes}")
    bench.dut._log.info(
        f"{case}: accept in cycle {reached}, {sent} accepts, {trigger.counted} while busy_o was high, "
        f"{trigger.uncounted} after it while low, {lost} lost"
    )


async def start_bench(dut, seed: int) -> tuple[JtpBench, AllowanceTrigger]:
    scenario = Scenario(seed=seed, align=ALIGN, delays=[(seed + link) % 8 for link in range(16)], honor_busy=False, towers=True)
    bench = JtpBench(dut, scenario)
    trigger = AllowanceTrigger(bench)
    await bench.bring_up()
    await bench.run_until_crossing(bench.timing.crossing + ALIGN + 4)
    return bench, trigger


@cocotb.test()
async def level_positions(dut):
    # the accept that reaches the default level in every cycle of its crossing
    bench, trigger = await start_bench(dut, 301)
    for position in POSITIONS:
        await burst(bench, trigger, DEFAULT_LEVEL, position)
    await bench.check_counters()
    bench.finish(minimum_fragments=QUEUE_DEPTH * len(POSITIONS))


@cocotb.test()
async def other_levels(dut):
    # a lower and a higher level, and a level of a full queue, which leaves no allowance
    bench, trigger = await start_bench(dut, 303)
    cases = [(9, 7), (9, 2), (15, 7), (15, 0), (16, 7), (16, 5)]
    for level, position in cases:
        await burst(bench, trigger, level, position)
    await bench.check_counters()
    bench.finish(minimum_fragments=QUEUE_DEPTH * len(cases))


@pytest.mark.parametrize("testcase", ["level_positions", "other_levels"])
def test_busy_allowance(testcase):
    run_jtp("test_jtp_top_busy_allowance", testcase, DEFAULT)


@pytest.mark.parametrize("testcase", ["level_positions", "other_levels"])
def test_busy_allowance_8_links(testcase):
    run_jtp("test_jtp_top_busy_allowance", testcase, LINKS_8)
