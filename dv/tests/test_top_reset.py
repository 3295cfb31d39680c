import cocotb

from model.rod_model import BuildConfig
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)


@cocotb.test()
async def reset_in_traffic(dut):
    # reset under traffic and backpressure, with a strobe and an APB access in the first cycle after it
    scenario = Scenario(seed=43, crossings=3000, window=(5, 5), ready_probability=0.5)
    bench = Bench(dut, scenario)
    await bench.bring_up()
    model = bench.model

    first = bench.plan_from()
    bench.timing.plan_poisson(1.0, first, first + 600)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 300)
    before = model.fragments_seen

    # rst_ni is low from the next edge, and the block leaves reset two edges after it rises,
    # so the hold is sized for a strobe to fall in the first cycle after reset
    edges = 4
    while (bench.edge + edges + 3 - 12) % 8:
        edges += 1
    bench.assert_reset(edges)
    await bench.configure()

    first = bench.plan_from()
    requests = bench.timing.requests
    bench.timing.requests = {crossing: request for crossing, request in requests.items() if crossing < first - 120}
    bench.timing.plan_poisson(1.0, first, first + 600)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 600)
    await bench.drain()
    await bench.check_registers()
    if before == 0 or model.fragments_seen == before:
        bench.error(f"{before} fragments before the reset and {model.fragments_seen - before} after it")
    bench.finish(minimum_fragments=40)


def test_reset_in_traffic():
    run(
        "test_top_reset",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=43,
        testcase="reset_in_traffic",
    )
