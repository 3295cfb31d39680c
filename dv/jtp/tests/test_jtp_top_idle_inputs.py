import random

import cocotb
import pytest

from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp
from jtp_traffic import add_link_faults, register_traffic


@cocotb.test()
async def unqualified_inputs(dut):
    # every input that a valid, strobe, accept or select qualifies changes at random in the
    # cycles in which it is not qualified: link data and error flags, strobe and accept BCIDs
    # and event IDs, and the APB address, data, strobes and write while PSEL is low
    bench = JtpBench(dut, Scenario(seed=291, ready_probability=0.7, error_limit=48, stuck_limit=6, rejoin_count=12))
    bench.noise = random.Random(292)
    await bench.bring_up()
    add_link_faults(bench, 0.01)
    timing = bench.timing
    first = bench.plan_from(4)
    last = first + 500
    timing.plan_poisson(3.0, first, last, latency=20, spread=30)
    for index in range(6):
        timing.double(first + 40 + 70 * index)
    cocotb.start_soon(register_traffic(bench, last))
    await bench.run_until_crossing(last + 30)
    timing.requests = {}
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=25, minimum_records=450)


@pytest.mark.parametrize("testcase", ["unqualified_inputs"])
def test_idle_inputs(testcase):
    run_jtp("test_jtp_top_idle_inputs", testcase, DEFAULT)


def test_idle_inputs_8_links():
    run_jtp("test_jtp_top_idle_inputs", "unqualified_inputs", LINKS_8)
