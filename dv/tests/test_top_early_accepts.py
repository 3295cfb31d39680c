import cocotb

from model.rod_model import (
    EV_ACCEPTS_LOST,
    EV_WINDOW_LOST,
    REG_ACCEPTS,
    REG_ACCEPTS_LOST,
    REG_CTRL,
    REG_EVID_MISMATCH,
    REG_LINK_CTRL,
    REG_STATUS,
    REG_STICKY,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    BuildConfig,
    Header,
)
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import read_counter

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

STICKY_ACCEPT_LOST = 1 << 1
EVID_MASK = 0xFFFFFF

class EarlyBench(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.headers = []

    def on_fragment(self, words, edge):
        self.headers.append((edge, Header.unpack(words[0])))
        super().on_fragment(words, edge)

    def headers_of(self, evid: int) -> list:
        return [header for _, header in self.headers if header.evid == evid]


async def accept_early(bench: EarlyBench, evids: list, spacing: int = 8) -> list:
    # one accept every spacing cycles from a few cycles ahead, while no strobe runs
    timing = bench.timing
    first = bench.edge + 4
    for index, evid in enumerate(evids):
        timing.accept_at(first + spacing * index, bench.rng.randrange(timing.orbit), evid)
    before = len(timing.direct_issued)
    await bench.wait_edges(spacing * len(evids) + 4)
    return timing.direct_issued[before:]


async def start_strobes(bench: EarlyBench, lead: int = 12):
    # the first strobe also carries an accept of its own crossing, which is evaluated against it
    timing = bench.timing
    first = timing.crossing + 1
    timing.request(first, target=first, offset=0, force=True)
    timing.request(first + 1, target=first, offset=3, force=True)
    timing.start(bench.edge + lead)
    await bench.run_until_crossing(first + 2)


async def normal_traffic(bench: EarlyBench, crossings: int = 400):
    timing = bench.timing
    first = bench.plan_from()
    timing.plan_poisson(2.0, first, first + crossings)
    bench.plan_pulses()
    await bench.run_until_crossing(first + crossings)
    await bench.drain()


def check_early_events(bench: EarlyBench, issued: list, masks: list, banks: list):
    # each early accept is queued, lost from the start and sent by every link active at the accept
    model = bench.model
    for (cycle, _, evid), mask, bank in zip(issued, masks, banks):
        events = [event for event in model.events if event.early and event.evid == evid and event.edge == cycle]
        if len(events) != 1:
            bench.error(f"early accept at edge {cycle} evid 0x{evid:06x}: {len(events)} model events")
            continue
        event = events[0]
        if event.queued is not True or event.live_mask() != mask or event.bank != bank:
            bench.error(
                f"{event.describe()}: model queued {event.queued}, live 0x{event.live_mask():x}, bank {event.bank}, "
                f"the test expects queued, live 0x{mask:x}, bank {bank}"
            )
        headers = bench.headers_of(evid)
        links = sorted(header.link for header in headers)
        expected_links = [link for link in range(bench.config.links) if mask >> link & 1]
        if links != expected_links:
            bench.error(f"early evid 0x{evid:06x}: fragments of links {links}, expected {expected_links}")
        for header in headers:
            if header.flags & ~EV_ACCEPTS_LOST != EV_WINDOW_LOST or header.live != mask or header.bank != bank:
                bench.error(
                    f"early evid 0x{evid:06x} link {header.link}: flags 0x{header.flags:02x}, live 0x{header.live:x}, "
                    f"bank {header.bank}, expected window-lost alone, live 0x{mask:x}, bank {bank}"
                )


async def check_counters(bench: EarlyBench, accepts: int, lost: int | None, sticky: int):
    model = bench.model
    values = {}
    for name, address, counter in (
        ("ACCEPTS", REG_ACCEPTS, model.accepts),
        ("ACCEPTS_LOST", REG_ACCEPTS_LOST, model.accepts_lost),
        ("EVID_MISMATCH", REG_EVID_MISMATCH, model.evid_mismatch),
        ("STICKY", REG_STICKY, model.sticky),
    ):
        values[name], _ = await read_counter(bench, address)
        if values[name] != counter.value:
            bench.error(f"{name} is {values[name]}, the model has {counter.value}")
    if lost is None:
        if values["ACCEPTS"] + values["ACCEPTS_LOST"] != accepts or not values["ACCEPTS_LOST"]:
            bench.error(f"ACCEPTS {values['ACCEPTS']} and ACCEPTS_LOST {values['ACCEPTS_LOST']} for {accepts} accepts, some dropped")
    elif values["ACCEPTS"] != accepts or values["ACCEPTS_LOST"] != lost:
        bench.error(f"ACCEPTS {values['ACCEPTS']} and ACCEPTS_LOST {values['ACCEPTS_LOST']}, expected {accepts} and {lost}")
    if values["EVID_MISMATCH"]:
        bench.error(f"EVID_MISMATCH is {values['EVID_MISMATCH']}, no queued accept differs from an announced event ID")
    if values["STICKY"] != sticky:
        bench.error(f"STICKY is 0x{values['STICKY']:x}, expected 0x{sticky:x}")
    bench.dut._log.info(", ".join(f"{name} {value}" for name, value in values.items()))


@cocotb.test()
async def early_accepts_at_power_up(dut):
    # links enabled before strobes start, one of them between the early accepts
    scenario = Scenario(seed=601, crossings=900, window=(5, 5), delays=[0, 1, 2, 3], links_enabled=[True, True, True, False])
    bench = EarlyBench(dut, scenario)
    await bench.start()
    await bench.configure(enable=True)

    # no event ID has been announced, and none of these follows another
    issued = await accept_early(bench, [0x5A5A5A, 0x000000, 0xC0FFEE])
    await bench.write(bench.link_address(3, REG_LINK_CTRL), 0x5 | (bench.delays[3] << 8))
    bench.enabled[3] = True
    issued += await accept_early(bench, [0x123456, 0x654321])
    masks = [0x7] * 3 + [0xF] * 2

    await start_strobes(bench)
    await normal_traffic(bench)
    await bench.check_registers()
    check_early_events(bench, issued, masks, [0] * len(issued))
    await check_counters(bench, len(issued) + len(bench.timing.issued), 0, 0)
    bench.finish(minimum_fragments=SMALLEST.links * 20)


@cocotb.test()
async def early_accepts_fill_queue(dut):
    # early accepts behind a stalled output fill the accept queue, so some are dropped
    scenario = Scenario(seed=607, crossings=900, window=(5, 5))
    bench = EarlyBench(dut, scenario)
    await bench.start()
    await bench.configure(enable=True)

    count = 48
    bench.daq.hold(0, bench.edge + 8 * count + 40)
    evids = [(0x400000 + index) & EVID_MASK for index in range(count)]
    issued = await accept_early(bench, evids)
    await bench.wait_edges(40)

    await start_strobes(bench)
    await normal_traffic(bench)
    await bench.check_registers()
    dropped = [event for event in bench.model.events if event.early and event.queued is False]
    queued = [event for event in bench.model.events if event.early and event.queued is True]
    if not dropped or len(dropped) + len(queued) != count:
        bench.error(f"{len(queued)} early accepts queued and {len(dropped)} dropped of {count}")
    flagged = [header for _, header in bench.headers if header.flags & EV_ACCEPTS_LOST]
    if not flagged:
        bench.error("no fragment carries the accepts-lost flag")
    kept = [entry for entry in issued if entry[2] in {event.evid for event in queued}]
    check_early_events(bench, kept, [0xF] * len(kept), [0] * len(kept))
    await check_counters(bench, count + len(bench.timing.issued), None, STICKY_ACCEPT_LOST)
    bench.finish(minimum_fragments=SMALLEST.links * 20)


@cocotb.test()
async def early_accepts_after_reset(dut):
    # a reset in traffic, the links enabled again, and accepts before the first new strobe
    scenario = Scenario(seed=613, crossings=1400, window=(5, 5), ready_probability=0.7)
    bench = EarlyBench(dut, scenario)
    await bench.bring_up()
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(1.0, first, first + 400)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 250)
    if bench.model.fragments_seen == 0:
        bench.error("no fragment arrived before the reset")

    timing.stop()
    await bench.wait_edges(3)
    bench.assert_reset(6)
    timing.requests = {}
    issued_before = len(timing.issued)
    await bench.configure(enable=True)

    announced = timing.next_evid
    issued = await accept_early(bench, [announced, (announced + 0x10) & EVID_MASK, None, 0xFFFFFF])
    await start_strobes(bench)
    await normal_traffic(bench)
    await bench.check_registers()
    check_early_events(bench, issued, [0xF] * len(issued), [0] * len(issued))
    await check_counters(bench, len(issued) + len(timing.issued) - issued_before, 0, 0)
    bench.finish(minimum_fragments=SMALLEST.links * 20)


