import cocotb

from model.rod_model import REG_LINK_STATUS, REG_STICKY, BuildConfig
from tb.bench import Bench, Scenario
from tb.link_driver import LinkFaults
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()


@cocotb.test()
async def link_failure_and_rejoin(dut):
    # a link dies inside an event window, goes stuck and rejoins, and another floods errors
    scenario = Scenario(seed=31, crossings=2000, stuck_limit=32, rejoin_count=64, ready_probability=0.8)
    bench = Bench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    failure = first + 300 - scenario.latency
    bench.links.faults[4] = LinkFaults(dead=[(failure, failure + 150)])
    bench.links.faults[7] = LinkFaults(erroring=[(failure + 40, failure + 90)])
    bench.links.faults[10] = LinkFaults(bcid_slip=0.05, double=0.05, drop=0.02)
    timing.plan_poisson(0.8, first, first + 1500)

    # windows that straddle the crossing where link 4 stops
    for shift in (-5, -1, 0, 2):
        crossing = failure + shift + scenario.latency
        timing.requests.pop(crossing, None)
        timing.request(crossing)
    bench.plan_pulses()

    await bench.run_until_crossing(failure + scenario.latency + 60)
    await bench.read(bench.link_address(4, REG_LINK_STATUS))
    await bench.read(bench.link_address(7, REG_LINK_STATUS))
    await bench.run_until_crossing(first + 1500)
    await bench.drain()
    await bench.check_registers()

    link = model.links[4]
    late = [event for event in model.events if event.crossing > failure + 400 + scenario.latency and event.live[4]]
    if not late:
        bench.error("link 4 never came back into the live mask")
    if not any(event.live[7] is False for event in model.events):
        bench.error("link 7 was never quarantined")
    dut._log.info(f"link 4 sent {link.events.value} fragments, link 7 sent {model.links[7].events.value}")
    bench.finish(minimum_fragments=16 * 20)


@cocotb.test()
async def queue_overflow(dut):
    # a trigger that ignores busy overruns the accept queue while TREADY is low
    scenario = Scenario(seed=41, crossings=1400, honor_busy=False)
    bench = Bench(dut, scenario)
    await bench.bring_up()
    model = bench.model

    first = bench.plan_from()
    for index in range(40):
        bench.timing.request(first + index)
    for index in range(10):
        bench.timing.request(first + 200 + 3 * index)
    bench.plan_pulses()
    await bench.run_until_crossing(first - 2)
    bench.daq.hold(bench.edge, bench.edge + 150 * 8)
    await bench.run_until_crossing(first + 260)
    await bench.drain()
    await bench.check_registers()
    await bench.read(REG_STICKY)
    if model.accepts_lost.value == 0:
        bench.error("no accept was lost")
    dut._log.info(f"{model.accepts.value} accepts queued, {model.accepts_lost.value} lost")
    bench.finish(minimum_fragments=16 * 20)


@cocotb.test()
async def timing_errors(dut):
    # event ID jumps, a short strobe interval and a BCID step of two
    scenario = Scenario(seed=47, crossings=2000, ready_probability=0.9)
    bench = Bench(dut, scenario)
    await bench.bring_up()
    model = bench.model
    timing = bench.timing

    first = bench.plan_from()
    timing.plan_poisson(1.0, first, first + 1200)
    jumps = 0
    for crossing in sorted(timing.requests):
        if crossing >= first and jumps < 6 and bench.rng.random() < 0.1:
            timing.requests[crossing].evid = (timing.next_evid + 1000 + jumps) & 0xFFFFFF
            jumps += 1
    timing.irregular(first + 300, period=5)
    timing.irregular(first + 800, bcid_step=2)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 1200)
    await bench.drain()
    await bench.check_registers()
    strobe_errors = sum(1 for event in model.events if event.strobe_error)
    if model.timing_errors.value != 2 or not strobe_errors:
        bench.error(f"{model.timing_errors.value} timing errors and {strobe_errors} strobe-error events in the model")
    bench.finish(minimum_fragments=16 * 20)


def run_errors(testcase: str, seed: int):
    run(
        "test_top_errors",
        "sch_tb_top",
        parameters=DEFAULT.parameters(),
        extra_sources=[TB_TOP],
        seed=seed,
        testcase=testcase,
    )


def test_link_failure_and_rejoin():
    run_errors("link_failure_and_rejoin", 31)


def test_queue_overflow():
    run_errors("queue_overflow", 41)


def test_timing_errors():
    run_errors("timing_errors", 47)
