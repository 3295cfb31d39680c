import cocotb
import pytest

from jtp.model.jtp_model import LINK_CTRL
from jtp.tb.bench import JtpBench, Scenario
from jtp_top import DEFAULT, LINKS_8, run_jtp


@cocotb.test()
async def frame_floods(dut):
    # some links send a frame in every cycle of several intervals, each with its own towers and
    # frame-error flag, so the first frame of each interval is the one kept and the row has the
    # second-frame bit; the links are disabled, enabled or delayed differently
    bench = JtpBench(dut, Scenario(seed=261, delays=[link % 4 for link in range(16)], error_limit=0, stuck_limit=0, ready_probability=0.9))
    bench.check_sent = False
    await bench.bring_up()
    config = bench.config
    timing = bench.timing
    rng = bench.rng
    await bench.write(bench.link_address(3, LINK_CTRL), 0x4 | bench.delays[3] << 8)
    flooded = 0
    for round in range(12):
        crossing = timing.crossing + 2
        await bench.run_until_crossing(crossing)
        start = timing.strobe_cycle
        links = rng.sample(range(config.links), 3) + [3]
        for cycle in range(start, start + 8 * 3):
            for link in links:
                data = rng.randrange(1 << 120) | (timing.bcid_of(crossing + (cycle - start) // 8 - bench.delays[link]) & 0xFF) << 120
                bench.links.planned.setdefault(cycle, []).append((link, data, int(rng.random() < 0.2)))
                flooded += 1
        for index in range(3):
            timing.request(crossing + index + 6, crossing + index - bench.delays[0], offset=rng.randrange(8))
        await bench.run_until_crossing(crossing + 12)
    await bench.drain()
    await bench.check_counters()
    bench.dut._log.info(f"{flooded} extra frames")
    bench.finish(minimum_fragments=30)


@pytest.mark.parametrize("testcase", ["frame_floods"])
def test_frames(testcase):
    run_jtp("test_jtp_top_frames", testcase, DEFAULT)


def test_frames_8_links():
    run_jtp("test_jtp_top_frames", "frame_floods", LINKS_8)
