import cocotb

from model.rod_model import EV_STROBE_ERROR, EV_WINDOW_LOST, REG_TIMING_ERRORS, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import quiet

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)
BOTH = EV_WINDOW_LOST | EV_STROBE_ERROR


@cocotb.test()
async def accepts_at_irregular_strobes(dut):
    """Accepts in the cycle of an irregular strobe, and in the cycle before it, with windows on either side of it."""
    scenario = Scenario(seed=389, crossings=2400, window=(5, 5), delays=[0, 1, 2, 3], latency=10, out_of_time=0.0)
    bench = Bench(dut, scenario)
    by_evid = {}

    def take(words, edge):
        header = Header.unpack(words[0])
        by_evid.setdefault(header.evid, []).append(header)
        bench.on_fragment(words, edge)

    bench.daq.on_fragment = take
    await bench.bring_up()
    timing = bench.timing

    # each case: crossing of the accept, its offset in the interval, the crossing it names, and
    # whether its window starts before the irregular strobe that the accept can see
    first = bench.plan_from()
    short_at = first + 40
    step_at = short_at + 600
    timing.irregular(short_at - 1, period=5)
    timing.irregular(step_at - 1, bcid_step=3)
    cases = []
    for irregular in (short_at, step_at):
        cases += [
            (irregular - 1, 7, irregular - 11, False),
            (irregular, 0, irregular - 10, True),
            (irregular + 1, 0, irregular + 1, True),
            (irregular + 4, 0, irregular + 2, False),
            (irregular + 6, 5, irregular - 3, True),
        ]
    for crossing, offset, target, _ in cases:
        timing.request(crossing, target=target, offset=offset, force=True)
    timing.plan_poisson(1.0, first, short_at - 20)
    timing.plan_poisson(1.0, short_at + 20, step_at - 20)
    bench.plan_pulses()
    await bench.run_until_crossing(step_at + 40)
    await quiet(bench)
    errors = await bench.read(REG_TIMING_ERRORS)
    await bench.check_registers()

    issued = {request.crossing: evid for _, request, evid in timing.issued}
    for crossing, offset, target, before in cases:
        headers = by_evid.get(issued.get(crossing), [])
        flags = {header.flags & BOTH for header in headers}
        expected = BOTH if before else 0
        if len(headers) != SMALLEST.links or flags != {expected}:
            bench.error(
                f"accept in crossing {crossing} at cycle {offset} naming {target}: {len(headers)} fragments with "
                f"window-lost and strobe-error flags {sorted(flags)}, expected 0x{expected:02x}"
            )
    if errors != 2:
        bench.error(f"TIMING_ERRORS is {errors}, the test sends two irregular strobes")
    bench.finish(minimum_fragments=SMALLEST.links * 15)


def test_accepts_at_irregular_strobes():
    run(
        "test_top_strobe_meets_accept",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=389,
        testcase="accepts_at_irregular_strobes",
    )
