import cocotb
import pytest

from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, run_jtp


@cocotb.test()
async def tower_readout(dut):
    # tower readout switched off and on between accepts, under random TREADY; the bit in force
    # at each accept decides its fragment
    bench = JtpBench(dut, Scenario(seed=91, ready_probability=0.5, towers=False))
    await bench.bring_up()
    timing = bench.timing
    start = bench.plan_from(2)
    timing.plan_poisson(3.0, start, start + 600, latency=10, spread=20)
    for step in range(12):
        await bench.run_until_crossing(start + 50 * step + bench.rng.randrange(40))
        await bench.set_ctrl(True, step % 2 == 0)
    await bench.run_until_crossing(start + 620)
    await bench.drain()
    await bench.check_counters()
    shapes = {len(words) for _, _, words in bench.fragment_log}
    if not {5, 5 + bench.config.links} <= shapes:
        bench.error(f"fragment lengths {sorted(shapes)} do not include both readouts")
    bench.finish(minimum_fragments=40)


@pytest.mark.parametrize("testcase", ["tower_readout"])
def test_readout(testcase):
    run_jtp("test_jtp_top_readout", testcase, DEFAULT)
