import cocotb
import pytest

from jtp.model.jtp_model import (
    CTRL_ENABLE,
    CTRL_TOWERS,
    LINK_CLEAN,
    LINK_CTRL,
    REG_CTRL,
    REG_STATUS,
    REG_STICKY,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
)
from jtp.tb.bench import JtpBench, Scenario
from jtp.tb.drivers import EVID_MASK
from jtp_top import DEFAULT, LINKS_8, run_jtp
from tb.apb_driver import ApbTransfer

# BCID and event ID offsets that an ignored strobe carries against the strobe before it
IGNORED_BCID_STEP = 5
IGNORED_EVID_STEP = 0x1111


class IgnoredStrobes:
    # an ignored strobe carries its own BCID and event ID, and chosen accepts carry the event ID
    # that the ignored strobe showed, which the block must not take as announced

    def __init__(self, bench: JtpBench):
        self.bench = bench
        self.timing = bench.timing
        self.step = self.timing.step
        self.shown = None
        self.use_shown = set()
        self.ignored_cycles = []
        self.timing.step = self.wrapped

    def wrapped(self, cycle: int, busy: bool):
        timing = self.timing
        double = timing.double_cycle == cycle and timing.next_strobe != cycle
        strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid = self.step(cycle, busy)
        if double and strobe:
            strobe_bcid = (strobe_bcid + IGNORED_BCID_STEP) % timing.orbit
            strobe_evid = (strobe_evid + IGNORED_EVID_STEP) & EVID_MASK
            self.shown = strobe_evid
            self.ignored_cycles.append(cycle)
        if accept and timing.crossing in self.use_shown and self.shown is not None:
            accept_evid = self.shown
            issued_cycle, request, _ = timing.issued[-1]
            timing.issued[-1] = (issued_cycle, request, accept_evid)
            timing.next_evid = (accept_evid + 1) & EVID_MASK
        return strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid


def jumps(bench: JtpBench) -> dict:
    entries = bench.model.old_entries + bench.model.entries
    return {flag: sum(1 for entry in entries if entry.jump == flag) for flag in (False, True)}


@cocotb.test()
async def strobe_runs(dut):
    # runs of three and five strobes in consecutive cycles, of which the first, third and fifth
    # are taken, with accepts in the cycles of the ignored strobes and of the strobes after them;
    # the ignored strobes carry a BCID and an event ID of their own
    bench = JtpBench(dut, Scenario(seed=201, ready_probability=0.8))
    bench.check_sent = False
    ignored = IgnoredStrobes(bench)
    await bench.bring_up()
    timing = bench.timing
    align = bench.scenario.align
    crossing = bench.plan_from(8)
    for round in range(8):
        length = 3 if round % 2 == 0 else 5
        timing.irregular(crossing, period=2)
        timing.double(crossing)
        if length == 5:
            timing.irregular(crossing + 1, period=2)
            timing.double(crossing + 1)
        # an accept in the ignored strobe's cycle, one in the strobe after it, and one later in
        # the next crossing, for crossings on both sides of the cut one
        timing.request(crossing, crossing - align - round % 3, offset=1)
        timing.request(crossing + 1, crossing - align + 1, offset=0)
        timing.request(crossing + 2, crossing - align, offset=3 + round % 5)
        if round % 4 in (1, 2):
            # accepts that carry the ignored strobe's event ID are jumps
            ignored.use_shown |= {crossing, crossing + 1}
        crossing += 12
    # an ignored strobe after a regular strobe, whose BCID step the next strobe is judged by
    for round in range(4):
        timing.double(crossing)
        timing.request(crossing, crossing - 2, offset=1 + round)
        if round % 2:
            ignored.use_shown.add(crossing)
        crossing += 6
    await bench.run_until_crossing(crossing + 40)
    await bench.drain()
    await bench.check_counters()
    await bench.read(REG_STICKY)
    counts = jumps(bench)
    if len(ignored.ignored_cycles) != 16 or not counts[True] or not counts[False]:
        bench.error(f"{len(ignored.ignored_cycles)} ignored strobes, accepts without and with a jump {counts}")
    bench.finish(minimum_fragments=24)


