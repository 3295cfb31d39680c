import cocotb

from model.rod_model import (
    EV_ACCEPTS_LOST,
    QUEUE_DEPTH,
    REG_ACCEPTS,
    REG_ACCEPTS_LOST,
    REG_BUSY_LEVEL,
    REG_LINK_CTRL,
    REG_STICKY,
    BuildConfig,
    Header,
)
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from tb.timing_driver import TimingDriver
from test_top_counters import read_counter

DEFAULT = BuildConfig()
NARROW = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

WINDOW = 5
# windows start this far after the accepted crossing, so every entry stays queued through a burst
OFFSET = 60
LATENCY = 2
PEAK = 2
LAST_CYCLE = 7
STICKY_ACCEPT_LOST = 1 << 1
DELAYS = [0, 3, 7, 15]


# A trigger that sees busy_o in the cycle in which it drives an accept. From the cycle in which
# busy rises it sends at most its allowance of accepts, and vetoes the rest while busy stays high.
class AllowanceTrigger(TimingDriver):

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.allowance = QUEUE_DEPTH
        self.busy_now = False
        self.sent_while_busy = 0

    def step(self, cycle: int, busy: bool):
        if busy and not self.busy_now:
            self.sent_while_busy = 0
        self.busy_now = busy
        result = super().step(cycle, busy)
        if result[3] and busy:
            self.sent_while_busy += 1
        return result

    def vetoed_by_busy(self, crossing: int) -> bool:
        return self.busy_now and self.sent_while_busy >= self.allowance


