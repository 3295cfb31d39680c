import json
import math

import cocotb
import pytest

from jtp.model import jtp_algo
from jtp.model.jtp_algo import Row
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, FULL, run_jtp
from jtp_traffic import add_link_faults
from tb.runner import ROOT

RESULTS = ROOT / "build" / "targets"

# targets of the requirements
LATENCY_LIMIT = 32
RATE_MHZ = 1.0
READOUT_LIMIT = 200
READOUT_PERCENTILE = 99.9
READY_THROTTLED = 0.5

# crossings of a run in make test, and of the full measurements that TARGET_RUN=full selects
TEST_CROSSINGS = {"latency": 1500, "rate": 10000, "isolation": 6000}
FULL_CROSSINGS = {"latency": 20000, "rate": 100000, "isolation": 80000}
SEEDS = {"latency": 101, "rate": 103, "isolation": 107}

BAD_LINK = 5


def crossings(name: str) -> int:
    return (FULL_CROSSINGS if FULL else TEST_CROSSINGS)[name]


def percentile(values, percent: float) -> int:
    ordered = sorted(values)
    rank = max(math.ceil(percent / 100 * len(ordered)), 1)
    return ordered[rank - 1]


def report(name: str, figures: dict):
    RESULTS.mkdir(parents=True, exist_ok=True)
    figures["run"] = "full" if FULL else "test"
    (RESULTS / f"jtp_{name}.json").write_text(json.dumps(figures, indent=1, sort_keys=True))


def readout_latencies(bench: JtpBench) -> list[int]:
    latencies = []
    for cycle, entry, words in bench.fragment_log:
        if entry is not None and entry.outcome == "full":
            accepted = bench.accept_cycles.get(entry.evid)
            if accepted is not None:
                latencies.append(cycle - accepted)
    return latencies


@cocotb.test()
async def latency(dut):
    # every crossing gets one record at one latency, with occupancy up to every core tower
    bench = JtpBench(dut, Scenario(seed=SEEDS["latency"], ready_probability=0.7))
    await bench.bring_up()
    add_link_faults(bench, 0.005)
    first = bench.plan_from(2)
    last = first + crossings("latency")
    bench.timing.plan_poisson(2.0, first, last, latency=20, spread=10)
    await bench.run_until_crossing(last)
    bench.timing.requests = {}
    await bench.drain()
    latencies = bench.check_invariants()
    valid = [record for record in bench.model.records if record.valid]
    figures = {"records": len(bench.rt.records), "valid_crossings": len(valid), "latency_cycles": sorted(latencies)}
    report("latency", figures)
    bench.dut._log.info(f"latency target: {figures}")
    if not latencies or max(latencies) > LATENCY_LIMIT:
        bench.error(f"real-time latency {sorted(latencies)} cycles, the target is at most {LATENCY_LIMIT}")
    if len(bench.rt.records) != len(valid):
        bench.error(f"{len(bench.rt.records)} real-time records for {len(valid)} valid crossings")
    bench.finish(minimum_records=crossings("latency") - 10)


