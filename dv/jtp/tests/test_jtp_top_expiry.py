import cocotb

from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, FULL, run_jtp

REACH = 512

# three fragments with towers fill the output FIFO, so the fourth accept waits for room
FILLING = 3


async def hold_until_age(bench: JtpBench, age: int, phase: int):
    # TREADY low until the waiting accept's crossing is age crossings old, phase cycles after
    # the strobe that makes it so
    timing = bench.timing
    start = timing.crossing + 2
    for index in range(FILLING + 1):
        timing.request(start + index, start + index - 1, offset=2)
    head = start + FILLING - 1
    release_crossing = head + age
    bench.sink.hold(bench.cycle, 1 << 40)
    await bench.run_until_crossing(release_crossing)
    await bench.wait_cycles(phase)
    bench.sink.holds = []
    await bench.wait_cycles(8 * 12)


@cocotb.test()
async def expiry_ages(dut):
    # the head accept waits for FIFO room at every second age from the reach less 24 to the
    # reach; each fragment is whole and equal to the model or a header with the expired flag
    bench = JtpBench(dut, Scenario(seed=41, honor_busy=False, towers=True))
    await bench.bring_up()
    for age in range(REACH - 24, REACH + 1, 2):
        await hold_until_age(bench, age, bench.rng.randrange(8))
    phases = range(8) if FULL else (0, 3, 7)
    for phase in phases:
        await hold_until_age(bench, REACH - 8, phase)
    await bench.drain()
    await bench.check_counters()
    outcomes = [entry.outcome for entry in bench.model.entries]
    bench.dut._log.info(f"outcomes {outcomes}")
    if "expired" not in outcomes or "full" not in outcomes:
        bench.error("the ages did not give both whole and expired fragments")
    bench.finish(minimum_fragments=len(outcomes))


@cocotb.test()
async def early_strobes_at_reach(dut):
    # an accept for a crossing 503 old, taken before the next strobe, after which strobes come
    # every two or three cycles, so newer crossings reach its ring slots while its tower rows
    # would be read; the entry expires at that strobe with 17 ring reads still to make, so every
    # fragment is the expired one
    bench = JtpBench(dut, Scenario(seed=43, honor_busy=False, towers=True))
    bench.check_sent = False
    await bench.bring_up()
    timing = bench.timing
    await bench.run_until_crossing(timing.crossing + 520)
    for round in range(4):
        start = timing.crossing + 4
        timing.request(start, start - (REACH - 9), offset=0)
        for crossing in range(start, start + 12 + 2 * round):
            timing.irregular(crossing, period=2 + round % 2)
        await bench.run_until_crossing(start + 40)
    await bench.drain()
    outcomes = [entry.outcome for entry in bench.model.entries]
    if outcomes != ["expired"] * 4:
        bench.error(f"outcomes {outcomes}, expected four expired fragments")
    bench.finish(minimum_fragments=4)


def test_expiry_ages():
    run_jtp("test_jtp_top_expiry", "expiry_ages", DEFAULT)


def test_early_strobes_at_reach():
    run_jtp("test_jtp_top_expiry", "early_strobes_at_reach", DEFAULT)
