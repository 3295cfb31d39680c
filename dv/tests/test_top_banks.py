import cocotb

from model.rod_model import REG_BANK_WINDOW, REG_LINK_CTRL, REG_STATUS, REG_SWAP_CTRL, REG_SWAP_EVID, BuildConfig
from tb.bench import Bench, Scenario, random_coef
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()


async def arm_swap(bench: Bench, evid_ahead: int):
    evid = (bench.timing.next_evid + evid_ahead) & 0xFFFFFF
    await bench.write(REG_SWAP_EVID, evid)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.read(REG_STATUS)
    return evid


@cocotb.test()
async def swap_under_traffic(dut):
    # swap from W = 7 to W = 9 during traffic, reload the idle bank, and swap back
    bench = Bench(dut, Scenario(seed=29, crossings=3400, window=(7, 9), ready_probability=0.8))
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(1.0, first, first + 2800)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 200)

    # the bank that a swap is armed towards refuses stores and window writes
    await arm_swap(bench, 8)
    coef = random_coef(bench.rng, bench.config)
    await bench.store_record(1, 0, 0, coef, expect_error=True)
    await bench.write(REG_BANK_WINDOW[1], 0xFC09, expect_error=True)
    await bench.wait_until(lambda: model.active_bank == 1, 40000, "the swap to bank 1")

    # the bank in use refuses too, and so does a delay change on a live link
    await bench.store_record(1, 3, 5, coef, expect_error=True)
    await bench.write(bench.link_address(2, REG_LINK_CTRL), 0x5 | ((bench.delays[2] ^ 1) << 8), expect_error=True)

    # bank 0 drains and is reloaded while bank 1 carries the traffic
    await bench.wait_until(lambda: model.bank_idle(0) is True, 40000, "bank 0 to drain")
    for link, channel in ((0, 0), (5, 11), (15, 3), (9, 7)):
        await bench.store_record(0, link, channel, random_coef(bench.rng, bench.config), expect_error=None)
    await bench.write(REG_BANK_WINDOW[0], 7 | (0xFD << 8), expect_error=None)
    await bench.run_until_crossing(first + 1400)

    await arm_swap(bench, 8)
    await bench.wait_until(lambda: model.active_bank == 0, 40000, "the swap back to bank 0")
    await bench.run_until_crossing(first + 2800)
    await bench.drain()
    await bench.check_registers()
    banks = {event.bank for event in model.events if event.queued}
    if banks != {0, 1}:
        bench.error(f"events used banks {sorted(banks)}, the test needs both")
    bench.finish(minimum_fragments=16 * 40)


def test_swap_under_traffic():
    run(
        "test_top_banks",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=29,
        testcase="swap_under_traffic",
    )