@cocotb.test()
async def writes_at_ignored_strobes(dut):
    # a link enable, the global enable and the swap arm completing in the cycles around an
    # ignored strobe: the ignored strobe opens no crossing, so a link enabled in its cycle gets
    # the first usable crossing of the crossing still open, and the swap waits for its BCID
    bench = JtpBench(dut, Scenario(seed=205, delays=[link % 3 for link in range(16)], ready_probability=0.9))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    met = [set(), set(), set()]
    for round, offset in enumerate([0, 1, 2] * 3):
        link = (5 * round) % bench.config.links
        address = bench.link_address(link, LINK_CTRL)
        await bench.write(address, 0x4 | bench.delays[link] << 8)
        crossing = timing.crossing + 2
        timing.double(crossing)
        timing.request(crossing + 1, crossing - 1, offset=round % 8)
        await bench.run_until_crossing(crossing - 1)
        strobe = timing.strobe_cycle + 8 * (crossing - timing.crossing)
        kind = round // 3
        if kind == 0:
            transfer = await bench.transfer_at(strobe + offset, True, address, 0x5 | bench.delays[link] << 8)
        elif kind == 1:
            await bench.write(address, 0x5 | bench.delays[link] << 8)
            await bench.write(REG_CTRL, CTRL_TOWERS)
            transfer = await bench.transfer_at(strobe + offset, True, REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
        else:
            await bench.write(address, 0x5 | bench.delays[link] << 8)
            await bench.write(REG_SWAP_BCID, (timing.bcid_of(crossing + 1) - model.align) % timing.orbit)
            transfer = await bench.transfer_at(strobe + offset, True, REG_SWAP_CTRL, 1)
        met[kind].add(transfer.edge - strobe)
        await bench.read(bench.link_address(link, LINK_CLEAN))
        await bench.read(REG_STATUS)
        await bench.run_until_crossing(crossing + 12)
    await bench.drain()
    await bench.check_counters()
    bench.dut._log.info(f"writes completed at {met} cycles from the taken strobe before the ignored one")
    if not all(1 in cycles for cycles in met):
        bench.error(f"writes completed at {met} cycles from the taken strobe, not all in the ignored one's")
    bench.finish(minimum_fragments=9)


async def enable_then_accepts(bench: JtpBench, bcids: list[int], strobe_gap: int):
    # the global enable is written while no strobe has come since reset, then accepts come before
    # the first strobe, in its cycle, in the ignored strobe's cycle right after it and in the
    # strobe after that; the first three strobes are in consecutive cycles
    timing = bench.timing
    await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    start = bench.cycle + 2
    for index, bcid in enumerate(bcids):
        bench.injected[start + 2 * index] = {"accept": (bcid, bench.rng.randrange(1 << 24))}
    first_strobe = start + 2 * len(bcids) + strobe_gap
    first = timing.crossing + 1
    timing.irregular(first, period=2)
    timing.double(first)
    bench.injected[first_strobe] = {"accept": (timing.bcid_of(first), bench.rng.randrange(1 << 24))}
    bench.injected[first_strobe + 1] = {"accept": (timing.bcid_of(first) - 1 if timing.bcid_of(first) else timing.orbit - 1, timing.next_evid)}
    bench.injected[first_strobe + 2] = {"accept": (timing.bcid_of(first), timing.next_evid)}
    timing.start(first_strobe)
    for crossing in range(first + 2, first + 40, 3):
        timing.request(crossing, crossing - bench.rng.randrange(0, 10), force=True)
    await bench.run_until_crossing(first + 50)


def early_bcids(orbit: int, align: int) -> list[int]:
    # before the first strobe K and B are zero and F is 1 - A: BCID 0 names crossing 0, the
    # BCIDs just below the orbit name crossings -1 to -A - 1, and BCID 5 is 3559 crossings old
    return [0] + [orbit - step for step in range(1, align + 3)] + [5]


@cocotb.test()
async def accepts_before_first_strobe(dut):
    # after power-up, and again after a reset in mid-traffic with the enable written in the first
    # cycle after it, accepts come before the first strobe while the block is enabled
    bench = JtpBench(dut, Scenario(seed=203, delays=[0] * 16, ready_probability=0.9))
    ignored = IgnoredStrobes(bench)
    await bench.start()
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    await bench.configure_links()
    orbit = bench.scenario.orbit
    align = bench.scenario.align
    await enable_then_accepts(bench, early_bcids(orbit, align), strobe_gap=3)
    await bench.drain()
    await bench.check_counters()
    before_reset = len(bench.model.entries)

    # reset under traffic and backpressure, with the strobes stopped through it
    first = bench.plan_from(2)
    bench.timing.plan_poisson(8.0, first, first + 80, latency=8, spread=6)
    bench.sink.ready_probability = 0.4
    await bench.run_until_crossing(first + 40)
    bench.sink.hold(bench.cycle, bench.cycle + 8 * 20)
    await bench.run_until_crossing(first + 60)
    bench.timing.requests = {}
    bench.timing.stop()

    def enable_at_once(cycle: int):
        bench.apb.queue.append(ApbTransfer(True, REG_CTRL, CTRL_ENABLE | CTRL_TOWERS))

    bench.reset_hooks.append(enable_at_once)
    bench.assert_reset(3)
    await bench.wait_cycles(4)
    await bench.wait_until(lambda: not bench.in_reset, 64, "the end of reset")
    bench.reset_hooks = []
    bench.sink.holds = []
    bench.sink.ready_probability = 0.9
    await bench.wait_cycles(3)
    await bench.configure_links()
    await enable_then_accepts(bench, early_bcids(orbit, align)[::-1], strobe_gap=0)
    await bench.drain()
    await bench.check_counters()

    outcomes = [entry.outcome for entry in bench.model.old_entries[:before_reset] + bench.model.entries]
    cut = sum(1 for entry in bench.model.old_entries if entry.outcome == "reset")
    bench.dut._log.info(f"outcomes {outcomes}, {cut} accepts cut by the reset, {len(ignored.ignored_cycles)} ignored strobes")
    if "expired" not in outcomes or "full" not in outcomes or not cut or len(ignored.ignored_cycles) != 2:
        bench.error(f"outcomes {outcomes}, {cut} accepts cut by the reset and {len(ignored.ignored_cycles)} ignored strobes miss the purpose")
    bench.finish(minimum_fragments=20)


@pytest.mark.parametrize("testcase", ["strobe_runs", "writes_at_ignored_strobes", "accepts_before_first_strobe"])
def test_strobes(testcase):
    run_jtp("test_jtp_top_strobes", testcase, DEFAULT)


def test_strobes_8_links():
    run_jtp("test_jtp_top_strobes", "strobe_runs", LINKS_8)
