import cocotb

from model.filter_model import FLAG_PHASE_INVALID
from model.rod_model import (
    REG_AMP_MIN,
    REG_BANK_WINDOW,
    REG_LINK_CTRL,
    REG_STATUS,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    BuildConfig,
    Header,
)
from tb.bench import Bench, Scenario, random_coef
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

# record fields
RECORD_BITS = 64
RECORD_FLAGS_SHIFT = 4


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


class InvalidCount(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.records = [0, 0]
        self.invalid = [0, 0]

    def on_fragment(self, words, edge):
        header = Header.unpack(words[0])
        for channel in range(self.config.channels):
            record = words[1 + channel // 2] >> (RECORD_BITS * (channel % 2))
            self.records[header.bank] += 1
            self.invalid[header.bank] += bool((record >> RECORD_FLAGS_SHIFT) & FLAG_PHASE_INVALID)
        super().on_fragment(words, edge)


@cocotb.test()
async def amp_min_by_bank(dut):
    # AMP_MIN reaches the idle bank only, and its events use it from the swap on
    bench = InvalidCount(dut, Scenario(seed=31, crossings=2400, window=(5, 5), random_channels=0, out_of_time=0.0))
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(2.0, first, first + 2000)
    bench.plan_pulses(amplitudes=lambda rng, shape: rng.uniform(20.0, 450.0, shape))
    await bench.run_until_crossing(first + 100)

    # bank 0 took 8 at the enable, bank 1 takes 300 now
    await bench.write(REG_AMP_MIN, 300)
    await bench.run_until_crossing(first + 300)
    before_swap = list(bench.invalid)
    await arm_swap(bench, 8)
    await bench.wait_until(lambda: model.active_bank == 1, 40000, "the swap to bank 1")

    # bank 0 takes 40 once drained, and bank 1 keeps 300 until the swap back
    await bench.wait_until(lambda: model.bank_idle(0) is True, 40000, "bank 0 to drain")
    await bench.write(REG_AMP_MIN, 40)
    await bench.run_until_crossing(first + 1000)
    await arm_swap(bench, 8)
    await bench.wait_until(lambda: model.active_bank == 0, 40000, "the swap back to bank 0")
    await bench.run_until_crossing(first + 2000)
    await bench.drain()
    await bench.check_registers()

    if before_swap[1] or bench.records[1] == 0:
        bench.error(f"bank 1 records before the swap {before_swap[1]}, in all {bench.records[1]}")
    if bench.invalid[1] * 4 < bench.records[1]:
        bench.error(f"{bench.invalid[1]} of {bench.records[1]} records of bank 1 are phase-invalid at a minimum of 300")
    if before_swap[0] * 20 > max(bench.records[0], 1):
        bench.error(f"{before_swap[0]} records of bank 0 phase-invalid at a minimum of 8")
    bench.finish(minimum_fragments=4 * 80)


def test_amp_min_by_bank():
    run(
        "test_top_banks",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=31,
        testcase="amp_min_by_bank",
    )


def test_swap_under_traffic():
    run(
        "test_top_banks",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=29,
        testcase="swap_under_traffic",
    )
