import cocotb
import pytest

from jtp.model.jtp_model import LINK_CLEAN, LINK_CTRL, LINK_STATUS, REG_ALIGN, signed, wrap
from jtp.tb.bench import JtpBench, Scenario, config_from_dut
from jtp_top import DEFAULT, LINKS_8, run_jtp

JOINING = 1 << 2

# quiet crossings after the last check, so every record is out before the drain
TAIL = 12


async def until_crossing(bench: JtpBench, crossing: int):
    await bench.wait_until(lambda: bench.model.crossing == crossing, 8 * 40, f"crossing {crossing}")


async def enable_link(bench: JtpBench, link: int, delay: int, rest: int = 0x4) -> int:
    # S = K + 1 - d, with K the crossing open when the write completes
    await bench.write(bench.link_address(link, LINK_CTRL), 0x1 | rest | delay << 8)
    bench.delays[link] = delay
    bench.links.delays[link] = delay
    return wrap(bench.model.crossing + 1 - delay)


async def expect_joining(bench: JtpBench, link: int, joining: bool, why: str):
    status = await bench.read(bench.link_address(link, LINK_STATUS))
    if bool(status & JOINING) != joining:
        bench.error(f"link {link} {why}: LINK_STATUS 0x{status:08x}, joining expected {int(joining)}")


async def expect_first(bench: JtpBench, link: int, first: int):
    clean = await bench.read(bench.link_address(link, LINK_CLEAN))
    if clean >> 16 != first:
        bench.error(f"link {link}: LINK_CLEAN shows S = {clean >> 16}, expected {first}")


def processed_records(bench: JtpBench):
    # (processed crossing, words) of every real-time record, through the strobe that started it
    model = bench.model
    started = {processing.start: processing.crossing for processing in model.records + model.in_flight}
    latency = bench.config.rt_latency
    return [(started.get(cycle - latency), words) for cycle, words in bench.rt.records]


def check_inactive(bench: JtpBench, firsts: dict, disabled: set = frozenset(), since: int | None = None):
    # A was constant over these records, so link l is used for crossing n exactly when n is at or
    # after its S, and every link enabled long before is used throughout
    seen = {link: set() for link in firsts}
    for crossing, words in processed_records(bench):
        if crossing is None or (since is not None and signed(crossing - since) < 0):
            continue
        inactive = words[0] >> 112 & 0xFFFF
        for link in range(bench.config.links):
            if link in disabled:
                expected = True
            elif link in firsts:
                expected = signed(crossing - firsts[link]) < 0
                seen[link].add(expected)
            else:
                expected = False
            if bool(inactive >> link & 1) != expected:
                bench.error(f"crossing {crossing}: inactive bit of link {link} is {inactive >> link & 1}, "
                            f"expected {int(expected)} with S = {firsts.get(link)}")
    for link, outcomes in seen.items():
        if outcomes != {True, False}:
            bench.error(f"link {link}: records show it only {'inactive' if True in outcomes else 'used'}")


def request_accepts(bench: JtpBench, crossings: list):
    # crossings of the block, accepted a few strobes after they are processed
    offset = bench.timing.crossing - bench.model.crossing
    align = bench.model.align
    for crossing in crossings:
        bench.timing.request(crossing + offset + align + 2, crossing + offset, force=True)


@cocotb.test()
async def align_raised_after_join(dut):
    config = config_from_dut(dut)
    links = config.links
    scenario = Scenario(seed=71, align=1, delays=[0] * links, links_enabled=[False] + [True] * (links - 1),
                        ready_probability=0.9)
    bench = JtpBench(dut, scenario)
    await bench.bring_up(enable=False, load_banks=False)
    model = bench.model
    await bench.run_until_crossing(bench.timing.crossing + 20)

    # A = 1 and d = 0: joining at the strobe that opens S (G = 0), clear from the next (G = 1)
    first = await enable_link(bench, 0, 0)
    await until_crossing(bench, first)
    await expect_joining(bench, 0, True, "at G = 0 under A = 1")
    await until_crossing(bench, wrap(first + 1))
    await expect_joining(bench, 0, False, "at G = 1 under A = 1")

    # ALIGN 15 before the strobe that opens S + 2, which sets joining again (G = 2)
    await bench.write(REG_ALIGN, 15)
    if model.crossing != wrap(first + 1):
        bench.error(f"ALIGN 15 completed in crossing {model.crossing}, the case needs {wrap(first + 1)}")
    await bench.set_ctrl(True)
    opened = model.crossing if bench.timing.strobe_cycle == bench.cycle else wrap(model.crossing + 1)
    await until_crossing(bench, wrap(first + 2))
    await expect_joining(bench, 0, True, "at G = 2 under A = 15")
    request_accepts(bench, [wrap(first - 12), wrap(first - 1), first, wrap(first + 4)])

    # first used at the strobe that opens S + 15, for crossing S
    await until_crossing(bench, wrap(first + 14))
    await expect_joining(bench, 0, True, "at G = 14 under A = 15")
    await until_crossing(bench, wrap(first + 15))
    await expect_joining(bench, 0, False, "at G = 15 under A = 15")
    await expect_first(bench, 0, first)
    await bench.run_until_crossing(bench.timing.crossing + 8 + TAIL)
    await bench.drain()

    # the first strobe after the enable processes K - 15, before S
    records = processed_records(bench)
    if not records or records[0][0] != wrap(opened - 15):
        bench.error(f"first processed crossing {records[0][0] if records else None}, expected {wrap(opened - 15)}")
    check_inactive(bench, {0: first})
    await bench.check_counters()
    bench.finish(minimum_fragments=4, minimum_records=20)


