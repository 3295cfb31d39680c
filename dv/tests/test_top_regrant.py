import cocotb
from cocotb.triggers import FallingEdge

from model.rod_model import LINK_BASE, LINK_STRIDE, REG_EVENTS, REG_LINK_CTRL, REG_LINK_SCHED, BuildConfig
from tb.bench import Bench, Scenario, config_from_dut
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
FOUR_TWO_PIPES = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=2)
WIDEST = BuildConfig(links=16, channels=12, max_window=9, sample_width=12, pipelines=2)
SIX_CHANNELS = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=2)

SHARE_TOLERANCE = 0.05

# Windows start this many crossings after the accepted crossing, so that every accept of a burst
# names the same window and all of them become complete when its last row is written.
FUTURE_OFFSET = 40

# accepts of a burst, the first half live for link 0 alone
BURST = 16

# record FIFO depth of the testbench build, and derandomizer slots of a link
REC_DEPTH = 64
DERAND_EVENTS = 8

# accepts left in the queue when the output is released
QUEUED_AT_RELEASE = 4

# 600 crossings of full-raw fragments of 18 words at 70% TREADY leave room for about 190
MINIMUM_SATURATED = 120


def link_register(link: int, offset: int) -> int:
    return LINK_BASE + LINK_STRIDE * link + offset


def set_thresholds(bench: Bench, threshold: int):
    for bank in bench.coefs:
        for coef in bank.values():
            coef.threshold = threshold


async def set_others(bench: Bench, enable: bool):
    for link in range(1, bench.config.links):
        await bench.write(link_register(link, REG_LINK_CTRL), 0x4 | int(enable))


async def completion_times(bench: Bench, polled: list, events: list) -> dict:
    # the counters of the polled links are read in turn, and each completion is placed half way
    # between the read that missed it and the read that saw it
    times = {link: [] for link in polled}
    last = {}
    for link in polled:
        transfer = await bench.apb.read_transfer(link_register(link, REG_EVENTS))
        last[link] = (transfer.edge, transfer.read_data)
    base = {link: value for link, (_, value) in last.items()}
    await bench.wait_edges(bench.rng.randrange(8))
    for _ in range(4000):
        for link in polled:
            transfer = await bench.apb.read_transfer(link_register(link, REG_EVENTS))
            edge, value = last[link]
            times[link] += [(edge + transfer.edge) / 2] * (transfer.read_data - value)
            last[link] = (transfer.edge, transfer.read_data)
        if all(last[link][1] - base[link] >= events[link] for link in polled):
            return times
    bench.error(f"links {polled} did not complete their events")
    return times


