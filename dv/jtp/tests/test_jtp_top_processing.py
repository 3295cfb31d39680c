import cocotb
import pytest

import jtp_directed
from jtp.model import jtp_algo
from jtp.model.jtp_model import LINK_CTRL
from jtp.tb.bench import JtpBench, Scenario, config_from_dut
from jtp_top import DEFAULT, LINKS_8, TOP_K_8, run_jtp

# driver fault names of the row status bits
FAULTS = {
    "frame_error": "frame_error",
    "bcid_mismatch": "bcid_slip",
    "missing": "drop",
    "second_frame": "double",
}

# errored crossings that take a link's score from zero past the default error limit
FLOOD = 20

# crossings of a case that are all read out
SHORT_CASE = 24

# quiet crossings between two cases, so a case's records never meet the next case's settings
GAP = 12


def expected_rows(crossing):
    rows = []
    for link, column in enumerate(crossing.grid):
        kind = crossing.faults.get(link)
        rows.append(jtp_algo.Row(tuple(column), **({kind: True} if kind else {})))
    return rows


def zeroed_input(crossing, settings, used):
    # masked towers and the links out of use set to zero, and the masks cleared
    grid = [list(column) if used[link] else [0] * len(column)
            for link, column in enumerate(crossing.grid)]
    unmasked = jtp_algo.BankSettings.from_registers(*settings.to_registers())
    for link, column in enumerate(grid):
        for row in range(len(column)):
            if settings.mask[link][row]:
                column[row] = 0
            unmasked.mask[link][row] = False
    return jtp_directed.Crossing(grid, crossing.faults), unmasked


class CasePlan:

    def __init__(self, case, first, out_of_use):
        self.case = case
        self.first = first
        self.out_of_use = set(out_of_use)


async def load_case(bench: JtpBench, case, first_case: bool):
    # the settings go to the idle bank, which a swap brings in before the case's first crossing
    if not first_case:
        idle = 1 - bench.model.active_bank
        await bench.wait_bank_writable(idle)
        await bench.write_bank(idle, case.settings)
        await bench.swap_at(bench.upcoming_bcid(4))
    for link in case.quarantined:
        await bench.write(bench.link_address(link, LINK_CTRL), 0x7 | bench.delays[link] << 8)
    for link in case.disabled:
        await bench.write(bench.link_address(link, LINK_CTRL), 0x4 | bench.delays[link] << 8)


def plan_case(bench: JtpBench, case, first: int):
    links = bench.links
    for index, crossing in enumerate(case.crossings):
        target = first + index
        links.grids[target] = crossing.grid
        for link, kind in crossing.faults.items():
            links.faults[link].planned[target] = FAULTS[kind]
        # read out after the record is written, every crossing of a short case and every fourth of
        # a long one, which keeps the accept rate under the readout's
        if len(case.crossings) <= SHORT_CASE or index % 4 == 0:
            bench.timing.request(target + bench.model.align + 6, target, offset=index % 8)


def check_case(bench: JtpBench, plan: CasePlan):
    config = bench.config
    case = plan.case
    seen = {}
    for _, words in bench.rt.records:
        seen.setdefault(words[0] & 0xFFF, []).append(tuple(words))
    used = [link not in plan.out_of_use for link in range(config.links)]
    records = []
    for index, crossing in enumerate(case.crossings):
        target = plan.first + index
        bcid = bench.timing.bcid_of(target)
        bank = next((record.bank for record in bench.model.records
                     if record.valid and record.bcid == bcid), None)
        if bank is None:
            bench.error(f"{case.name}: the model has no valid record of crossing {index}")
            continue
        expected = jtp_algo.process_crossing(expected_rows(crossing), used, case.settings,
                                             config.links, config.top_k, bcid=bcid, bank=bank)
        records.append(expected)
        words = seen.get(bcid, [])
        if len(words) != 1:
            bench.error(f"{case.name}: crossing {index} has {len(words)} real-time records")
            continue
        for difference in jtp_algo.diff_records(expected, words[0]):
            bench.error(f"{case.name}: crossing {index}: {difference}")

        # a masked tower or a link out of use must leave the record of its towers at zero
        zeroed, unmasked = zeroed_input(crossing, case.settings, used)
        reference = jtp_algo.process_crossing(expected_rows(zeroed), used, unmasked, config.links,
                                              config.top_k, bcid=bcid, bank=bank)
        for difference in jtp_algo.diff_records(reference, words[0]):
            bench.error(f"{case.name}: crossing {index}, towers zeroed: {difference}")
    for check in case.checks:
        try:
            check(records)
        except AssertionError as failure:
            bench.error(f"{case.name}: the stimulus missed its purpose: {failure}")


