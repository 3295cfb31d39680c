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
    """With a credit rate of zero, burst writes alone set how many raw channels a link ships."""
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

    # the credit, burst less the bits spent and not earned back, before each phase's events
    phases = [
        (5 * bits, 5),
        (8 * bits, 3),
        (2 * bits, 0),
        (0xFFFF, 2 * config.channels),
    ]
    scenario.extra_writes.append((bench.link_address(RAW_LINK, REG_LINK_RAW), phases[0][0] << 16))
    await bench.bring_up()
    timing = bench.timing

    first = bench.plan_from()
    for phase in range(len(phases)):
        for index in range(EVENTS_PER_PHASE if phase < 3 else 2):
            timing.request(first + SPACING * phase + 20 * index)
    bench.plan_pulses()

    counts = []
    for phase, (burst, expected) in enumerate(phases):
        if phase:
            await bench.write(bench.link_address(RAW_LINK, REG_LINK_RAW), burst << 16)
            if timing.crossing > first + SPACING * phase - 10:
                bench.error(f"the burst write of phase {phase} completed in crossing {timing.crossing}, after its events began")
        begin = len(shipped)
        await bench.run_until_crossing(first + SPACING * phase + 100)
        await quiet(bench)
        count = sum(channels for _, channels in shipped[begin:])
        counts.append(count)
        if count != expected:
            bench.error(f"phase {phase}: burst {burst} bits with rate zero shipped {count} raw channels, the credit allows exactly {expected}")
    dut._log.info(f"raw channels shipped by phase {counts}, expected {[expected for _, expected in phases]}")
    await bench.check_registers()
    bench.finish(minimum_fragments=config.links * 14)


def test_burst_writes_without_refill():
    run(
        "test_top_raw_credit",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=353,
        testcase="burst_writes_without_refill",
    )
