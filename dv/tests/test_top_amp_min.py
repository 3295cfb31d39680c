import re

import cocotb
import pytest

from model.filter_model import FLAG_PHASE_INVALID
from model.rod_model import REG_AMP_MIN, BuildConfig
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()

# minimum amplitudes written in turn, each while events accepted under the one before wait behind TREADY
MINIMUMS = (300, 8, 150, 40)


def moderate_amplitudes(rng, shape):
    return rng.uniform(20.0, 450.0, shape)


@cocotb.test()
async def amp_min_meets_waiting_events(dut):
    """AMP_MIN written while events accepted under the old minimum wait in the derandomizers behind a low TREADY."""
    scenario = Scenario(seed=337, crossings=2400, random_channels=0, ready_probability=1.0)
    bench = Bench(dut, scenario)
    invalid = {}

    def take(words, edge):
        for word in words[1 : bench.config.fragment_words]:
            for half in (0, 64):
                flagged = bool((word >> (half + 4)) & FLAG_PHASE_INVALID)
                invalid[flagged] = invalid.get(flagged, 0) + 1
        bench.on_fragment(words, edge)

    bench.daq.on_fragment = take
    await bench.bring_up()
    timing = bench.timing
    model = bench.model

    first = bench.plan_from()
    writes = []
    for round_index, minimum in enumerate(MINIMUMS):
        start = first + 240 * round_index
        for index in range(16):
            timing.request(start + 2 * index)
        writes.append((start + 40, minimum))
    timing.plan_poisson(1.0, writes[-1][0] + 1, writes[-1][0] + 120)
    bench.plan_pulses(amplitudes=moderate_amplitudes)

    for at, minimum in writes:
        await bench.run_until_crossing(at - 42)
        bench.daq.hold(bench.edge, bench.edge + 8 * 90)
        await bench.run_until_crossing(at)
        waiting = sum(1 for event in model.events if event.queued is True and not event.seen)
        await bench.write(REG_AMP_MIN, minimum)
        dut._log.info(f"AMP_MIN {minimum} written in crossing {bench.timing.crossing} with {waiting} events waiting")
        if waiting < 4:
            bench.error(f"only {waiting} events wait when AMP_MIN {minimum} is written")
    await bench.run_until_crossing(writes[-1][0] + 120)
    await bench.drain()
    await bench.check_registers()

    # every minimum of the sequence met events under the one before it
    minimums = sorted({event.amp_min for event in model.events if event.queued is True})
    dut._log.info(f"events under minimums {minimums}, records by phase-invalid flag {invalid}")
    if len(minimums) != len(MINIMUMS) or invalid.get(True, 0) < 100 or invalid.get(False, 0) < 100:
        bench.error(f"events ran under minimums {minimums} with records by phase-invalid flag {invalid}, too narrow")

    # records that differ from the model, and how many of them differ in the phase-invalid flag
    differing = flipped = 0
    for problem in model.errors:
        found = re.search(r"record 0x([0-9a-f]+), expected 0x([0-9a-f]+)", problem)
        if found:
            seen, expected = (int(value, 16) for value in found.groups())
            differing += 1
            flipped += bool((seen ^ expected) >> 4 & FLAG_PHASE_INVALID)
    dut._log.info(f"{differing} records differ from the model, {flipped} of them in the phase-invalid flag")
    bench.finish(minimum_fragments=DEFAULT.links * 40)


@pytest.mark.xfail(strict=True, reason="the pipeline applies AMP_MIN as it stands when a channel is reconstructed, not as it stood at the event's accept")
def test_amp_min_meets_waiting_events():
    run(
        "test_top_amp_min",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=337,
        testcase="amp_min_meets_waiting_events",
    )