async def arm_swap(bench: EarlyBench, evid: int):
    await bench.write(REG_SWAP_EVID, evid)
    await bench.write(REG_SWAP_CTRL, 1)


async def check_status(bench: EarlyBench, bank: int):
    value, _ = await read_counter(bench, REG_STATUS)
    if value & 0x3 != bank:
        bench.error(f"STATUS 0x{value:08x}: active bank {value & 1} and arm {value >> 1 & 1}, expected bank {bank} and no arm")


def check_normal_banks(bench: EarlyBench, swap_evid: int | None):
    # accepts from the swap's event ID on take bank 1, earlier ones bank 0
    swapped = False
    for event in bench.model.events:
        if event.early or event.queued is not True:
            continue
        if swap_evid is not None and (event.evid - swap_evid) % (1 << 24) < (1 << 23):
            swapped = True
        for header in bench.headers_of(event.evid):
            if header.bank != int(swapped or swap_evid is None):
                bench.error(f"{event.describe()} link {header.link}: bank {header.bank}, swapped {swapped}")


@cocotb.test()
async def early_accept_takes_swap(dut):
    # the swap is armed for the event ID of the second early accept
    scenario = Scenario(seed=619, crossings=900, window=(5, 5), offset=(-2, -1))
    bench = EarlyBench(dut, scenario)
    await bench.start()
    await bench.configure(enable=False)
    evids = [0x200010, 0x200020, 0x200021]
    await arm_swap(bench, evids[1])
    await bench.write(REG_CTRL, 1)

    issued = await accept_early(bench, evids)
    await check_status(bench, 1)
    await start_strobes(bench)
    await normal_traffic(bench)
    await bench.check_registers()
    check_early_events(bench, issued, [0xF] * 3, [0, 1, 1])
    check_normal_banks(bench, None)
    await check_counters(bench, len(issued) + len(bench.timing.issued), 0, 0)
    bench.finish(minimum_fragments=SMALLEST.links * 20)


