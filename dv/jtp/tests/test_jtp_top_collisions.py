import cocotb
import pytest

from jtp.model.jtp_model import (
    BANK_BASE,
    BANK_STRIDE,
    COUNTERS,
    CTRL_CLEAR,
    CTRL_ENABLE,
    CTRL_TOWERS,
    REG_CTRL,
    REG_EVID_MISMATCH,
    REG_INVALID,
    REG_ORBIT,
    REG_STATUS,
    REG_STICKY,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
    REG_TIMING_ERRORS,
)
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp

# completing cycles tried around each event
OFFSETS = range(-3, 7)


@cocotb.test()
async def sticky_and_counters(dut):
    # a write-1-to-clear of the sticky bits, a counter clear and counter reads completing in
    # every cycle around the events that set and count them: an early strobe (timing error) and
    # an accept with an event ID jump
    bench = JtpBench(dut, Scenario(seed=211, ready_probability=0.9))
    await bench.bring_up()
    timing = bench.timing
    ctrl = CTRL_ENABLE | CTRL_TOWERS
    offsets = {"clear": set(), "sticky": set(), "read": set(), "jump": set()}
    for offset in OFFSETS:
        for kind in ("sticky", "clear", "read"):
            # the strobe after crossing comes a cycle early
            crossing = timing.crossing + 2
            timing.irregular(crossing, period=7)
            await bench.run_until_crossing(crossing)
            strobe = timing.strobe_cycle + 7
            if kind == "sticky":
                transfer = await bench.transfer_at(strobe + offset, True, REG_STICKY, 0x7)
            elif kind == "clear":
                transfer = await bench.transfer_at(strobe + offset, True, REG_CTRL, ctrl | CTRL_CLEAR)
            else:
                transfer = await bench.transfer_at(strobe + offset, False, REG_TIMING_ERRORS)
            offsets[kind].add(transfer.edge - strobe)
            await bench.wait_cycles(12)
            await bench.read(REG_STICKY)
            await bench.read(REG_TIMING_ERRORS)
            await bench.read(REG_INVALID)

        # an accept whose event ID differs from the announced one
        crossing = timing.crossing + 2
        await bench.run_until_crossing(crossing)
        accept = timing.strobe_cycle + 3
        bench.injected[accept] = {"accept": (timing.bcid_of(crossing - 1), timing.next_evid ^ 0x800000)}
        transfer = await bench.transfer_at(accept + offset, True, REG_STICKY, 0x4)
        offsets["jump"].add(transfer.edge - accept)
        await bench.wait_cycles(12)
        await bench.read(REG_STICKY)
        await bench.read(REG_EVID_MISMATCH)
    await bench.drain()
    for address in COUNTERS:
        await bench.read(address)
    await bench.read(REG_STICKY)
    bench.dut._log.info(f"completing cycles against the event {dict((kind, sorted(values)) for kind, values in offsets.items())}")
    for kind, values in offsets.items():
        if 0 not in values:
            bench.error(f"no {kind} transfer completed in the cycle of its event: {sorted(values)}")
    bench.finish(minimum_fragments=len(OFFSETS))


@cocotb.test()
async def orbit_writes_at_wrap(dut):
    # ORBIT changes between 100 and 99 completing around the strobe of BCID 2, with an accept
    # for BCID 97 in that strobe's cycle: the processed BCID, the row BCID checks and the
    # accept's distance all wrap with the orbit in force
    bench = JtpBench(dut, Scenario(seed=215, orbit=100, first_bcid=60, ready_probability=0.9, towers=True))
    await bench.bring_up()
    timing = bench.timing
    orbits = [99, 100]
    met = 0
    for round, offset in enumerate(range(-2, 3)):
        orbit = orbits[round % 2]
        crossing = timing.crossing + 2
        while timing.bcid_of(crossing) != 2:
            crossing += 1
        await bench.run_until_crossing(crossing - 2)
        strobe = timing.strobe_cycle + 8 * (crossing - timing.crossing)
        bench.injected[strobe] = {"accept": (97, timing.next_evid)}
        timing.request(crossing + 1, crossing - 2, offset=0)
        transfer = await bench.transfer_at(strobe + offset, True, REG_ORBIT, orbit)
        timing.orbit = orbit
        met += transfer.edge == strobe
        await bench.read(REG_ORBIT)
    await bench.run_until_crossing(timing.crossing + 20)
    await bench.drain()
    await bench.check_counters()
    if not met:
        bench.error("no ORBIT write completed in the cycle of its strobe")
    bench.finish(minimum_fragments=10)


@cocotb.test()
async def ctrl_writes_at_accepts(dut):
    # the global enable and the tower-readout bit change in writes completing around an accept:
    # the accept sees the value written in its own cycle
    bench = JtpBench(dut, Scenario(seed=217, ready_probability=0.9, towers=False))
    await bench.bring_up()
    timing = bench.timing
    met = 0
    settings = [(CTRL_ENABLE | CTRL_TOWERS, CTRL_ENABLE), (CTRL_ENABLE, CTRL_ENABLE | CTRL_TOWERS), (CTRL_ENABLE, 0), (0, CTRL_ENABLE)]
    for round, (before, after) in enumerate(settings * 3):
        offset = round // len(settings) - 1
        await bench.write(REG_CTRL, before)
        crossing = timing.crossing + 2
        await bench.run_until_crossing(crossing - 1)
        accept = timing.strobe_cycle + 8 + 4
        bench.injected[accept] = {"accept": (timing.bcid_of(crossing - 2), timing.next_evid)}
        transfer = await bench.transfer_at(accept + offset, True, REG_CTRL, after)
        met += transfer.edge == accept
        await bench.run_until_crossing(crossing + 2)
        await bench.write(REG_CTRL, CTRL_ENABLE)
        await bench.run_until_crossing(timing.crossing + 8)
    await bench.drain()
    await bench.check_counters()
    if not met:
        bench.error("no write completed in the cycle of its accept")
    bench.finish(minimum_fragments=4)