@cocotb.test()
async def align_raised_while_joining(dut):
    # ALIGN goes from 4 to 10 while link 3 is joining (G = 2), while link L - 4 has joined at
    # G = 7 and while every other link has G = 16, so links 3 and L - 4 join again and the rest
    # stay used. Link L - 2 was enabled and disabled again just before, and its joining bit stays
    # clear.
    config = config_from_dut(dut)
    links = config.links
    late, joined, dropped = 3, links - 4, links - 2
    enabled = [link not in (late, joined, dropped) for link in range(links)]
    bench = JtpBench(dut, Scenario(seed=73, links_enabled=enabled, ready_probability=0.9))
    await bench.bring_up(enable=False, load_banks=False)
    model = bench.model
    await bench.run_until_crossing(bench.timing.crossing + 20)

    await enable_link(bench, dropped, 0)
    await bench.write(bench.link_address(dropped, LINK_CTRL), 0x4)
    first_joined = await enable_link(bench, joined, 0)
    await until_crossing(bench, wrap(first_joined + 5))
    await expect_joining(bench, joined, False, "at G = 5 under A = 4")
    first_late = await enable_link(bench, late, 2)
    await until_crossing(bench, wrap(model.crossing + 1))
    await expect_joining(bench, late, True, "at G = 2 under A = 4")

    await bench.write(REG_ALIGN, 10)
    raised = model.crossing
    if signed(raised - first_late) >= 4:
        bench.error(f"ALIGN 10 completed at G = {signed(raised - first_late)} of link {late}, the case needs it joining")
    await bench.set_ctrl(True)
    await until_crossing(bench, wrap(raised + 1))
    await expect_joining(bench, joined, True, "after ALIGN 10")
    await expect_joining(bench, late, True, "after ALIGN 10")
    await expect_joining(bench, dropped, False, "disabled, after ALIGN 10")
    request_accepts(bench, [wrap(first_joined - 1), first_joined, first_late])
    await until_crossing(bench, wrap(first_late + 11))
    await expect_joining(bench, joined, False, "at G >= 10 under A = 10")
    await expect_joining(bench, late, False, "at G >= 10 under A = 10")
    await bench.run_until_crossing(bench.timing.crossing + TAIL)
    await bench.drain()

    check_inactive(bench, {late: first_late, joined: first_joined}, disabled={dropped})
    await bench.check_counters()
    bench.finish(minimum_fragments=3, minimum_records=15)


@cocotb.test()
async def link_ctrl_rewrites(dut):
    # link 5 is enabled at A = 6 with d = 1 and rewritten during joining and after it with the
    # enable already set, once with auto-rejoin clear. Link 7 waits disabled at d = 0 and is
    # enabled with d = 3, so its S and G follow the new delay.
    config = config_from_dut(dut)
    links = config.links
    rewritten, redelayed = 5, 7
    delays = [link % 3 for link in range(links)]
    delays[redelayed] = 0
    enabled = [link not in (rewritten, redelayed) for link in range(links)]
    bench = JtpBench(dut, Scenario(seed=75, align=6, delays=delays, links_enabled=enabled, ready_probability=0.9))
    await bench.bring_up()
    model = bench.model
    await bench.run_until_crossing(bench.timing.crossing + 10)
    since = wrap(model.crossing - model.align + 1)

    first = await enable_link(bench, rewritten, 1)
    request_accepts(bench, [wrap(first - 1), first])
    await until_crossing(bench, wrap(first + 2))
    await bench.write(bench.link_address(rewritten, LINK_CTRL), 0x105)
    await bench.write(bench.link_address(rewritten, LINK_CTRL), 0x101)
    await expect_joining(bench, rewritten, True, "after rewrites during joining")
    await expect_first(bench, rewritten, first)
    await until_crossing(bench, wrap(first + 8))
    await expect_joining(bench, rewritten, False, "at G = 8 under A = 6")
    await bench.write(bench.link_address(rewritten, LINK_CTRL), 0x105)
    await until_crossing(bench, wrap(first + 9))
    await expect_joining(bench, rewritten, False, "after a rewrite once joined")
    await expect_first(bench, rewritten, first)

    first_redelayed = await enable_link(bench, redelayed, 3)
    request_accepts(bench, [wrap(first_redelayed - 1), first_redelayed])
    if (await bench.read(bench.link_address(redelayed, LINK_CTRL))) != 0x305:
        bench.error("LINK_CTRL of the enable with a new delay does not read back 0x305")
    await expect_first(bench, redelayed, first_redelayed)
    await until_crossing(bench, wrap(first_redelayed + 5))
    await expect_joining(bench, redelayed, True, "at G = 5 under A = 6")
    await until_crossing(bench, wrap(first_redelayed + 6))
    await expect_joining(bench, redelayed, False, "at G = 6 under A = 6")
    await bench.run_until_crossing(bench.timing.crossing + 8 + TAIL)
    await bench.drain()

    check_inactive(bench, {rewritten: first, redelayed: first_redelayed}, since=since)
    await bench.check_counters()
    bench.finish(minimum_fragments=4, minimum_records=30)


@pytest.mark.parametrize("testcase", ["align_raised_after_join", "align_raised_while_joining", "link_ctrl_rewrites"])
def test_joining(testcase):
    run_jtp("test_jtp_top_joining", testcase, DEFAULT)


def test_joining_8_links():
    run_jtp("test_jtp_top_joining", "align_raised_while_joining", LINKS_8)
