import cocotb
from cocotb.triggers import Timer

from model.rod_model import REG_LINK_CTRL, REG_LINK_STATUS, BuildConfig, Header
from tb.bench import CLOCK_NS, Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import quiet

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)
FORCED = 1

# a clean run longer than half the crossing counter's range
RUN = 33_000
CYCLES_PER_CROSSING = 8

STATUS_ACTIVE = 1 << 0
STATUS_JOINING = 1 << 2


async def run_to(bench: Bench, crossing: int):
    # one timer across most of the span, so that only the bench loop wakes every cycle
    while bench.timing.crossing < crossing - 2:
        await Timer(CYCLES_PER_CROSSING * CLOCK_NS * (crossing - 1 - bench.timing.crossing), "ns")
    await bench.run_until_crossing(crossing)


@cocotb.test()
async def rejoin_after_long_clean_run(dut):
    """A link held out by force for more than 32,768 clean crossings rejoins with its joining bit clear."""
    scenario = Scenario(seed=401, crossings=RUN + 1200, window=(5, 5), delays=[0, 1, 2, 3], out_of_time=0.0)
    bench = Bench(dut, scenario)
    headers = []

    def take(words, edge):
        headers.append(Header.unpack(words[0]))
        bench.on_fragment(words, edge)

    bench.daq.on_fragment = take
    await bench.bring_up()
    timing = bench.timing
    address = bench.link_address(FORCED, REG_LINK_CTRL)
    delay = bench.delays[FORCED]

    await bench.write(address, 0x7 | (delay << 8))
    forced_at = timing.crossing
    release_at = forced_at + RUN
    accepts = [release_at + 10, release_at + 20, release_at + 40]
    for crossing in accepts:
        timing.request(crossing)
    bench.plan_pulses()

    # released after the long run: the link rejoins at the next crossing
    await run_to(bench, release_at)
    await bench.write(address, 0x5 | (delay << 8))
    await bench.run_until_crossing(release_at + 4)
    status = await bench.read(bench.link_address(FORCED, REG_LINK_STATUS))
    if status & (STATUS_ACTIVE | STATUS_JOINING) != STATUS_ACTIVE:
        bench.error(f"LINK_STATUS 0x{status:08x} after a rejoin from a clean run of {RUN} crossings: active, and not joining")
    await bench.run_until_crossing(accepts[-1] + 20)
    await quiet(bench)

    # every accept after the rejoin includes the link
    for evid in sorted({header.evid for header in headers}):
        links = {header.link for header in headers if header.evid == evid}
        masks = {header.live for header in headers if header.evid == evid}
        if links != set(range(SMALLEST.links)) or masks != {(1 << SMALLEST.links) - 1}:
            bench.error(f"evid 0x{evid:06x}: fragments of links {sorted(links)} with live masks {sorted(masks)}, every link is live")
    if len({header.evid for header in headers}) != len(accepts):
        bench.error(f"{len({header.evid for header in headers})} events sent fragments, the test makes {len(accepts)} accepts")
    bench.finish(minimum_fragments=SMALLEST.links * len(accepts))


def test_rejoin_after_long_clean_run():
    run(
        "test_top_long_clean_run",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=401,
        testcase="rejoin_after_long_clean_run",
    )