async def swap_rounds(bench: JtpBench, offsets: list[int], kind: str = "arm") -> int:
    # per round the idle bank gets new seeds and a swap is armed for the crossing whose processing
    # the fourth strobe from now starts; then a second arming write, a write of SWAP_BCID that
    # names another crossing or a write clearing the global enable completes at the offset from
    # that strobe, and accepts in that strobe's cycle name the swapped crossing and the one
    # before it
    timing = bench.timing
    model = bench.model
    align = model.align
    met = 0
    for round, offset in enumerate(offsets):
        idle = 1 - model.active_bank
        await bench.wait_until(lambda: not model.armed, 8 * 40, "the end of the arm")
        await bench.wait_bank_writable(idle)
        await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x04, 1 + round * 37 % 300)
        await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x00, 1 + round % 20)
        crossing = timing.crossing + 4
        target = (timing.bcid_of(crossing) - align) % timing.orbit
        await bench.write(REG_SWAP_BCID, target)
        await bench.write(REG_SWAP_CTRL, 1)
        swap_strobe = timing.strobe_cycles[timing.crossing] + 8 * (crossing - timing.crossing)
        timing.request(crossing, crossing - align, offset=0)
        if round % 2:
            timing.request(crossing + 1, crossing - align, offset=0)
        else:
            timing.request(crossing + 1, crossing - align - 1, offset=round % 8)
        if kind == "arm":
            transfer = await bench.transfer_at(swap_strobe + offset, True, REG_SWAP_CTRL, 1)
        elif kind == "bcid":
            transfer = await bench.transfer_at(swap_strobe + offset, True, REG_SWAP_BCID, (target + 5) % timing.orbit)
        else:
            transfer = await bench.transfer_at(swap_strobe + offset, True, REG_CTRL, CTRL_TOWERS)
            await bench.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
        met += transfer.edge == swap_strobe
        await bench.read(REG_SWAP_CTRL)
        await bench.read(REG_STATUS)
        await bench.wait_cycles(8 * 2)
        await bench.read(REG_SWAP_CTRL)
    await bench.wait_until(lambda: not model.armed, 8 * 40, "the end of the arm")
    return met


def swap_bench(dut) -> JtpBench:
    # a short orbit, so that a swap armed again after the strobe is made one orbit later
    return JtpBench(dut, Scenario(seed=213, orbit=24, first_bcid=20, ready_probability=0.8, towers=True))


@cocotb.test()
async def swap_meets_arm(dut):
    # second arming writes that complete up to the cycle of the swap's strobe: one swap, and the
    # arm is clear afterwards
    bench = swap_bench(dut)
    await bench.bring_up()
    met = await swap_rounds(bench, [offset for offset in OFFSETS if offset <= 0] * 2)
    await bench.drain()
    await bench.check_counters()
    if not met:
        bench.error("no arming write completed in the cycle of the swap")
    bench.finish(minimum_fragments=8)


def near_swap_test(kind: str, offset: int):
    # one round only, because a swap that the model and the block make differently leaves their
    # banks apart for the rest of the test
    async def body(dut):
        bench = swap_bench(dut)
        await bench.bring_up()
        await swap_rounds(bench, [offset], kind)
        await bench.wait_cycles(8 * 30)
        await bench.read(REG_SWAP_CTRL)
        await bench.read(REG_STATUS)
        await bench.drain()
        await bench.check_counters()
        # an accept made while the enable is clear is ignored
        bench.finish(minimum_fragments=1 if kind == "disable" else 2)

    return cocotb.test(name=near_swap_name(kind, offset))(body)


def near_swap_name(kind: str, offset: int) -> str:
    return f"{kind}_near_swap_{'before' if offset < 0 else 'after'}_{abs(offset)}"


NEAR_SWAP = (
    [("arm", offset) for offset in (1, 2, 3)]
    + [("bcid", offset) for offset in (-1, 0, 1, 2, 3)]
    + [("disable", offset) for offset in (-1, 0, 1, 2)]
)
for _kind, _offset in NEAR_SWAP:
    globals()[near_swap_name(_kind, _offset)] = near_swap_test(_kind, _offset)

@pytest.mark.parametrize("testcase", ["sticky_and_counters", "orbit_writes_at_wrap", "ctrl_writes_at_accepts", "swap_meets_arm"])
def test_collisions(testcase):
    run_jtp("test_jtp_top_collisions", testcase, DEFAULT)


@pytest.mark.parametrize("kind,offset", NEAR_SWAP)
def test_writes_near_swap(kind, offset):
    run_jtp("test_jtp_top_collisions", near_swap_name(kind, offset), DEFAULT)


def test_collisions_8_links():
    run_jtp("test_jtp_top_collisions", "swap_meets_arm", LINKS_8)
