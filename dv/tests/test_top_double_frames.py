import cocotb

from model.rod_model import REG_ERRORS, ROW_FLAGS, BuildConfig, Header
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run
from test_top_counters import quiet

SMALLEST = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

# link 1 sends a second frame with the frame-error flag, link 2 one with a wrong BCID byte, and link 3
# one with other samples only, each in the last cycle of the interval after a clean first frame
ERROR_LINK, BCID_LINK, LATE_LINK = 1, 2, 3
SPAN = 8


@cocotb.test()
async def second_frames_do_not_mark_rows(dut):
    """A second frame in a crossing is dropped whatever it carries: the row keeps the first frame and its status."""
    scenario = Scenario(seed=379, crossings=1400, window=(5, 5), delays=[0, 1, 2, 3], out_of_time=0.0)
    bench = Bench(dut, scenario)
    headers = []

    def take(words, edge):
        headers.append(Header.unpack(words[0]))
        bench.on_fragment(words, edge)

    bench.daq.on_fragment = take
    await bench.bring_up()
    timing = bench.timing
    links = bench.links
    config = bench.config
    bcid_bit = 1 << (config.channels * config.sample_width)

    first = bench.plan_from()
    doubled = range(first, first + SPAN)
    original = links.on_strobe
    seconds = {ERROR_LINK: 0, BCID_LINK: 0, LATE_LINK: 0}

    def on_strobe(cycle, crossing, interval):
        original(cycle, crossing, interval)
        last = cycle + interval - 1
        for link in seconds:
            target = crossing - links.delays[link]
            if target not in doubled:
                continue

            # a first frame planned in the last cycle moves one cycle earlier, so the extra one is second
            planned = links.planned.get(last, [])
            for entry in [entry for entry in planned if entry[0] == link]:
                planned.remove(entry)
                links.planned.setdefault(last - 1, []).append(entry)
            data = links.frame(link, target) ^ 0x3FF
            error = 0
            if link == ERROR_LINK:
                error = 1
            elif link == BCID_LINK:
                data ^= bcid_bit
            links.planned.setdefault(last, []).append((link, data, error))
            seconds[link] += 1

    links.on_strobe = on_strobe
    for crossing in range(first - 3, first + SPAN + 6, 2):
        timing.request(crossing + 8, target=crossing)
    timing.plan_poisson(1.0, first + SPAN + 20, first + 200)
    bench.plan_pulses()
    errors_before = [await bench.read(bench.link_address(link, REG_ERRORS)) for link in range(config.links)]
    await bench.run_until_crossing(first + 220)
    await quiet(bench)
    await bench.check_registers()

    # no header carries a row flag, and each doubled crossing counts as errored
    for header in headers:
        if header.flags & ROW_FLAGS:
            bench.error(f"link {header.link} evid 0x{header.evid:06x}: row flags 0x{header.flags & ROW_FLAGS:02x} from a dropped second frame")
    for link in seconds:
        errors = (await bench.read(bench.link_address(link, REG_ERRORS))) - errors_before[link]
        if errors != SPAN or seconds[link] != SPAN:
            bench.error(f"link {link}: ERRORS rose by {errors} for {seconds[link]} crossings with a second frame, expected {SPAN}")
    bench.expect_all_live()
    bench.finish(minimum_fragments=config.links * 10)


def test_second_frames_do_not_mark_rows():
    run(
        "test_top_double_frames",
        "sch_tb_top",
        parameters=SMALLEST.parameters(),
        extra_sources=[TB_TOP],
        seed=379,
        testcase="second_frames_do_not_mark_rows",
    )
