import cocotb
import pytest

from jtp.model.jtp_model import BANK_BASE, BANK_STRIDE, REG_STATUS, TABLE_BASE, TABLE_STRIDE
from jtp.tb.bench import JtpBench, Scenario, random_bank
from jtp_top import DEFAULT, run_jtp


@cocotb.test()
async def swap_under_traffic(dut):
    # swaps at named BCIDs while accepts and frames flow; the banks differ in every setting, so a
    # crossing with settings from both banks would differ from the model
    bench = JtpBench(dut, Scenario(seed=61, ready_probability=0.8))
    await bench.bring_up()
    timing = bench.timing
    model = bench.model
    first = bench.plan_from(2)
    timing.plan_poisson(4.0, first, first + 400, latency=6, spread=6)
    for round in range(5):
        idle = 1 - model.active_bank
        await bench.wait_bank_writable(idle)
        await bench.write_bank(idle, random_bank(bench.rng, bench.config.links, 1 + round % 3))
        target = bench.upcoming_bcid(8 + round)
        await bench.write(0x018, target)
        await bench.write(0x01C, 1)
        await bench.read(REG_STATUS)
        # refused while armed, on either bank
        await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x08, 0x10001)
        await bench.write(TABLE_BASE + TABLE_STRIDE * (1 - idle) + 0x34, 0x3)
        swapped = [record for record in model.records + model.in_flight if record.bcid == target]
        await bench.wait_until(lambda: model.active_bank == idle, 8 * 40, f"the swap at BCID {target}")
        for _ in range(12):
            await bench.write(BANK_BASE + BANK_STRIDE * (1 - idle) + 0x20, 0x200 + round)
        await bench.read(REG_STATUS)
        await bench.run_until_crossing(timing.crossing + 10)
    await bench.run_until_crossing(first + 420)
    await bench.drain()
    await bench.check_counters()
    banks = {record.bank for record in model.records if record.valid}
    if banks != {0, 1}:
        bench.error(f"records used banks {sorted(banks)} only")
    bench.finish(minimum_fragments=25)


@pytest.mark.parametrize("testcase", ["swap_under_traffic"])
def test_banks(testcase):
    run_jtp("test_jtp_top_banks", testcase, DEFAULT)
