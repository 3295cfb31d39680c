import cocotb

from model.rod_model import REG_LINK_HEALTH, REG_LINK_STATUS, BuildConfig
from tb.bench import Bench, Scenario
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

ERRING = 1
WEIGHT = 16
HIGH_LIMIT = 1000
LOW_LIMIT = 100

STATUS_QUARANTINED = 1 << 1
STATUS_SCORE_CAUSE = 1 << 6


def health(weight: int, limit: int) -> int:
    return weight | (limit << 16)


async def status_after(bench: Bench, crossings_after: int, since: int) -> tuple[int, int]:
    """Read LINK_STATUS in the middle of the interval that opens crossings_after crossings after since."""
    await bench.run_until_crossing(since + crossings_after)
    await bench.wait_edges(4)
    value = await bench.read(bench.link_address(ERRING, REG_LINK_STATUS))
    return value, bench.timing.crossing


@cocotb.test()
async def limit_lowered_below_score(dut):
    """The error limit written below the score, and to zero, clamps the score at the next crossing."""
    scenario = Scenario(seed=373, crossings=1600, window=(5, 5), rejoin_count=0x200, extra_writes=[])
    bench = Bench(dut, scenario)
    scenario.extra_writes.append((bench.link_address(ERRING, REG_LINK_HEALTH), health(WEIGHT, HIGH_LIMIT)))
    await bench.bring_up()
    timing = bench.timing
    delay = bench.delays[ERRING]

    # twenty errored rows lift the score to 320, below the limit of 1000
    first = bench.plan_from()
    bench.links.faults[ERRING] = LinkFaults(erroring=[(first, first + 20)])
    timing.plan_poisson(1.0, first - 60, first + 400)
    bench.plan_pulses()
    settled = first + 20 + delay + 2
    value, _ = await status_after(bench, 0, settled)
    score = value >> 16
    if not 300 <= score <= 20 * WEIGHT or value & STATUS_QUARANTINED:
        bench.error(f"LINK_STATUS 0x{value:08x} after twenty errored rows, the score is near {20 * WEIGHT} and the link active")

    # the clamp at the next crossing takes the score to the new limit, which quarantines the link,
    # and clean crossings then lower it by one each
    await bench.write(bench.link_address(ERRING, REG_LINK_HEALTH), health(WEIGHT, LOW_LIMIT))
    written = timing.crossing
    for after in (2, 5, 12):
        value, crossing = await status_after(bench, after, written)
        expected = LOW_LIMIT - (crossing - written - 1)
        if value >> 16 != expected or not value & STATUS_QUARANTINED or not value & STATUS_SCORE_CAUSE:
            bench.error(f"LINK_STATUS 0x{value:08x} {crossing - written} crossings after the limit fell to {LOW_LIMIT}, expected score {expected} and quarantine by score")

    # a limit of zero holds the score at zero
    await bench.write(bench.link_address(ERRING, REG_LINK_HEALTH), health(WEIGHT, 0))
    written = timing.crossing
    value, crossing = await status_after(bench, 2, written)
    if value >> 16:
        bench.error(f"LINK_STATUS 0x{value:08x} {crossing - written} crossings after the limit fell to zero, the score is held at zero")

    await bench.run_until_crossing(first + 420)
    await bench.drain()
    await bench.check_registers()
    bench.finish(minimum_fragments=SMALLEST.links * 8)


def test_limit_lowered_below_score():
    run(
        "test_top_health_limits",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=373,
        testcase="limit_lowered_below_score",
    )