class AllowanceBench(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.timing = AllowanceTrigger(
            self.rng,
            orbit=scenario.orbit,
            first_bcid=scenario.first_bcid,
            first_evid=self.rng.randrange(1 << 24),
            latency=scenario.latency,
            honor_busy=True,
        )
        self.history = {}
        self.headers = []

    # the weights are made for a pulse peaking at the window's third sample, where the pulses are placed
    def build_coefficients(self):
        windows = self.bank_window
        self.bank_window = [(window, -PEAK) for window, _ in windows]
        super().build_coefficients()
        self.bank_window = windows

    def check_busy(self, busy: int, link_busy: int):
        self.history[self.edge] = (busy, link_busy)
        super().check_busy(busy, link_busy)

    def on_fragment(self, words, edge):
        self.headers.append(Header.unpack(words[0]))
        super().on_fragment(words, edge)

    def expect_level(self, name: str, seen, first: int, last: int, value: int):
        for edge in range(first, last + 1):
            if seen(self.history[edge]) != value:
                self.error(f"{name} is {1 - value} in cycle {edge}, expected {value} from cycle {first} to {last}")
                return


def allowance_scenario(seed: int, config: BuildConfig) -> Scenario:
    enabled = [link < len(DELAYS) for link in range(config.links)]
    delays = [DELAYS[link % len(DELAYS)] for link in range(config.links)]
    return Scenario(
        seed=seed,
        crossings=600,
        latency=LATENCY,
        window=(WINDOW, WINDOW),
        offset=(OFFSET, OFFSET),
        delays=delays,
        links_enabled=enabled,
        out_of_time=0.0,
    )


def plan(bench: AllowanceBench, crossing: int, offset: int, force: bool = False):
    bench.timing.request(crossing, target=crossing - LATENCY, offset=offset, force=force)
    bench.links.add_triggered([crossing - LATENCY + OFFSET + PEAK])
    bench.links.digitize()


async def settle(bench: AllowanceBench, crossing: int):
    # every window written and every fragment sent
    await bench.run_until_crossing(crossing + OFFSET + WINDOW + max(DELAYS) + 2)
    await bench.drain()


def check_fragments(bench: AllowanceBench, issued: list, links_of):
    counts = {}
    for header in bench.headers:
        key = (header.evid, header.link)
        counts[key] = counts.get(key, 0) + 1
    for index, (_, _, evid) in enumerate(issued):
        for link in range(bench.config.links):
            expected = int(link in links_of(index))
            if counts.get((evid, link), 0) != expected:
                bench.error(f"accept {index + 1} (evid 0x{evid:06x}): {counts.get((evid, link), 0)} fragments of link {link}, expected {expected}")


async def burst(bench: AllowanceBench, position: int, level: int):
    # accepts one a crossing up to the level, the last of them in the given cycle of its crossing,
    # then the trigger's whole allowance from the first cycle of each following crossing
    timing = bench.timing
    allowance = QUEUE_DEPTH - level
    await bench.write(REG_BUSY_LEVEL, (level << 8) | 0xF)
    timing.allowance = allowance
    first = timing.crossing + 5
    for index in range(level - 1):
        plan(bench, first + index, bench.rng.randrange(8))
    reach = first + level - 1
    plan(bench, reach, position)
    for index in range(1, allowance + 2):
        plan(bench, reach + index, 0)
    issued_before = len(timing.issued)
    vetoed_before = len(timing.vetoed)
    await bench.run_until_crossing(reach + allowance + 3)

    issued = timing.issued[issued_before:]
    vetoed = timing.vetoed[vetoed_before:]
    what = f"level {level}, accept {level} in cycle {position} of its crossing"
    if len(issued) != QUEUE_DEPTH or len(vetoed) != 1:
        bench.error(f"{what}: the trigger sent {len(issued)} accepts and held back {len(vetoed)}, expected {QUEUE_DEPTH} and 1")
    if len(issued) >= level:
        start = issued[0][0]
        reached = issued[level - 1][0]
        last = issued[-1][0]
        bench.dut._log.info(f"{what}: accepts in cycles {[cycle for cycle, _, _ in issued]}")
        bench.expect_level(f"{what}: busy_o", lambda seen: seen[0], start, reached, 0)
        bench.expect_level(f"{what}: busy_o", lambda seen: seen[0], reached + 1, last + 1, 1)
    await settle(bench, reach + allowance + 1)
    return issued


async def busy_allowance(dut, seed: int, steps: list):
    config = NARROW if int(dut.LINKS.value) == NARROW.links else DEFAULT
    bench = AllowanceBench(dut, allowance_scenario(seed, config))
    await bench.bring_up()
    enabled = {link for link in range(config.links) if bench.enabled[link]}

    issued = []
    for position, level in steps:
        issued += await burst(bench, position, level)

    check_fragments(bench, issued, lambda index: enabled)
    flagged = [header for header in bench.headers if header.flags & EV_ACCEPTS_LOST]
    if flagged:
        bench.error(f"{len(flagged)} fragments carry the accepts-lost flag, the first of evid 0x{flagged[0].evid:06x}")
    for name, address, expected, mask in (
        ("ACCEPTS", REG_ACCEPTS, len(issued), 0xFFFFFFFF),
        ("ACCEPTS_LOST", REG_ACCEPTS_LOST, 0, 0xFFFFFFFF),
        ("STICKY", REG_STICKY, 0, STICKY_ACCEPT_LOST),
    ):
        value, _ = await read_counter(bench, address)
        if (value ^ expected) & mask:
            bench.error(f"{name} reads 0x{value:x}, expected 0x{expected:x} under mask 0x{mask:x}")
    bench.finish(minimum_fragments=len(issued) * len(enabled))


@cocotb.test()
async def allowance_from_last_cycle(dut):
    """The queue level reached in the last cycle of a crossing, then the whole allowance of four accepts."""
    await busy_allowance(dut, 701, [(LAST_CYCLE, 12)])


@cocotb.test()
async def allowance_every_cycle(dut):
    """The accept that reaches the queue level in every cycle of its crossing, at several levels."""
    steps = [(0, 12), (1, 9), (2, 14), (3, 12), (4, 6), (5, 15), (6, 12), (7, 11)]
    await busy_allowance(dut, 709, steps)


@cocotb.test()
async def link_level(dut):
    """Per-link busy raised by the accept that brings each link to the link level, with the queue level out of reach."""
    config = NARROW if int(dut.LINKS.value) == NARROW.links else DEFAULT
    scenario = allowance_scenario(719, config)
    scenario.links_enabled = [link < 3 for link in range(config.links)]
    scenario.extra_writes = [(REG_BUSY_LEVEL, 0x1F06)]
    bench = AllowanceBench(dut, scenario)
    await bench.bring_up()
    timing = bench.timing
    late = 3

    # link 3 is enabled after the second accept, so it reaches the level two accepts after the others
    first = timing.crossing + 5
    crossings = [first, first + 1] + [first + 4 + index for index in range(6)]
    positions = [7, 7, 7, 0, 4, LAST_CYCLE, 1, 2]
    for crossing, position in zip(crossings, positions):
        plan(bench, crossing, position, force=True)
    await bench.run_until_crossing(first + 2)
    await bench.write(bench.link_address(late, REG_LINK_CTRL), 0x5 | (bench.delays[late] << 8))
    bench.enabled[late] = True
    if timing.crossing >= crossings[2]:
        bench.error(f"the enable of link {late} completed in crossing {timing.crossing}, after the third accept was due")
    await bench.run_until_crossing(crossings[-1] + 2)

    issued = list(timing.issued)
    if len(issued) != len(crossings):
        bench.error(f"{len(issued)} accepts sent, {len(crossings)} planned")
    else:
        cycles = [cycle for cycle, _, _ in issued]
        dut._log.info(f"accepts in cycles {cycles}")
        start, early_level, late_level, last = cycles[0], cycles[5], cycles[7], cycles[-1] + 1
        for link in range(late):
            name = f"link_busy_o[{link}]"
            bench.expect_level(name, lambda seen, link=link: seen[1] >> link & 1, start, early_level, 0)
            bench.expect_level(name, lambda seen, link=link: seen[1] >> link & 1, early_level + 1, last, 1)
        name = f"link_busy_o[{late}]"
        bench.expect_level(name, lambda seen: seen[1] >> late & 1, start, late_level, 0)
        bench.expect_level(name, lambda seen: seen[1] >> late & 1, late_level + 1, last, 1)
        bench.expect_level("busy_o", lambda seen: seen[0], start, early_level, 0)
        bench.expect_level("busy_o", lambda seen: seen[0], early_level + 1, last, 1)
    await settle(bench, crossings[-1])

    check_fragments(bench, issued, lambda index: set(range(late)) | ({late} if index >= 2 else set()))
    value, _ = await read_counter(bench, REG_ACCEPTS_LOST)
    if value:
        bench.error(f"ACCEPTS_LOST reads {value}")
    bench.finish(minimum_fragments=late * len(crossings))


def run_allowance(config: BuildConfig, testcase: str, seed: int):
    run(
        "test_top_busy_allowance",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_allowance_from_last_cycle_default():
    run_allowance(DEFAULT, "allowance_from_last_cycle", 701)


def test_allowance_from_last_cycle_narrow():
    run_allowance(NARROW, "allowance_from_last_cycle", 701)


def test_allowance_every_cycle_default():
    run_allowance(DEFAULT, "allowance_every_cycle", 709)


def test_allowance_every_cycle_narrow():
    run_allowance(NARROW, "allowance_every_cycle", 709)


def test_link_level_default():
    run_allowance(DEFAULT, "link_level", 719)


def test_link_level_narrow():
    run_allowance(NARROW, "link_level", 719)
