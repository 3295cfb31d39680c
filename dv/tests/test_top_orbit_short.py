import cocotb

from model.rod_model import (
    EV_BCID_MISMATCH,
    ORBIT_MIN,
    REG_ERRORS,
    REG_LINK_STATUS,
    REG_LIVE,
    REG_ORBIT,
    REG_TIMING_ERRORS,
    BuildConfig,
    Header,
)
from tb.bench import Bench, Scenario
from tb.runner import TB_TOP, run

DEFAULT = BuildConfig()
NARROW = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)

RESET_ORBIT = 3564
# 12-bit values below the shortest orbit, one with bits above the field set
REFUSED = [0, 1, 2, 4, 15, 0xF00F]
# accepts name a crossing this far back, which must stay below the orbit to be unambiguous
LATENCY = 10
STATUS_ACTIVE = 1 << 0
STATUS_QUARANTINED = 1 << 1


class OrbitBench(Bench):

    def __init__(self, dut, scenario: Scenario):
        super().__init__(dut, scenario)
        self.headers = []

    def on_fragment(self, words, edge):
        self.headers.append(Header.unpack(words[0]))
        super().on_fragment(words, edge)


async def read_expect(bench: Bench, address: int, expected: int, mask: int, what: str) -> int:
    value = await bench.read(address)
    if (value ^ expected) & mask:
        bench.error(f"{what}: read 0x{value:08x}, expected 0x{expected & mask:08x} under mask 0x{mask:08x}")
    return value


@cocotb.test()
async def orbit_below_delays(dut):
    """Short orbits refused, then the shortest orbit with arrival delays up to 15 crossings."""
    config = NARROW if int(dut.LINKS.value) == NARROW.links else DEFAULT
    delays = [2, 9, 15, 0] + [(7 * link) % 16 for link in range(4, config.links)]
    scenario = Scenario(seed=733, crossings=900, orbit=ORBIT_MIN, first_bcid=5, latency=LATENCY, window=(5, 5), delays=delays)
    bench = OrbitBench(dut, scenario)
    await bench.start()

    # refused writes leave the reset value, and the shortest orbit is taken
    for value in REFUSED:
        await bench.write(REG_ORBIT, value, expect_error=True)
        await read_expect(bench, REG_ORBIT, RESET_ORBIT, 0xFFFFFFFF, f"ORBIT after a write of 0x{value:x}")
    await bench.write(REG_ORBIT, ORBIT_MIN)
    await read_expect(bench, REG_ORBIT, ORBIT_MIN, 0xFFFFFFFF, "ORBIT after a write of 16")
    for value in REFUSED:
        await bench.write(REG_ORBIT, value, expect_error=True)
    await read_expect(bench, REG_ORBIT, ORBIT_MIN, 0xFFFFFFFF, "ORBIT after refused writes")

    # strobes from here carry BCIDs modulo 16, so the register holds the orbit before the first one
    bench.timing.start(bench.edge + 12)
    await bench.configure()
    timing = bench.timing
    first = bench.plan_from()
    timing.plan_poisson(8.0, first, first + 500)
    bench.plan_pulses()
    await bench.run_until_crossing(first + 500)
    await bench.drain()
    await bench.check_registers()

    # every row carries its own crossing's BCID byte, so no link errs or drops out
    enabled = (1 << config.links) - 1
    mismatched = [header for header in bench.headers if header.flags & EV_BCID_MISMATCH]
    if mismatched:
        header = mismatched[0]
        bench.error(f"{len(mismatched)} fragments are BCID-mismatched, the first of link {header.link} evid 0x{header.evid:06x}")
    masks = {header.live for header in bench.headers}
    if masks != {enabled}:
        bench.error(f"live masks {sorted(hex(mask) for mask in masks)}, expected 0x{enabled:x} alone")
    await read_expect(bench, REG_LIVE, enabled, 0xFFFFFFFF, "LIVE")
    await read_expect(bench, REG_TIMING_ERRORS, 0, 0xFFFFFFFF, "TIMING_ERRORS")
    for link in range(config.links):
        status = STATUS_ACTIVE
        await read_expect(bench, bench.link_address(link, REG_LINK_STATUS), status, status | STATUS_QUARANTINED, f"LINK_STATUS of link {link}")
        await read_expect(bench, bench.link_address(link, REG_ERRORS), 0, 0xFFFFFFFF, f"ERRORS of link {link}")
    bench.expect_all_live()
    accepts = len(timing.issued)
    dut._log.info(f"{accepts} accepts over {timing.crossing // ORBIT_MIN} orbits, delays {delays}")
    bench.finish(minimum_fragments=config.links * 40)


def run_orbit(config: BuildConfig):
    run(
        "test_top_orbit_short",
        "sch_tb_top",
        parameters=config.parameters(),
        extra_sources=[TB_TOP],
        seed=733,
        testcase="orbit_below_delays",
    )


def test_orbit_below_delays_narrow():
    run_orbit(NARROW)


def test_orbit_below_delays_default():
    run_orbit(DEFAULT)
