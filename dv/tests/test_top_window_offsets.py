import cocotb

from model.rod_model import EV_WINDOW_LOST, EVID_MOD, REG_SWAP_CTRL, REG_SWAP_EVID, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import quiet

DEFAULT = BuildConfig()

# bank 0 places the window after the accepted crossing, bank 1 as far before it as the field allows
OFFSETS = (100, -128)
WINDOWS = (9, 5)


@cocotb.test()
async def extreme_window_offsets(dut):
    """Windows that start 100 crossings after the accepted crossing, then 128 before it after a swap."""
    scenario = Scenario(seed=359, crossings=2600, window=WINDOWS, offset=OFFSETS, latency=60, ready_probability=0.9)
    bench = Bench(dut, scenario)
    by_event = {}

    def take(words, edge):
        header = Header.unpack(words[0])
        by_event.setdefault((header.evid, header.bcid), {})[header.link] = (edge, header)
        bench.on_fragment(words, edge)

    bench.daq.on_fragment = take

    # weights are solved for a pulse inside the window, so they are built for ordinary offsets
    bench.bank_window = [(window, -(window // 2)) for window in WINDOWS]
    bench.build_coefficients()
    bench.bank_window = list(zip(WINDOWS, OFFSETS))
    await bench.bring_up()
    model = bench.model
    timing = bench.timing
    config = bench.config

    # future windows: accepts that name their own crossing wait more than 100 crossings for their rows
    first = bench.plan_from(margin=140)
    for index in range(6):
        timing.request(first + 8 * index, target=first + 8 * index)
    timing.plan_poisson(1.0, first + 50, first + 400)
    planned_first = len(timing.targets)

    # past windows at the field's limit, some reaching back beyond the ring
    second = first + 560
    for index, back in enumerate((0, 100, 300, 370, 375, 380, 390, 400)):
        timing.request(second + 6 * index, target=second + 6 * index - back)
    timing.plan_poisson(1.0, second + 60, second + 300)
    bench.plan_pulses()

    # pulses inside the windows as well as at the accepted crossings
    shifted = [target + OFFSETS[0] + WINDOWS[0] // 2 for target in timing.targets[:planned_first]]
    shifted += [target + OFFSETS[1] + WINDOWS[1] // 2 for target in timing.targets[planned_first:]]
    bench.links.add_triggered([target for target in shifted if target >= 0])
    bench.links.digitize()

    await bench.run_until_crossing(first + 420)
    await bench.write(REG_SWAP_EVID, timing.next_evid % EVID_MOD)
    await bench.write(REG_SWAP_CTRL, 1)
    await bench.run_until_crossing(second + 320)
    await quiet(bench)
    await bench.check_registers()

    # the model checks that no window is read before its last row is written
    early = lost = future = 0
    for event in model.events:
        if event.queued is not True:
            continue
        fragments = by_event.get((event.evid, event.bcid), {})
        if len(fragments) != config.links:
            bench.error(f"{event.describe()}: {len(fragments)} fragments")
        if event.bank == 0:
            future += 1
            if any(header.flags & EV_WINDOW_LOST for _, header in fragments.values()):
                bench.error(f"{event.describe()}: a window after the accepted crossing was marked lost")
        for link, (_, header) in fragments.items():
            lost += bool(header.flags & EV_WINDOW_LOST)
            if header.window != WINDOWS[event.bank]:
                bench.error(f"{event.describe()} link {link}: W {header.window}, bank {event.bank} has {WINDOWS[event.bank]}")
        early += event.bank == 1
    dut._log.info(f"{future} events with the window after the accepted crossing, {early} before it, {lost} windows lost")
    if future < 10 or early < 10 or lost < config.links:
        bench.error(f"{future} future and {early} past events with {lost} windows lost, too few")
    bench.finish(minimum_fragments=config.links * 25)


def test_extreme_window_offsets():
    run(
        "test_top_window_offsets",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=359,
        testcase="extreme_window_offsets",
    )