@cocotb.test()
async def early_accepts_before_swap(dut):
    # the block is enabled, then the swap is armed for an accept after the first strobe
    scenario = Scenario(seed=631, crossings=900, window=(5, 5), offset=(-2, -1))
    bench = EarlyBench(dut, scenario)
    await bench.start()
    await bench.configure(enable=True)
    evids = [0x7FFFF0, 0x7FFFF2, 0x7FFFF4]
    swap_evid = 0x7FFFF4 + 1 + 6
    await arm_swap(bench, swap_evid)

    issued = await accept_early(bench, evids)
    await start_strobes(bench)
    await normal_traffic(bench)
    await bench.check_registers()
    await check_status(bench, 1)
    check_early_events(bench, issued, [0xF] * 3, [0] * 3)
    check_normal_banks(bench, swap_evid)
    await check_counters(bench, len(issued) + len(bench.timing.issued), 0, 0)
    bench.finish(minimum_fragments=SMALLEST.links * 20)


def run_early(testcase: str, seed: int):
    run(
        "test_top_early_accepts",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_early_accepts_at_power_up():
    run_early("early_accepts_at_power_up", 601)


def test_early_accepts_fill_queue():
    run_early("early_accepts_fill_queue", 607)


def test_early_accepts_after_reset():
    run_early("early_accepts_after_reset", 613)


def test_early_accept_takes_swap():
    run_early("early_accept_takes_swap", 619)


def test_early_accepts_before_swap():
    run_early("early_accepts_before_swap", 631)
