import bisect
import json
import math
import os
import random
from concurrent.futures import ThreadPoolExecutor

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from model.rod_model import (
    CH_RAW_DROPPED,
    LINK_BASE,
    LINK_STRIDE,
    REG_BUSY_XINGS,
    REG_LINK_STATUS,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    BuildConfig,
    Header,
)
from tb.bench import BUSY_LAG, Bench, Scenario
from tb.runner import ROOT, TB_TOP, run

DEFAULT = BuildConfig()
RESULTS = ROOT / "build" / "targets"

CROSSING_US = 0.025

# targets of the requirements
RATE_MHZ = 1.0
LATENCY_LIMIT = 640
LATENCY_PERCENTILE = 99.9
ISOLATION_TOLERANCE = 0.20
SHARE_TOLERANCE = 0.05
READY_THROTTLED = 0.5

# channel occupancy of the rate measurement, from the specification
OCCUPANCY = 0.05

# a hot pulse stays above the threshold at the lowest calibration of either bank, and a quiet one
# stays below it even with an out-of-time pulse on top
THRESHOLD_COUNTS = 300
HOT_AMPLITUDE = (500.0, 850.0)
QUIET_AMPLITUDE = (0.0, 30.0)

# raw credit that never limits a full-raw link at 1 MHz
OPEN_RAW_RATE = 255
OPEN_RAW_BURST = 0xFFFF

# about 3% errored crossings, which keeps the default error score well below its limit
BAD_LINK = 5
BAD_FRAME_ERROR = 0.01
BAD_BCID_SLIP = 0.01
BAD_DROP = 0.01

# accepts of a run in make test, and of the full measurements that TARGET_RUN=full selects
TEST_ACCEPTS = {"rate": 1000, "full_raw": 500, "isolation": 500}
FULL_ACCEPTS = {"rate": 5000, "full_raw": 5000, "isolation": 5000}

SEEDS = {"rate": 101, "full_raw": 103, "isolation": 107}


def occupancy_amplitudes(rng, shape):
    hot = rng.random(shape) < OCCUPANCY
    return rng.uniform(*HOT_AMPLITUDE, shape) * hot + rng.uniform(*QUIET_AMPLITUDE, shape) * ~hot


def set_thresholds(bench: Bench, threshold: int, links=None):
    for bank in (0, 1):
        for (link, _), coef in bench.coefs[bank].items():
            if links is None or link in links:
                coef.threshold = threshold


def percentile(values, percent: float) -> int:
    # nearest rank, so the figure is a latency that was seen
    ordered = sorted(values)
    rank = max(math.ceil(percent / 100 * len(ordered)), 1)
    return ordered[rank - 1]


def summary(values) -> dict:
    if not values:
        return {"count": 0}
    return {
        "count": len(values),
        "mean": sum(values) / len(values),
        "p50": percentile(values, 50),
        "p99": percentile(values, 99),
        "p99.9": percentile(values, 99.9),
        "max": max(values),
    }


class TargetBench(Bench):
    """Bench that only counts the busy checks of a cycle that repeats a settled one.

    When the model state and both busy outputs equal those of the previous cycle, and every output
    with an expectation has matched it for BUSY_LAG cycles, the cycle cannot fail, so the streaks
    are brought up to date at the next change instead.
    """

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.busy_state = None
        self.busy_skipped = 0
        self.busy_judged = 0
        self.busy_names = ["busy_o"] + [f"link_busy_o[{link}]" for link in range(self.config.links)]

    def check_busy(self, busy: int, link_busy: int):
        state = (self.model.version, busy, link_busy)
        if state == self.busy_state:
            self.busy_skipped += 1
            return
        self.catch_up_busy()
        super().check_busy(busy, link_busy)

        combined, per_link = self.busy_expected
        seen = [busy] + [link_busy >> link & 1 for link in range(self.config.links)]
        judged = 0
        for name, expected, value in zip(self.busy_names, [combined] + list(per_link), seen):
            if expected is None:
                continue
            if self.busy_streaks[name][1] < BUSY_LAG or bool(value) != expected:
                self.busy_state = None
                return
            judged += 1
        self.busy_state = state
        self.busy_judged = judged

    def catch_up_busy(self):
        if self.busy_skipped:
            for name, (expected, streak) in self.busy_streaks.items():
                self.busy_streaks[name] = (expected, streak + self.busy_skipped)
            self.busy_checks += self.busy_skipped * self.busy_judged
            self.busy_skipped = 0

    def finish(self, minimum_fragments: int = 1):
        self.catch_up_busy()
        super().finish(minimum_fragments)


