import cocotb
import pytest

from jtp.model.jtp_model import LINK_CLEAN, LINK_CTRL, LINK_HEALTH, LINK_STATUS, LINK_STUCK, REG_LIVE
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp

OFFSETS = range(-1, 4)

LINK = 6


async def read_link(bench: JtpBench, link: int):
    await bench.read(bench.link_address(link, LINK_STATUS))
    await bench.read(bench.link_address(link, LINK_CLEAN))
    await bench.read(REG_LIVE)


@cocotb.test()
async def force_meets_rejoin(dut):
    # a forced link rejoins at the first strobe after force-quarantine is cleared, since its clean
    # run is long; force-quarantine is set again by a write completing around that strobe
    bench = JtpBench(dut, Scenario(seed=251, delays=[0] * 16, rejoin_count=2, ready_probability=0.9))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    address = bench.link_address(LINK, LINK_CTRL)
    offsets = set()
    for round, offset in enumerate(list(OFFSETS) * 2):
        await bench.write(address, 0x7)
        await bench.run_until_crossing(timing.crossing + 4)
        crossing = timing.crossing + 2
        await bench.run_until_crossing(crossing - 1)
        strobe = timing.strobe_cycle + 8
        # the clear completes three cycles after a strobe, so the next strobe rejoins the link
        await bench.transfer_at(strobe - 5, True, address, 0x5)
        transfer = await bench.transfer_at(strobe + offset, True, address, 0x7)
        offsets.add(transfer.edge - strobe)
        timing.request(crossing + 1, crossing - model.align + round % 3, offset=round % 8)
        await read_link(bench, LINK)
        await bench.write(address, 0x5)
        await bench.run_until_crossing(timing.crossing + model.align + 4)
        await read_link(bench, LINK)
    await bench.drain()
    await bench.check_counters()
    bench.dut._log.info(f"forcing writes completed at {sorted(offsets)} cycles from the rejoining strobe")
    if 0 not in offsets or 1 not in offsets:
        bench.error(f"forcing writes completed at {sorted(offsets)} from the rejoining strobe")
    bench.finish(minimum_fragments=len(OFFSETS) * 2)


@cocotb.test()
async def disable_meets_quarantine(dut):
    # one errored crossing takes the score to the limit and quarantines the link at the strobe
    # that closes its interval; a write clearing the link's enable completes around that strobe
    bench = JtpBench(dut, Scenario(seed=253, delays=[0] * 16, weight=16, error_limit=16, rejoin_count=3, ready_probability=0.9))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    address = bench.link_address(LINK, LINK_CTRL)
    offsets = set()
    for round, offset in enumerate(list(OFFSETS) * 2):
        crossing = timing.crossing + 3
        fault = "frame_error" if round % 2 == 0 else "drop"
        bench.links.faults[LINK].planned[crossing] = fault
        await bench.run_until_crossing(crossing)
        strobe = timing.strobe_cycle + 8
        transfer = await bench.transfer_at(strobe + offset, True, address, 0x4)
        offsets.add(transfer.edge - strobe)
        timing.request(crossing + 2, crossing - model.align + 2, offset=3)
        await read_link(bench, LINK)
        await bench.run_until_crossing(timing.crossing + 2)
        await bench.write(address, 0x5)
        await bench.run_until_crossing(timing.crossing + model.align + 3)
        await read_link(bench, LINK)
    await bench.drain()
    await bench.check_counters()
    quarantines = model.link_counters[LINK]["quarantines"].exact()
    bench.dut._log.info(f"disabling writes completed at {sorted(offsets)} cycles from the quarantining strobe, {quarantines} quarantines")
    if 0 not in offsets or 1 not in offsets or not 0 < quarantines < 2 * len(OFFSETS):
        bench.error(f"disabling writes completed at {sorted(offsets)} from the quarantining strobe, {quarantines} quarantines")
    bench.finish(minimum_fragments=len(OFFSETS) * 2)


async def health_round(bench: JtpBench, link: int, field: str, offset: int) -> int:
    # one link, with settings under which the strobe in cycle s quarantines or rejoins it only
    # when it sees the value of a health write completing at s + offset
    timing = bench.timing
    control = bench.link_address(link, LINK_CTRL)
    health = bench.link_address(link, LINK_HEALTH)
    stuck = bench.link_address(link, LINK_STUCK)
    if field == "rejoin":
        await bench.write(stuck, 0 | 100 << 16)
        await bench.write(control, 0x7)
        await bench.run_until_crossing(timing.crossing + 12)
        await bench.write(control, 0x5)
        value, address = 0 | 5 << 16, stuck
    elif field == "stuck":
        await bench.write(health, 0 | 100 << 16)
        await bench.write(stuck, 64 | 100 << 16)
        value, address = 3 | 100 << 16, stuck
    elif field == "limit":
        await bench.write(health, 16 | 100 << 16)
        value, address = 16 | 16 << 16, health
    else:
        await bench.write(health, 1 | 32 << 16)
        value, address = 32 | 32 << 16, health
    crossing = timing.crossing + 3
    if field == "stuck":
        for missing in range(crossing - 2, crossing + 1):
            bench.links.faults[link].planned[missing] = "drop"
    elif field != "rejoin":
        bench.links.faults[link].planned[crossing] = "frame_error"
    await bench.run_until_crossing(crossing)
    strobe = timing.strobe_cycle + 8
    transfer = await bench.transfer_at(strobe + offset, True, address, value)
    timing.request(crossing + 2, crossing + 2 - bench.model.align, offset=5)
    await bench.run_until_crossing(crossing + 3)
    await read_link(bench, link)
    return transfer.edge - strobe


@cocotb.test()
async def health_writes_at_strobes(dut):
    # error limit, error weight, stuck limit and rejoin count written around the strobe whose
    # health update they decide, each round on a link of its own
    bench = JtpBench(dut, Scenario(seed=255, delays=[0] * 16, ready_probability=0.9))
    bench.check_sent = False
    await bench.bring_up()
    offsets = {}
    cases = [(field, offset) for field in ("limit", "weight", "stuck", "rejoin") for offset in (-1, 0, 1, 2)]
    for link, (field, offset) in enumerate(cases[: bench.config.links]):
        seen = await health_round(bench, link, field, offset)
        offsets.setdefault(field, set()).add(seen)
    await bench.run_until_crossing(bench.timing.crossing + 8)
    for link in range(bench.config.links):
        await read_link(bench, link)
    await bench.drain()
    await bench.check_counters()
    quarantines = {}
    for link, (field, _) in enumerate(cases[: bench.config.links]):
        quarantines.setdefault(field, set()).add(bench.model.link_counters[link]["quarantines"].exact())
    bench.dut._log.info(f"health writes completed at {offsets} cycles from the strobe, quarantines {quarantines}")
    if not all({0, 1} <= seen for seen in offsets.values()):
        bench.error(f"health writes completed at {offsets} cycles from the strobe")
    if any(quarantines[field] != {0, 1} for field in ("limit", "weight", "stuck")):
        bench.error(f"the writes did not decide the quarantine: {quarantines}")
    bench.finish(minimum_fragments=len(offsets))


@pytest.mark.parametrize("testcase", ["force_meets_rejoin", "disable_meets_quarantine", "health_writes_at_strobes"])
def test_quarantine(testcase):
    run_jtp("test_jtp_top_quarantine", testcase, DEFAULT)