@cocotb.test()
async def rate(dut):
    # 1 MHz Poisson accepts with tower readout and TREADY high
    bench = JtpBench(dut, Scenario(seed=SEEDS["rate"], towers=True, honor_busy=True))
    await bench.bring_up()
    first = bench.plan_from(60)
    last = first + crossings("rate")
    bench.timing.plan_poisson(RATE_MHZ, first, last, latency=40, spread=0)
    await bench.run_until_crossing(first - 2)
    busy_before = bench.busy_cycles
    await bench.run_until_crossing(last)
    busy = bench.busy_cycles - busy_before
    bench.timing.requests = {}
    await bench.drain()
    latencies = readout_latencies(bench)
    figure = percentile(latencies, READOUT_PERCENTILE) if latencies else None
    figures = {
        "accepts": len(bench.timing.issued),
        "vetoed": len(bench.timing.vetoed),
        "busy_cycles": busy,
        "fragments": len(latencies),
        "p99_9_cycles": figure,
        "max_cycles": max(latencies) if latencies else None,
    }
    expired = [entry for entry in bench.model.entries if entry.outcome != "full"]
    figures["not_whole"] = len(expired)
    report("rate", figures)
    bench.dut._log.info(f"rate target: {figures}")
    if expired:
        bench.error(f"{len(expired)} accepts without a whole fragment")
    if busy or bench.timing.vetoed:
        bench.error(f"busy_o high for {busy} cycles at {RATE_MHZ} MHz")
    if figure is None or figure > READOUT_LIMIT:
        bench.error(f"last fragment word {figure} cycles after the accept at the {READOUT_PERCENTILE}th percentile, the target is {READOUT_LIMIT}")
    bench.finish(minimum_fragments=crossings("rate") // 60)


@cocotb.test()
async def isolation(dut):
    # one link errors on every crossing, is quarantined, and the output takes half the words
    scenario = Scenario(seed=SEEDS["isolation"], ready_probability=READY_THROTTLED, towers=True, honor_busy=True)
    bench = JtpBench(dut, scenario)
    await bench.bring_up()
    timing = bench.timing
    config = bench.config
    first = bench.plan_from(40)
    last = first + crossings("isolation")
    timing.plan_poisson(RATE_MHZ, first, last, latency=40, spread=0)
    await bench.run_until_crossing(first - 20)
    clean_latencies = set(bench.check_invariants())
    # the first crossing with the bad link's rows is processed about 4 + A strobes from now
    bad_from = bench.cycle + 8 * (5 + bench.model.align)
    for crossing in range(timing.crossing + 1, last + 50):
        bench.links.faults[BAD_LINK].planned[crossing] = "frame_error"
    await bench.run_until_crossing(last)
    timing.requests = {}
    await bench.drain()

    # every record from the bad link on equals the algorithm with that link's towers zeroed
    mismatches = 0
    checked = 0
    zero_row = Row((0,) * 12)
    for processing in bench.model.records:
        if not processing.valid or processing.start < bad_from:
            continue
        rows = list(processing.rows)
        rows[BAD_LINK] = zero_row
        used = processing.used & ~(1 << BAD_LINK)
        settings = bench.model.bank_settings(processing.bank)
        expected = jtp_algo.process_crossing(rows, used, settings, config.links, config.top_k, bcid=processing.bcid, bank=processing.bank)
        seen = processing.record
        mask = (1 << 96) - 1
        checked += 1
        if expected.words[1:] != seen.words[1:] or (expected.words[0] ^ seen.words[0]) & mask:
            mismatches += 1
        if not (seen.zeroed_links >> BAD_LINK & 1):
            bench.error(f"crossing {processing.crossing} does not show link {BAD_LINK} zeroed")
    latencies = set(bench.check_invariants())
    entries = bench.model.entries
    lost = [entry for entry in entries if entry.outcome != "full"]
    quarantines = bench.model.link_counters[BAD_LINK]["quarantines"].exact()
    figures = {
        "records_checked": checked,
        "records_differing": mismatches,
        "latency_before": sorted(clean_latencies),
        "latency_after": sorted(latencies),
        "accepts": len(bench.timing.issued),
        "fragments_whole": len(entries) - len(lost),
        "accepts_not_whole": len(lost),
        "quarantines": quarantines,
        "vetoed": len(bench.timing.vetoed),
    }
    report("isolation", figures)
    bench.dut._log.info(f"isolation target: {figures}")
    if mismatches or not checked:
        bench.error(f"{mismatches} of {checked} records differ from the algorithm with link {BAD_LINK} zeroed")
    if latencies != clean_latencies:
        bench.error(f"real-time latency {sorted(latencies)} after the link went bad, {sorted(clean_latencies)} before")
    if lost or bench.timing.vetoed or len(entries) != len(bench.timing.issued):
        bench.error(f"{len(lost)} accepts without a whole fragment, {len(bench.timing.vetoed)} vetoed by busy")
    if quarantines < 1:
        bench.error(f"link {BAD_LINK} was never quarantined")
    bench.finish(minimum_fragments=crossings("isolation") // 60)


@pytest.mark.parametrize("testcase", ["latency", "rate", "isolation"])
def test_target(testcase):
    run_jtp("test_jtp_top_targets", testcase, DEFAULT, seed=SEEDS[testcase])
