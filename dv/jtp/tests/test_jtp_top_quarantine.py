import cocotb
import pytest

from jtp.model.jtp_model import LINK_CTRL, REG_LIVE
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp

OFFSETS = range(-1, 4)

LINK = 6


async def read_link(bench: JtpBench, link: int):
    await bench.read(bench.link_address(link, 0x0C))
    await bench.read(bench.link_address(link, 0x10))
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


@pytest.mark.parametrize("testcase", ["force_meets_rejoin", "disable_meets_quarantine"])
def test_quarantine(testcase):
    run_jtp("test_jtp_top_quarantine", testcase, DEFAULT)