async def burst_rates(bench: Bench, burst: int, weights: list, polled: list) -> dict:
    # link 0 gets 16 events and every other link 8, all complete at one strobe, so under the
    # weights every link stays backlogged for eight rounds
    config = bench.config
    links = config.links
    timing = bench.timing
    model = bench.model
    await set_others(bench, False)
    named = timing.crossing + 2
    for index in range(BURST // 2):
        timing.request(named + index, target=named, force=True)
    await bench.run_until_crossing(named + BURST // 2)
    await set_others(bench, True)
    start = timing.crossing + 2
    for index in range(BURST // 2):
        timing.request(start + index, target=named, force=True)
    await bench.run_until_crossing(start + BURST // 2)

    burst_events = [event for event in model.events if event.queued is True and event.crossing >= named]
    expected = [BURST * weight // max(weights) for weight in weights]
    got = [sum(1 for event in burst_events if event.live[link] is True) for link in range(links)]
    if got != expected:
        bench.error(f"burst {burst}: live events per link {got}, the test needs {expected}")
        return {}

    # from the end of a link's first visit to the end of its visit in the next to last round,
    # which spans whole rounds and leaves out the builder fill and the last round
    times = await completion_times(bench, polled, expected)
    await bench.drain()
    rates = {}
    for link in polled:
        first = weights[link] - 1
        last = expected[link] - weights[link] - 1
        if len(times[link]) == expected[link] and times[link][last] > times[link][first]:
            rates[link] = (last - first, times[link][last] - times[link][first])
    return rates


async def measure_shares(dut, seed: int, bursts: int, polled_together: int):
    config = config_from_dut(dut)
    links = config.links
    weights = [2] + [1] * (links - 1)
    window = 5 if config.channels == 6 else 7
    scenario = Scenario(
        seed=seed,
        crossings=bursts * 250 + 400,
        window=(window, window),
        delays=[0] * links,
        random_channels=0,
        extra_writes=[(link_register(link, REG_LINK_SCHED), weight) for link, weight in enumerate(weights)],
    )
    bench = Bench(dut, scenario)
    bench.build_coefficients()
    set_thresholds(bench, 32767)
    bench.bank_window = [(window, FUTURE_OFFSET)] * 2
    await bench.bring_up()
    await bench.run_until_crossing(bench.plan_from())

    events = [0] * links
    cycles = [0.0] * links
    stride = links // polled_together
    for burst in range(bursts):
        polled = [(burst + index * stride) % links for index in range(polled_together)]
        for link, (count, span) in (await burst_rates(bench, burst, weights, polled)).items():
            events[link] += count
            cycles[link] += span
    await bench.check_registers()

    # each link's rate over its saturated rounds, against the sum of the rates
    rates = [events[link] / cycles[link] if cycles[link] else 0.0 for link in range(links)]
    total = sum(rates)
    for link in range(links):
        expected = weights[link] / sum(weights)
        share = rates[link] / total if total else 0.0
        dut._log.info(
            f"link {link} weight {weights[link]}: {events[link]} link events in {cycles[link]:.0f} cycles, "
            f"share {share:.4f}, expected {expected:.4f}"
        )
        if events[link] < 10:
            bench.error(f"link {link} had only {events[link]} link events timed while every link was backlogged")
        if abs(share - expected) > SHARE_TOLERANCE * expected:
            bench.error(f"link {link} took {share:.4f} of the saturated pipelines, its weight gives {expected:.4f}")
    bench.finish(minimum_fragments=bursts * (BURST + (links - 1) * BURST // 2))


@cocotb.test()
async def weights_two_pipelines(dut):
    await measure_shares(dut, seed=321, bursts=24, polled_together=1)


@cocotb.test()
async def weights_at_defaults(dut):
    await measure_shares(dut, seed=323, bursts=32, polled_together=2)


@cocotb.test()
async def one_link_two_pipelines(dut):
    # back-to-back accepts for one live link with every channel over threshold, W = 9 at 12 bits
    config = config_from_dut(dut)
    link = 3
    enabled = [index == link for index in range(config.links)]
    scenario = Scenario(
        seed=325,
        crossings=1200,
        window=(9, 9),
        links_enabled=enabled,
        raw_rate=255,
        raw_burst=0xFFFF,
        random_channels=0,
        ready_probability=0.7,
    )
    bench = Bench(dut, scenario)
    bench.build_coefficients()
    set_thresholds(bench, -32768)
    await bench.bring_up()
    timing = bench.timing

    first = bench.plan_from()
    for crossing in range(first, first + 600):
        timing.request(crossing)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 600)
    await bench.drain()
    await bench.check_registers()

    model = bench.model
    queued = [event for event in model.events if event.queued is True]
    shipped = model.links[link].raw_channels_shipped
    dropped = model.links[link].raw_channels_dropped
    dut._log.info(f"{len(queued)} events, {shipped} raw channels shipped and {dropped} dropped")
    if shipped < 50 * config.channels:
        bench.error(f"only {shipped} raw channels were shipped")
    if any(event.live_mask() != 1 << link for event in queued):
        bench.error(f"an event has a live mask other than link {link} alone")
    bench.finish(minimum_fragments=MINIMUM_SATURATED)


class PipeWatch:
    """Channel slots that each pipeline takes, with the link of each channel."""

    def __init__(self, dut, pipes: int):
        self.dut = dut
        self.pipes = pipes
        self.slots = [[] for _ in range(pipes)]
        self.recording = False

    async def watch(self):
        top = self.dut.u_top
        while True:
            await FallingEdge(self.dut.clk_i)
            if not self.recording:
                continue
            valid = int(top.chan_valid.value)
            for pipe in range(self.pipes):
                link = None
                if valid >> pipe & 1:
                    link = int(top.g_pipe[pipe].u_feeder.chan_o.value) >> CHAN_LINK_SHIFT
                self.slots[pipe].append(link)


# the link field leads the channel struct, above channel, first, last, bank, window and samples
CHAN_LINK_SHIFT = 4 + 1 + 1 + 1 + 4 + 9 * 12


@cocotb.test()
async def one_link_streams(dut):
    # The output is held until the record FIFO and the derandomizer of the one live link are full,
    # and then released. Every event of the backlog must then follow the one before it in its
    # pipeline without an idle cycle.
    config = config_from_dut(dut)
    link = 2
    window = config.max_window
    enabled = [index == link for index in range(config.links)]
    fragments = REC_DEPTH // (1 + (config.channels + 1) // 2)
    accepts = fragments + DERAND_EVENTS + QUEUED_AT_RELEASE
    scenario = Scenario(
        seed=327,
        crossings=800,
        window=(window, window),
        delays=[0] * config.links,
        links_enabled=enabled,
        random_channels=0,
    )
    bench = Bench(dut, scenario)
    bench.build_coefficients()
    set_thresholds(bench, 32767)
    await bench.bring_up()
    timing = bench.timing
    watch = PipeWatch(dut, config.pipelines)
    cocotb.start_soon(watch.watch())

    first = bench.plan_from()
    for crossing in range(first, first + accepts):
        timing.request(crossing, force=True)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 2)
    bench.daq.hold(bench.edge, 1 << 40)
    await bench.run_until_crossing(first + accepts + 8)

    builder = dut.u_top.g_link[link].u_builder
    held = int(builder.slots_used.value)
    if held != DERAND_EVENTS:
        bench.error(f"the derandomizer held {held} events when the output was released, the test needs {DERAND_EVENTS}")
    watch.recording = True
    bench.daq.holds[-1] = (bench.daq.holds[-1][0], bench.edge + 1)
    await bench.drain()
    watch.recording = False

    # the backlog is the events not yet granted at the release
    streamed = accepts - fragments
    for pipe, slots in enumerate(watch.slots):
        busy = [index for index, slot in enumerate(slots) if slot is not None]
        if not busy:
            continue
        if any(slots[index] != link for index in busy):
            bench.error(f"pipe {pipe} took a channel of a link other than {link}")
        span = slots[busy[0] : busy[-1] + 1]
        idle = sum(1 for slot in span if slot is None)
        events = len(busy) // config.channels
        dut._log.info(f"pipe {pipe}: {events} events of link {link} at W = {window}, C = {config.channels}, {idle} idle cycles")
        if events != streamed:
            bench.error(f"pipe {pipe} took {events} events after the release, the backlog was {streamed}")
        if idle:
            bench.error(f"pipe {pipe} was idle for {idle} cycles between events of the backlogged link")
    bench.finish(minimum_fragments=accepts)


def run_regrant(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_regrant",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_weights_two_pipelines():
    run_regrant(FOUR_TWO_PIPES, "weights_two_pipelines", 321)


def test_weights_at_defaults():
    run_regrant(DEFAULT, "weights_at_defaults", 323)


def test_one_link_two_pipelines():
    run_regrant(WIDEST, "one_link_two_pipelines", 325)


def test_one_link_streams_largest_window():
    run_regrant(WIDEST, "one_link_streams", 327)


def test_one_link_streams_six_channels():
    run_regrant(SIX_CHANNELS, "one_link_streams", 327)