class FaultyLink:
    """Frame errors, BCID slips and missing frames on one link, drawn from a generator of their own.

    The faults are applied to frames that the link driver has already planned, so every other
    link sees the same frames at the same cycles as in a run without them.
    """

    def __init__(self, bench: Bench, link: int, seed: int):
        self.links = bench.links
        self.link = link
        self.rng = random.Random(seed)
        self.bcid_bit = 1 << (bench.config.channels * bench.config.sample_width)
        self.plan = self.links.on_strobe
        self.links.on_strobe = self.on_strobe
        self.counts = {"frame_error": 0, "bcid_slip": 0, "missing": 0}

    def on_strobe(self, cycle: int, crossing: int, interval: int):
        self.plan(cycle, crossing, interval)
        error, slip, drop = (self.rng.random() for _ in range(3))
        for when in range(cycle, cycle + interval):
            frames = self.links.planned.get(when, [])
            for index, (link, data, flag) in enumerate(frames):
                if link != self.link:
                    continue
                if drop < BAD_DROP:
                    del frames[index]
                    self.counts["missing"] += 1
                    return
                if error < BAD_FRAME_ERROR:
                    flag = 1
                    self.counts["frame_error"] += 1
                if slip < BAD_BCID_SLIP:
                    data ^= self.bcid_bit
                    self.counts["bcid_slip"] += 1
                frames[index] = (link, data, flag)
                return


class Recorder:
    """Keeps the edge of every word transfer and the word counts of every fragment, and counts raw requests."""

    def __init__(self, bench: Bench):
        self.bench = bench
        self.fragments = []
        self.transfers = []
        self.requested = 0
        self.channels = 0
        self.monitor_step = bench.daq.step
        bench.daq.step = self.step
        bench.daq.on_fragment = self.take

    def step(self, edge: int, valid: int, data: int, last: int) -> int:
        ready = self.monitor_step(edge, valid, data, last)
        if valid and ready:
            self.transfers.append(edge)
        return ready

    def take(self, words, edge):
        config = self.bench.config
        header = Header.unpack(words[0])
        dropped = 0
        for channel in range(config.channels):
            index = 1 + channel // 2
            flags = (words[index] >> (64 * (channel % 2) + 4)) & 0xFF if index < len(words) else 0
            dropped += bool(flags & CH_RAW_DROPPED)
        self.requested += bin(header.raw_mask).count("1") + dropped
        self.channels += config.channels
        self.fragments.append((edge, header.link, len(words), header.raw_words))
        self.bench.on_fragment(words, edge)


async def run_to_crossing(bench: Bench, crossing: int):
    # most of the wait in one trigger, the last crossings edge by edge
    remaining = crossing - bench.timing.crossing - 2
    if remaining > 0:
        await ClockCycles(bench.dut.clk_i, 8 * remaining, rising=False)
    await bench.run_until_crossing(crossing)


def link_address(link: int, offset: int) -> int:
    return LINK_BASE + LINK_STRIDE * link + offset


def output_floor(events) -> list:
    # latency of an ideal output that sends every event's words in accept order from the accept on
    finish = None
    latencies = []
    for accepted, words in events:
        start = accepted if finish is None else max(finish, accepted)
        finish = start + words
        latencies.append(finish - accepted)
    return latencies


