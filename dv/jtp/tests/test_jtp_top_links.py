import cocotb
import pytest

from jtp.model.jtp_model import LINK_CTRL, LINK_HEALTH, REG_LIVE
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp


async def set_delays(bench: JtpBench, delays: list[int]):
    # a link takes a new delay only while disabled, and joins again at its first usable crossing
    for link, delay in enumerate(delays):
        await bench.write(bench.link_address(link, LINK_CTRL), 0x4 | bench.delays[link] << 8)
        await bench.write(bench.link_address(link, LINK_CTRL), 0x4 | delay << 8)
        bench.delays[link] = delay
        bench.links.delays[link] = delay
        await bench.write(bench.link_address(link, LINK_CTRL), 0x5 | delay << 8)


async def write_buffer_rounds(bench: JtpBench):
    # a dropped frame followed by a frame in each cycle of the next interval, and a frame in
    # cycle 7 followed by one in cycle 0, on every link
    config = bench.config
    timing = bench.timing
    links = bench.links
    plan = {}
    base = bench.plan_from(16)
    for round in range(8):
        crossing = base + 6 * round
        for link in range(config.links):
            links.faults[link].planned[crossing] = "drop"
            plan[(link, crossing + 1)] = (round + link) % 8
        timing.request(crossing + links.delays[0] + 2, crossing)
        timing.request(crossing + links.delays[0] + 3, crossing + 1)
    base += 6 * 8
    for round in range(6):
        crossing = base + 6 * round
        for link in range(config.links):
            plan[(link, crossing)] = 7
            plan[(link, crossing + 1)] = 0
            if round % 2:
                links.faults[link].planned[crossing + 2] = "drop"
                plan[(link, crossing + 3)] = (round + link) % 8
        timing.request(crossing + 9, crossing)
        timing.request(crossing + 10, crossing + 1)
        timing.request(crossing + 12, crossing + 3)
    base += 6 * 6
    links.placement = lambda link, crossing: plan.get((link, crossing), 3)
    await bench.run_until_crossing(base + 24)
    await bench.drain()


@cocotb.test()
async def write_buffer(dut):
    bench = JtpBench(dut, Scenario(seed=51, delays=[0] * 16, honor_busy=False))
    await bench.bring_up()
    await write_buffer_rounds(bench)
    await set_delays(bench, [(link * 3) % 4 for link in range(bench.config.links)])
    await write_buffer_rounds(bench)
    await bench.check_counters()
    bench.finish(minimum_fragments=60)


@cocotb.test()
async def quarantine_and_rejoin(dut):
    scenario = Scenario(seed=53, weight=16, error_limit=64, stuck_limit=8, rejoin_count=10, ready_probability=0.9)
    bench = JtpBench(dut, scenario)
    await bench.bring_up()
    config = bench.config
    timing = bench.timing
    links = bench.links
    start = bench.plan_from(8)

    # error flood on link 2, dead link 5 without error weight, second frames on link 12
    await bench.write(bench.link_address(5, LINK_HEALTH), 0 | 64 << 16)
    for crossing in range(start, start + 10):
        links.faults[2].planned[crossing] = "frame_error"
        links.faults[12].planned[crossing] = "double"
    for crossing in range(start, start + 14):
        links.faults[5].planned[crossing] = "drop"
    for crossing in range(start + 2, start + 60, 3):
        timing.request(crossing, crossing - 2 - bench.rng.randrange(6))
    await bench.run_until_crossing(start + 6)
    for link in (2, 5, 12):
        await bench.read(bench.link_address(link, 0x0C))
    await bench.read(REG_LIVE)

    # force quarantine on link 7, and link 9 without auto-rejoin
    await bench.write(bench.link_address(7, LINK_CTRL), 0x7 | bench.delays[7] << 8)
    await bench.write(bench.link_address(9, LINK_CTRL), 0x3 | bench.delays[9] << 8)
    await bench.run_until_crossing(start + 20)
    for link in (2, 5, 7, 9, 12):
        await bench.read(bench.link_address(link, 0x0C))
        await bench.read(bench.link_address(link, 0x10))
    await bench.write(bench.link_address(7, LINK_CTRL), 0x5 | bench.delays[7] << 8)
    await bench.write(bench.link_address(9, LINK_CTRL), 0x1 | bench.delays[9] << 8)
    await bench.run_until_crossing(start + 40)
    await bench.read(bench.link_address(9, 0x0C))
    await bench.write(bench.link_address(9, LINK_CTRL), 0x5 | bench.delays[9] << 8)

    # disable and enable link 11 under traffic
    await bench.write(bench.link_address(11, LINK_CTRL), 0x4 | bench.delays[11] << 8)
    await bench.wait_cycles(20)
    await bench.write(bench.link_address(11, LINK_CTRL), 0x5 | bench.delays[11] << 8)
    await bench.run_until_crossing(start + 70)
    for link in range(config.links):
        await bench.read(bench.link_address(link, 0x0C))
        await bench.read(bench.link_address(link, 0x10))
    await bench.read(REG_LIVE)
    await bench.drain()
    await bench.check_counters()
    bench.finish(minimum_fragments=15)


@cocotb.test()
async def delay_writes(dut):
    # delay writes refused while a link is active and taken while it is quarantined, including
    # one that completes in the cycle after a strobe that would rejoin the link
    scenario = Scenario(seed=55, delays=[1] * 16, rejoin_count=2)
    bench = JtpBench(dut, scenario)
    await bench.bring_up()
    timing = bench.timing
    link = 6
    address = bench.link_address(link, LINK_CTRL)
    await bench.write(address, 0x5 | 2 << 8)
    delay = 1
    for attempt in range(12):
        await bench.write(address, 0x7 | delay << 8)
        await bench.wait_cycles(8 * 4 + attempt % 8)
        new_delay = 2 if delay == 1 else 1
        release = cocotb.start_soon(bench.write(address, 0x5 | delay << 8))
        change = cocotb.start_soon(bench.write(address, 0x5 | new_delay << 8))
        await release
        refused = await change
        if not refused:
            delay = new_delay
            bench.links.delays[link] = delay
            bench.delays[link] = delay
        start = timing.crossing + 2
        timing.request(start, start - 1)
        await bench.wait_cycles(8 * 8)
        await bench.read(bench.link_address(link, 0x0C))
        await bench.read(bench.link_address(link, 0x10))
    await bench.drain()
    await bench.check_counters()
    suppressed = bench.model.suppressed
    bench.dut._log.info(f"{suppressed} delay writes completed right after a strobe that would have rejoined the link")
    bench.finish(minimum_fragments=10)


@pytest.mark.parametrize("testcase", ["write_buffer", "quarantine_and_rejoin", "delay_writes"])
def test_links(testcase):
    run_jtp("test_jtp_top_links", testcase, DEFAULT)


def test_write_buffer_8_links():
    run_jtp("test_jtp_top_links", "write_buffer", LINKS_8)
