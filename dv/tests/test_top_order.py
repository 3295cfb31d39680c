import cocotb

from model.rod_model import REG_EVENTS, REG_LINK_CTRL, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)
COMPACT = BuildConfig(links=16, channels=6, max_window=9, sample_width=10, pipelines=1)

CYCLES_PER_CROSSING = 8

# The packet on the bus when TREADY rises, and the one after it, may have been picked while the
# stall lasted, before every fragment was complete, so the order is judged from the third packet.
FREE_PACKETS = 2


class OrderBench(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.arrivals = []

    def on_fragment(self, words, edge):
        header = Header.unpack(words[0])
        numbers = [event.number for event in self.model.events if (event.evid, event.bcid) == (header.evid, header.bcid)]
        self.arrivals.append((edge, header.link, numbers[0] if numbers else None, len(words)))
        super().on_fragment(words, edge)


# link after the previous one in increasing cyclic order, among the links holding the oldest accept
def rule_order_errors(arrivals: list, free: int) -> list:
    remaining = [(link, number) for link, number in arrivals]
    errors = []
    previous = None
    for index, (link, number) in enumerate(arrivals):
        if index >= free:
            oldest = min(waiting for _, waiting in remaining)
            links = sorted(waiting_link for waiting_link, waiting in remaining if waiting == oldest)
            expected = next((candidate for candidate in links if candidate > previous), links[0])
            if (link, number) != (expected, oldest):
                errors.append(f"packet {index + 1}: link {link} of accept {number}, expected link {expected} of accept {oldest}")
        remaining.remove((link, number))
        previous = link
    return errors


async def set_links(bench: Bench, enabled: dict):
    for link, enable in enabled.items():
        await bench.write(bench.link_address(link, REG_LINK_CTRL), 0x4 | int(enable) | (bench.delays[link] << 8))


async def stalled_mixture(bench: OrderBench, plan: list, stall: int):
    # plan holds (crossing offset, links to enable or disable, or None for an accept) in time order
    config = bench.config
    timing = bench.timing
    first = bench.plan_from()
    for offset, change in plan:
        if change is None:
            timing.request(first + offset)
    bench.plan_pulses()

    # TREADY low from before the first accept
    await bench.run_until_crossing(first - 2)
    base = [await bench.read(bench.link_address(link, REG_EVENTS)) for link in range(config.links)]
    release = bench.edge + CYCLES_PER_CROSSING * stall
    bench.daq.hold(bench.edge, release)
    for offset, change in plan:
        await bench.run_until_crossing(first + offset)
        if change is not None:
            await set_links(bench, change)
    await bench.run_until_crossing(first + plan[-1][0] + 1)

    # every header and record word waits, so none may be followed by an idle cycle
    accepts = sum(1 for _, change in plan if change is None)
    queued = [event for event in bench.model.events if event.queued is True]
    if len(queued) != accepts:
        bench.error(f"{len(queued)} of {accepts} accepts were queued")
    expected = [sum(1 for event in queued if event.live[link] is True) for link in range(config.links)]
    waiting_words = sum(expected) * config.fragment_words
    bench.daq.releases[release] = waiting_words

    # every fragment must be complete in its output buffer before TREADY rises
    check = release - 40 * CYCLES_PER_CROSSING
    await bench.wait_until(lambda: bench.edge >= check, CYCLES_PER_CROSSING * stall, "the completion check")
    for link in range(config.links):
        completed = await bench.read(bench.link_address(link, REG_EVENTS)) - base[link]
        if completed != expected[link]:
            bench.error(f"link {link} completed {completed} of its {expected[link]} fragments before TREADY rose")
    if bench.edge >= release:
        bench.error("the completion check ran past the release")
    await bench.wait_until(lambda: bench.edge >= release, CYCLES_PER_CROSSING * stall, "the release")
    await bench.drain()

    arrivals = [(link, number) for edge, link, number, _ in bench.arrivals if edge >= release and number is not None]
    if len(arrivals) != sum(expected):
        bench.error(f"{len(arrivals)} fragments left after the release, {sum(expected)} were waiting")
    order = " ".join(f"{link}:{number}" for link, number in arrivals)
    bench.dut._log.info(f"order after the release (link:accept): {order}")
    errors = rule_order_errors(arrivals, FREE_PACKETS)
    for message in errors[:8]:
        bench.error(message)
    if errors:
        bench.error(f"{len(errors)} of {len(arrivals) - FREE_PACKETS} packets broke the accept order")
    if bench.daq.gap_budget:
        bench.error(f"{bench.daq.gap_budget} of the {waiting_words} waiting words never left")
    masks = {bench.model.events[number].live_mask() for _, number in arrivals}
    if len(masks) < 3:
        bench.error(f"the accepts had only {len(masks)} different live masks")


@cocotb.test()
async def order_after_stall(dut):
    # link 0 holds the older accepts while links 1 to 3 sit out, then links 0 and 2 leave
    config = SMALLEST
    scenario = Scenario(seed=301, crossings=700, latency=10, window=(5, 5), delays=[0, 1, 2, 3])
    bench = OrderBench(dut, scenario)
    await bench.bring_up()
    plan = [
        (0, None),
        (1, {1: False, 2: False, 3: False}),
        (3, None),
        (4, None),
        (5, None),
        (6, {1: True, 2: True, 3: True}),
        (22, None),
        (23, None),
        (24, {0: False, 2: False}),
        (26, None),
    ]
    await stalled_mixture(bench, plan, stall=110)
    await bench.check_registers()
    bench.finish(minimum_fragments=config.links * 4)


@cocotb.test()
async def short_packets_back_to_back(dut):
    # four-word packets of sixteen links, with the odd links and then the lower half sitting out
    config = COMPACT
    scenario = Scenario(seed=303, crossings=800, latency=10)
    bench = OrderBench(dut, scenario)
    await bench.bring_up()
    odd = {link: False for link in range(1, config.links, 2)}
    plan = [
        (0, None),
        (1, odd),
        (3, None),
        (4, None),
        (5, {link: True for link in odd}),
        (21, None),
        (22, None),
        (23, None),
        (24, {link: False for link in range(config.links // 2)}),
        (26, None),
        (27, None),
    ]
    await stalled_mixture(bench, plan, stall=160)
    await bench.check_registers()
    bench.finish(minimum_fragments=config.links * 5)


def run_order(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_order",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_order_after_stall():
    run_order(SMALLEST, "order_after_stall", 301)


def test_short_packets_back_to_back():
    run_order(COMPACT, "short_packets_back_to_back", 303)
