import random

import cocotb

from model.rod_model import REG_EVENTS, BuildConfig
from tb.bench import Scenario
from tb.runner import TB_TOP, run
from test_top_order import FREE_PACKETS, OrderBench, rule_order_errors, set_links

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

CYCLES_PER_CROSSING = 8
ROUNDS = 40
ACCEPTS_PER_ROUND = 8
STALL = 80


@cocotb.test()
async def order_across_sequence_wrap(dut):
    """Stalled mixtures of accepts and live masks, round after round, for more than 300 accepts."""
    scenario = Scenario(seed=367, crossings=ROUNDS * 200 + 800, latency=10, window=(5, 5), delays=[0, 1, 2, 3], out_of_time=0.0)
    bench = OrderBench(dut, scenario)
    await bench.bring_up()
    config = bench.config
    timing = bench.timing
    model = bench.model
    rng = random.Random(367)
    violations = 0
    judged = 0

    for round_index in range(ROUNDS):
        # accepts on adjacent or near crossings, with one link leaving and coming back among them
        first = timing.crossing + 24
        offsets = sorted(rng.sample(range(0, 16), ACCEPTS_PER_ROUND))
        for offset in offsets:
            timing.request(first + offset)
        leaving = rng.randrange(config.links)
        bench.plan_pulses()
        numbers = len(model.events)

        await bench.run_until_crossing(first - 2)
        base = [await bench.read(bench.link_address(link, REG_EVENTS)) for link in range(config.links)]
        release = bench.edge + CYCLES_PER_CROSSING * STALL
        bench.daq.hold(bench.edge, release)
        await bench.run_until_crossing(first + offsets[ACCEPTS_PER_ROUND // 2] - 1)
        await set_links(bench, {leaving: False})
        await bench.run_until_crossing(first + 17)
        await set_links(bench, {leaving: True})

        # every fragment is complete in its output buffer before TREADY rises
        queued = [event for event in model.events[numbers:] if event.queued is True]
        expected = [sum(1 for event in queued if event.live[link] is True) for link in range(config.links)]
        await bench.wait_until(lambda: bench.edge >= release - 20 * CYCLES_PER_CROSSING, CYCLES_PER_CROSSING * STALL, "the completion check")
        for link in range(config.links):
            completed = (await bench.read(bench.link_address(link, REG_EVENTS)) - base[link]) & 0xFFFFFFFF
            if completed != expected[link]:
                bench.error(f"round {round_index}: link {link} completed {completed} of its {expected[link]} fragments before TREADY rose")
        bench.daq.releases[release] = sum(expected) * config.fragment_words
        await bench.wait_until(lambda: bench.edge >= release, CYCLES_PER_CROSSING * STALL, "the release")
        await bench.drain(quiet=64)

        arrivals = [(link, number) for edge, link, number, _ in bench.arrivals if edge >= release and number is not None and number >= numbers]
        if len(arrivals) != sum(expected) or len(queued) != ACCEPTS_PER_ROUND:
            bench.error(f"round {round_index}: {len(arrivals)} fragments left of {sum(expected)}, {len(queued)} accepts queued")
        errors = rule_order_errors(arrivals, FREE_PACKETS)
        for message in errors[:4]:
            bench.error(f"round {round_index}, accepts from {numbers}: {message}")
        violations += len(errors)
        judged += max(0, len(arrivals) - FREE_PACKETS)
        if bench.daq.gap_budget:
            bench.error(f"round {round_index}: {bench.daq.gap_budget} waiting words never left")
            bench.daq.gap_budget = 0

    accepts = sum(1 for event in model.events if event.queued is True)
    dut._log.info(f"{accepts} accepts in {ROUNDS} rounds, {judged} packets judged, {violations} out of order")
    if accepts < ROUNDS * ACCEPTS_PER_ROUND:
        bench.error(f"only {accepts} accepts were queued")
    await bench.check_registers()
    bench.finish(minimum_fragments=ROUNDS * ACCEPTS_PER_ROUND * 2)


def test_order_across_sequence_wrap():
    run(
        "test_top_order_wrap",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=367,
        testcase="order_across_sequence_wrap",
    )
