import cocotb

from model.rod_model import REG_LINK_RAW, BuildConfig, Header, popcount
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import quiet

DEFAULT = BuildConfig()
RAW_LINK = 0
EVENTS_PER_PHASE = 4

# crossings between the phases, enough for the drain that ends each one
SPACING = 300


def channel_bits(config: BuildConfig, window: int) -> int:
    return window * config.sample_width


@cocotb.test()
async def burst_writes_without_refill(dut):
    """With a credit rate of zero, burst writes alone set how many raw channels a link ships, and a refilled bucket holds no more than its burst."""
    scenario = Scenario(seed=353, crossings=2200, window=(7, 7), random_channels=0, ready_probability=1.0)
    bench = Bench(dut, scenario)
    shipped = []

    def take(words, edge):
        header = Header.unpack(words[0])
        if header.link == RAW_LINK:
            shipped.append((edge, popcount(header.raw_mask)))
        bench.on_fragment(words, edge)

    bench.daq.on_fragment = take
    bench.build_coefficients()
    for bank in (0, 1):
        for (link, _), coef in bench.coefs[bank].items():
            coef.threshold = -32768 if link == RAW_LINK else 32767
    config = bench.config
    bits = channel_bits(config, 7)

    # the credit, burst less the bits spent and not earned back, before each phase's events. the
    # last two phases refill at 63.75 bits a crossing, less than a channel, over a long idle time,
    # and the bucket stops at its burst.
    phases = [
        (0, 5 * bits, 5, EVENTS_PER_PHASE),
        (0, 8 * bits, 3, EVENTS_PER_PHASE),
        (0, 2 * bits, 0, EVENTS_PER_PHASE),
        (0, 0xFFFF, 2 * config.channels, 2),
        (255, 5 * bits, 5, 1),
        (255, 5 * bits, 5, 1),
    ]
    scenario.extra_writes.append((bench.link_address(RAW_LINK, REG_LINK_RAW), phases[0][1] << 16))
    await bench.bring_up()
    timing = bench.timing

    first = bench.plan_from()
    for phase, (_, _, _, events) in enumerate(phases):
        for index in range(events):
            timing.request(first + SPACING * phase + 20 * index)
    bench.plan_pulses()

    counts = []
    for phase, (rate, burst, expected, _) in enumerate(phases):
        if phase:
            await bench.write(bench.link_address(RAW_LINK, REG_LINK_RAW), rate | (burst << 16))
            if timing.crossing > first + SPACING * phase - 10:
                bench.error(f"the burst write of phase {phase} completed in crossing {timing.crossing}, after its events began")
        begin = len(shipped)
        await bench.run_until_crossing(first + SPACING * phase + 100)
        await quiet(bench)
        count = sum(channels for _, channels in shipped[begin:])
        counts.append(count)
        if count != expected:
            bench.error(f"phase {phase}: burst {burst} bits at rate {rate} shipped {count} raw channels, the credit allows exactly {expected}")
    dut._log.info(f"raw channels shipped by phase {counts}, expected {[phase[2] for phase in phases]}")
    await bench.check_registers()
    bench.finish(minimum_fragments=config.links * 16)


def test_burst_writes_without_refill():
    run(
        "test_top_raw_credit",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=353,
        testcase="burst_writes_without_refill",
    )