async def measured_run(dut, scenario: Scenario, accepts: int, full_raw: bool = False, bad_link: int | None = None) -> dict:
    bench = TargetBench(dut, scenario)
    bench.build_coefficients()
    set_thresholds(bench, -(1 << 15) if full_raw else THRESHOLD_COUNTS)
    faulty = None
    if bad_link is not None:
        set_thresholds(bench, -(1 << 15), links=(bad_link,))
        faulty = FaultyLink(bench, bad_link, scenario.seed + 1)
    recorder = Recorder(bench)
    await bench.bring_up()

    # poisson accepts, with a bank swap half way
    timing = bench.timing
    crossings = round(accepts / (RATE_MHZ * CROSSING_US))
    first = bench.plan_from()
    timing.plan_poisson(RATE_MHZ, first, first + crossings)
    bench.plan_pulses(amplitudes=None if full_raw else occupancy_amplitudes)
    swap_evid = (timing.next_evid + len(timing.requests) // 2) % (1 << 24)
    await bench.write(REG_SWAP_EVID, swap_evid)
    await bench.write(REG_SWAP_CTRL, 1)

    await run_to_crossing(bench, first + crossings)
    await bench.drain(limit=200000)
    last_crossing = timing.crossing
    busy_crossings = sum(1 for crossing in range(first, last_crossing) if timing.busy_seen.get(crossing))

    # counters and link state
    config = bench.config
    link_busy_counts = []
    quarantined = []
    for link in range(config.links):
        link_busy_counts.append(await bench.read(link_address(link, REG_BUSY_XINGS)))
        if (await bench.read(link_address(link, REG_LINK_STATUS))) & 0x2:
            quarantined.append(link)
    await bench.check_registers()
    bench.expect_all_live()

    # latency of each accept, over all its fragments, and of each link's fragment
    model = bench.model
    event_latency = []
    link_latency = [[] for _ in range(config.links)]
    banks = [0, 0]
    for event in model.events:
        if event.queued is not True:
            continue
        banks[event.bank] += 1
        live = [link for link in range(config.links) if event.live[link]]
        if not live or any(link not in event.seen for link in live):
            continue
        event_latency.append((max(event.seen[link] for link in live) - event.edge, event.edge, event.number))
        for link in live:
            link_latency[link].append(event.seen[link] - event.edge)

    # idle output cycles, and fragments of later accepts that left first, while the slowest accepts waited
    tail = percentile([latency for latency, _, _ in event_latency], LATENCY_PERCENTILE) if event_latency else 0
    slowest = [entry for entry in event_latency if entry[0] >= tail]
    idle = 0
    overtaken = 0
    for latency, edge, number in slowest:
        moved = bisect.bisect_right(recorder.transfers, edge + latency) - bisect.bisect_right(recorder.transfers, edge)
        idle += latency - moved
        for later in model.events[number + 1 :]:
            overtaken += sum(1 for seen in later.seen.values() if seen < edge + latency)

    # words of each event, for the ideal output
    event_words = {}
    for edge, link, count, raw_words in recorder.fragments:
        event_words[edge, link] = count
    per_event = []
    for event in model.events:
        if event.queued is True and event.seen:
            per_event.append((event.edge, sum(event_words.get((edge, link), 0) for link, edge in event.seen.items())))

    # output shares from the first accept to the last, without the bad link's raw words
    words = [0] * config.links
    fragments_in_window = [0] * config.links
    fragments_total = [0] * config.links
    first_accept_edge = timing.issued[0][0] if timing.issued else 0
    last_accept_edge = timing.issued[-1][0] if timing.issued else 0
    for edge, link, count, raw_words in recorder.fragments:
        fragments_total[link] += 1
        if first_accept_edge <= edge <= last_accept_edge:
            words[link] += count - (raw_words if link == bad_link else 0)
            fragments_in_window[link] += 1

    result = {
        "seed": scenario.seed,
        "accepts": len(timing.issued),
        "vetoed": len(timing.vetoed),
        "vetoed_crossings": [request.crossing for request in timing.vetoed],
        "crossings": last_crossing - first,
        "busy_crossings": busy_crossings,
        "link_busy_crossings": link_busy_counts,
        "quarantined": quarantined,
        "fragments": model.fragments_seen,
        "link_fragments": fragments_total,
        "banks": banks,
        "occupancy": recorder.requested / recorder.channels if recorder.channels else 0.0,
        "raw_shipped": [link.raw_channels_shipped for link in model.links],
        "raw_dropped": [link.raw_channels_dropped for link in model.links],
        "latency": summary([latency for latency, _, _ in event_latency]),
        "slowest": len(slowest),
        "slowest_idle": idle,
        "slowest_overtaken": overtaken,
        "output_floor": summary(output_floor(per_event)),
        "link_latency": [summary(values) for values in link_latency],
        "share_words": words,
        "share_fragments": fragments_in_window,
        "faults": faulty.counts if faulty else {},
        "problems": len(bench.errors) + len(model.errors) + len(bench.daq.errors),
    }
    path = cocotb.plusargs.get("results")
    if path:
        with open(path, "w") as file:
            json.dump(result, file, indent=1)
    bench.finish(minimum_fragments=config.links * accepts // 2)
    return result


def plus_int(name: str, default: int) -> int:
    return int(cocotb.plusargs.get(name, default))


@cocotb.test()
async def rate_occupancy(dut):
    scenario = Scenario(seed=plus_int("seed", SEEDS["rate"]), crossings=2000, random_channels=0)
    await measured_run(dut, scenario, plus_int("accepts", TEST_ACCEPTS["rate"]))


@cocotb.test()
async def rate_full_raw(dut):
    scenario = Scenario(
        seed=plus_int("seed", SEEDS["full_raw"]),
        crossings=2000,
        random_channels=0,
        raw_rate=OPEN_RAW_RATE,
        raw_burst=OPEN_RAW_BURST,
    )
    await measured_run(dut, scenario, plus_int("accepts", TEST_ACCEPTS["full_raw"]), full_raw=True)


@cocotb.test()
async def isolation(dut):
    scenario = Scenario(
        seed=plus_int("seed", SEEDS["isolation"]),
        crossings=2000,
        random_channels=0,
        ready_probability=READY_THROTTLED,
    )
    bad_link = BAD_LINK if plus_int("loaded", 0) else None
    await measured_run(dut, scenario, plus_int("accepts", TEST_ACCEPTS["isolation"]), bad_link=bad_link)


# runs and figures
def full_run() -> bool:
    return os.environ.get("TARGET_RUN") == "full"


def accepts_for(kind: str) -> int:
    return (FULL_ACCEPTS if full_run() else TEST_ACCEPTS)[kind]


def measure(testcase: str, name: str, kind: str, extra: list | None = None) -> tuple[dict | None, str | None]:
    # short and full runs keep their own folders and figures, so that make test can run beside them
    accepts = accepts_for(kind)
    name = f"{name}_{accepts}"
    RESULTS.mkdir(parents=True, exist_ok=True)
    path = RESULTS / f"{name}.json"
    path.unlink(missing_ok=True)
    seed = SEEDS[kind]
    failure = None
    try:
        run(
            "test_top_targets",
            "sch_tb_top",
            parameters=DEFAULT.parameters(),
            extra_sources=[TB_TOP],
            seed=seed,
            testcase=testcase,
            plusargs=[f"+accepts={accepts}", f"+seed={seed}", f"+results={path}"] + list(extra or []),
            ports_only=True,
            run_name=name,
        )
    except AssertionError as error:
        failure = str(error)
    result = json.loads(path.read_text()) if path.exists() else None
    return result, failure


def latency_row(name: str, figures: dict) -> str:
    counts = f"{figures['count']:>7} {figures['mean']:>8.1f}"
    return f"{name:<28} {counts} {figures['p50']:>6} {figures['p99']:>6} {figures['p99.9']:>7} {figures['max']:>6}"


def report(title: str, result: dict, throttled: bool = False):
    print(f"\n{title}: {result['accepts']} accepts over {result['crossings']} crossings, seed {result['seed']}")
    print(f"{'latency (cycles)':<28} {'count':>7} {'mean':>8} {'p50':>6} {'p99':>6} {'p99.9':>7} {'max':>6}")
    print(latency_row("accept to last word", result["latency"]))
    print(latency_row("ideal output, same words", result["output_floor"]))
    if not throttled:
        print(
            f"while the {result['slowest']} slowest accepts waited: {result['slowest_idle']} cycles without a transfer, "
            f"{result['slowest_overtaken']} fragments of later accepts sent"
        )
    print(
        f"busy crossings {result['busy_crossings']}, link busy counters {sum(result['link_busy_crossings'])}, "
        f"vetoed accepts {result['vetoed']}, fragments {result['fragments']}, events by bank {result['banks']}"
    )
    print(
        f"raw occupancy {100 * result['occupancy']:.2f}%, raw channels shipped {sum(result['raw_shipped'])}, "
        f"dropped {sum(result['raw_dropped'])}"
    )


def invariant_problems(result: dict | None, failure: str | None) -> list:
    if result is None:
        return [f"the run gave no figures: {failure}"]
    problems = []
    if failure:
        problems.append(f"model check: {failure}")
    if any(count != result["accepts"] for count in result["link_fragments"]):
        problems.append(f"fragments per link {result['link_fragments']} for {result['accepts']} accepts")
    if result["quarantined"]:
        problems.append(f"links {result['quarantined']} were quarantined")
    if not all(result["banks"]):
        problems.append(f"the swap did not happen, events by bank {result['banks']}")
    return problems


def test_rate():
    result, failure = measure("rate_occupancy", "rate", "rate")
    problems = invariant_problems(result, failure)
    assert result is not None, problems
    report("rate at 1 MHz, 5% occupancy, default raw credit", result)
    if result["busy_crossings"] or any(result["link_busy_crossings"]) or result["vetoed"]:
        problems.append(
            f"busy for {result['busy_crossings']} crossings, link busy counters {result['link_busy_crossings']}, "
            f"{result['vetoed']} accepts vetoed"
        )
    assert not problems, "; ".join(problems)

    # The full run of make rate fails on a missed latency target. The short run of make test rests
    # its 99.9th percentile on two accepts, so there a miss is reported as an expected failure,
    # which doc/known_issues.rst lists.
    if result["latency"]["p99.9"] > LATENCY_LIMIT:
        missed = f"99.9th percentile latency {result['latency']['p99.9']} cycles, the target is {LATENCY_LIMIT}"
        assert not full_run(), missed
        pytest.xfail(missed)


def test_full_raw():
    result, failure = measure("rate_full_raw", "full_raw", "full_raw")
    problems = invariant_problems(result, failure)
    assert result is not None, problems
    report("full raw at 1 MHz, raw credit open", result)
    if sum(result["raw_dropped"]):
        problems.append(f"{sum(result['raw_dropped'])} raw channels dropped")
    if result["vetoed"]:
        problems.append(f"{result['vetoed']} accepts vetoed by busy")
    assert not problems, "; ".join(problems)


def test_isolation():
    with ThreadPoolExecutor(max_workers=2) as pool:
        baseline_run = pool.submit(measure, "isolation", "isolation_baseline", "isolation", ["+loaded=0"])
        loaded_run = pool.submit(measure, "isolation", "isolation_loaded", "isolation", ["+loaded=1"])
        baseline, baseline_failure = baseline_run.result()
        loaded, loaded_failure = loaded_run.result()
    problems = [f"baseline: {problem}" for problem in invariant_problems(baseline, baseline_failure)]
    problems += [f"loaded: {problem}" for problem in invariant_problems(loaded, loaded_failure)]
    assert baseline is not None and loaded is not None, problems
    report("isolation baseline, TREADY 50%", baseline, throttled=True)
    report(f"isolation with link {BAD_LINK} erroring and hot", loaded, throttled=True)
    print(f"faults on link {BAD_LINK}: {loaded['faults']}")
    if baseline["accepts"] != loaded["accepts"] or baseline["vetoed_crossings"] != loaded["vetoed_crossings"]:
        problems.append(
            f"the runs issued different accepts: {baseline['accepts']} and {loaded['accepts']}, "
            f"vetoed in crossings {baseline['vetoed_crossings']} and {loaded['vetoed_crossings']}"
        )

    # latency of every other link against its own baseline
    print(f"\n{'link':>4} {'mean':>7} {'base':>7} {'ratio':>6} {'p99':>6} {'base':>6} {'ratio':>6} {'p99.9':>6} {'base':>6}")
    for link, (unloaded, measured) in enumerate(zip(baseline["link_latency"], loaded["link_latency"])):
        mean_ratio = measured["mean"] / unloaded["mean"]
        tail_ratio = measured["p99"] / unloaded["p99"]
        print(
            f"{link:>4} {measured['mean']:>7.1f} {unloaded['mean']:>7.1f} {mean_ratio:>6.3f} "
            f"{measured['p99']:>6} {unloaded['p99']:>6} {tail_ratio:>6.3f} {measured['p99.9']:>6} {unloaded['p99.9']:>6}"
        )
        if link == BAD_LINK:
            continue
        for what, ratio in (("mean", mean_ratio), ("99th percentile", tail_ratio)):
            if abs(ratio - 1) > ISOLATION_TOLERANCE:
                problems.append(f"link {link} {what} latency changed by a factor {ratio:.3f}")

    # output shares, in fragments over every link and in words over the links that behave alike
    fragments = loaded["share_fragments"]
    fragment_share = max(abs(count * len(fragments) / sum(fragments) - 1) for count in fragments)
    words = loaded["share_words"]
    alike = [count for link, count in enumerate(words) if link != BAD_LINK]
    word_share = max(abs(count * len(alike) / sum(alike) - 1) for count in alike)
    print(f"\nfragments per link while accepts arrive: {fragments}")
    print(f"words per link while accepts arrive, link {BAD_LINK} without its raw words: {words}")
    departure = f"{100 * fragment_share:.2f}% in fragments, {100 * word_share:.2f}% in words"
    print(f"largest departure from an equal share: {departure}")
    if fragment_share > SHARE_TOLERANCE or word_share > SHARE_TOLERANCE:
        problems.append(f"output shares depart from equal by {departure}")
    if not all(loaded["faults"].values()) or not loaded["raw_shipped"][BAD_LINK]:
        shipped = loaded["raw_shipped"][BAD_LINK]
        problems.append(f"link {BAD_LINK} was not erroring and hot: faults {loaded['faults']}, raw channels {shipped}")
    assert not problems, "; ".join(problems)