async def run_cases(dut, names):
    config = config_from_dut(dut)
    first_case = jtp_directed.case_by_name(names[0], config.links, config.top_k)
    bench = JtpBench(dut, Scenario(seed=101, banks=[first_case.settings, jtp_algo.BankSettings()],
                                   ready_probability=0.9))
    bench.links.grid_of = lambda crossing: [[0] * jtp_algo.ROWS for _ in range(config.links)]
    bench.links.placement = lambda link, crossing: (3 * link + crossing) % 8
    await bench.bring_up()

    plans = []
    out_of_use = set()
    for position, name in enumerate(names):
        case = jtp_directed.case_by_name(name, config.links, config.top_k)
        out_of_use |= set(case.quarantined) | set(case.disabled) | set(case.flooded)
        if case.flooded:
            start = bench.plan_from(2)
            for link in case.flooded:
                for crossing in range(start, start + FLOOD):
                    bench.links.faults[link].planned[crossing] = "frame_error"
            await bench.run_until_crossing(start + FLOOD + bench.model.align + 2)
        await load_case(bench, case, position == 0)
        first = bench.plan_from(bench.model.align + 4)
        seconds = {first + index for index, crossing in enumerate(case.crossings)
                   if "second_frame" in crossing.faults.values()}
        if seconds:
            # a second frame needs room after the first in the interval
            placement = bench.links.placement
            bench.links.placement = lambda link, crossing, placement=placement, seconds=seconds: (
                0 if crossing in seconds else placement(link, crossing))
        plan_case(bench, case, first)
        plans.append(CasePlan(case, first, out_of_use))
        await bench.run_until_crossing(first + len(case.crossings) + bench.model.align + GAP)

    await bench.drain()
    for plan in plans:
        check_case(bench, plan)
    total = sum(len(plan.case.crossings) for plan in plans)
    accepts = sum(len(plan.case.crossings) if len(plan.case.crossings) <= SHORT_CASE
                  else (len(plan.case.crossings) + 3) // 4 for plan in plans)
    bench.finish(minimum_fragments=accepts, minimum_records=total)


def directed_test(name):
    async def body(dut):
        await run_cases(dut, [name])

    return cocotb.test(name=name)(body)


CASE_NAMES = jtp_directed.case_names()
for _name in CASE_NAMES:
    globals()[_name] = directed_test(_name)


@cocotb.test()
async def all_cases(dut):
    # the quarantined and disabled links stay out to the end, so their cases run last, and the
    # flooded link's case ends well before its rejoin
    last = ("disabled_link", "stuck_next_to_deposits", "flooded_link")
    names = sorted(CASE_NAMES, key=lambda name: last.index(name) + 1 if name in last else 0)
    await run_cases(dut, names)


@pytest.mark.parametrize("testcase", CASE_NAMES)
def test_processing(testcase):
    run_jtp("test_jtp_top_processing", testcase, DEFAULT)


@pytest.mark.parametrize("config", [LINKS_8, TOP_K_8],
                         ids=lambda config: f"links{config.links}_k{config.top_k}")
def test_processing_builds(config):
    run_jtp("test_jtp_top_processing", "all_cases", config)


def test_case_names_select_one_test():
    # the runner selects a cocotb test by the end of its name
    names = CASE_NAMES + ["all_cases"]
    clashes = [(short, long) for short in names for long in names
               if short != long and long.endswith(short)]
    assert not clashes
