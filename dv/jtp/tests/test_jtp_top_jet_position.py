from dataclasses import dataclass

import cocotb
import pytest

import jtp_grids as grids
from jtp.model import jtp_algo
from jtp.tb.bench import JtpBench, Scenario, config_from_dut
from jtp_top import DEFAULT, LINKS_8, run_jtp

ROWS = grids.ROWS
VALUE = 100

# quiet crossings after the last case, so every record is out before the drain
TAIL = 12


@dataclass
class PositionCase:
    name: str
    grid: list
    # jet positions (column, row) in rank order, as the rule places them
    jets: list


def towers(links, deposits):
    return grids.place(grids.empty(links), deposits)


def single_core_towers(links):
    return [PositionCase(f"core tower at {position}", towers(links, {position: VALUE}), [position])
            for position in grids.core_positions(links)]


def environment_next_to_core(links):
    # the tower itself has the largest centre of every window that holds it, so no core
    # position beside it is a jet
    last_column = links - 3
    positions = [(1, r) for r in range(1, ROWS - 1)] + [(links - 2, r) for r in range(1, ROWS - 1)]
    positions += [(c, 1) for c in range(2, last_column + 1)]
    positions += [(c, ROWS - 2) for c in range(2, last_column + 1)]
    positions += [(0, 5), (links - 1, 6), (7, 0), (6, ROWS - 1)]
    return [PositionCase(f"environment tower at {position}", towers(links, {position: VALUE}), [])
            for position in positions]


def lines_and_shapes(links, c, r):
    def case(name, placed, jet):
        return PositionCase(f"{name} at {(c, r)}", towers(links, dict.fromkeys(placed, VALUE)),
                            [jet] if jet else [])

    return [
        # two equal towers: the first in position order
        case("horizontal pair", [(c, r), (c + 1, r)], (c, r)),
        case("vertical pair", [(c, r), (c, r + 1)], (c, r)),
        # three in a line: the middle one, whose window holds all three
        case("horizontal three", [(c - 1, r), (c, r), (c + 1, r)], (c, r)),
        case("vertical three", [(c, r - 1), (c, r), (c, r + 1)], (c, r)),
        # an L: the four centres of its 2x2 block share E3, and the first of the three towers wins
        case("L open south-east", [(c, r), (c + 1, r), (c, r + 1)], (c, r)),
        case("L open south-west", [(c, r), (c + 1, r), (c + 1, r + 1)], (c, r)),
        case("L open north-east", [(c, r), (c, r + 1), (c + 1, r + 1)], (c, r)),
        case("L open north-west", [(c + 1, r), (c, r + 1), (c + 1, r + 1)], (c, r + 1)),
        case("2x2 patch", [(c, r), (c + 1, r), (c, r + 1), (c + 1, r + 1)], (c, r)),
    ]


def shapes(links):
    cases = []
    for c, r in ((3, 3), (links // 2, 5), (links - 5, 8)):
        cases += lines_and_shapes(links, c, r)
    last = links - 3
    middle = links // 2

    # pairs across the core edge: an environment tower first in order takes the jet away
    cases += [
        PositionCase("pair on the west edge", towers(links, {(1, 5): VALUE, (2, 5): VALUE}), []),
        PositionCase("pair on the north edge", towers(links, {(middle, 1): VALUE, (middle, 2): VALUE}),
                     []),
        PositionCase("pair on the east edge", towers(links, {(last, 5): VALUE, (last + 1, 5): VALUE}),
                     [(last, 5)]),
        PositionCase("pair on the south edge",
                     towers(links, {(middle, 9): VALUE, (middle, 10): VALUE}), [(middle, 9)]),
        PositionCase("pair at the first core corner", towers(links, {(2, 2): VALUE, (3, 2): VALUE}),
                     [(2, 2)]),
        PositionCase("pair at the last core corner", towers(links, {(last, 8): VALUE, (last, 9): VALUE}),
                     [(last, 8)]),
    ]

    # equal E3 and unequal centres: the larger centre wins over an earlier position
    c, r = links // 2, 5
    cases += [
        PositionCase("larger second tower", towers(links, {(c, r): 50, (c + 1, r): 60}), [(c + 1, r)]),
        PositionCase("larger first tower", towers(links, {(c, r): 60, (c, r + 1): 50}), [(c, r)]),
    ]
    return cases


def saturated(links):
    # both windows are saturated, so E3 is 16383 for each and the saturated centre wins
    c, r = links // 2, 5
    full = grids.TOWER_FULL
    return [
        PositionCase("saturated first", towers(links, {(c, r): full, (c + 1, r): 500}), [(c, r)]),
        PositionCase("saturated second", towers(links, {(c, r): 500, (c + 1, r): full}), [(c + 1, r)]),
        PositionCase("saturated below", towers(links, {(c, r): 1022, (c, r + 1): full}),
                     [(c, r + 1)]),
        PositionCase("saturated diagonal", towers(links, {(c, r): 700, (c + 1, r + 1): full}),
                     [(c + 1, r + 1)]),
        PositionCase("two saturated", towers(links, {(c, r): full, (c + 1, r): full}), [(c, r)]),
        PositionCase("saturated next to the core", towers(links, {(1, 5): full, (2, 5): 300}), []),
    ] + saturated_plateaus(links)


def saturated_plateaus(links):
    # every window that touches a saturated block has E3 = 16383 and every block tower is 1023, so
    # the unclamped S3 alone finds the jet: the centre of a 3x3 block, and of two equal centres the
    # first in position order
    c, r = min(6, links - 4), 5
    full = grids.TOWER_FULL

    def block(columns, rows):
        return towers(links, {(x, y): full for x in columns for y in rows})

    return [
        PositionCase("saturated 3x3 plateau", block(range(c - 1, c + 2), range(r - 1, r + 2)), [(c, r)]),
        PositionCase("saturated 2x3 plateau", block(range(c, c + 2), range(r - 1, r + 2)), [(c, r)]),
        PositionCase("saturated 3x2 plateau", block(range(c - 1, c + 2), range(r, r + 2)), [(c, r)]),
        PositionCase("saturated 3x3 plateau at the core corner", block(range(1, 4), range(1, 4)), [(2, 2)]),
        # the window at (c + 1, r) holds 2023 against 1523 at (c, r), whose centre is larger
        PositionCase("saturated window with the larger sum",
                     towers(links, {(c, r): full, (c + 1, r): 500, (c + 2, r): 500}), [(c + 1, r)]),
    ]


def all_position_cases(links):
    return single_core_towers(links) + environment_next_to_core(links) + shapes(links) + saturated(links)


def plain_record(case, links, top_k, bcid=0, bank=0):
    rows = [jtp_algo.Row(tuple(column)) for column in case.grid]
    return jtp_algo.process_crossing(rows, [True] * links, jtp_algo.BankSettings(), links, top_k,
                                     bcid=bcid, bank=bank)


def positions(jets):
    return [(jet.column, jet.row) for jet in jets]


@cocotb.test()
async def jet_positions(dut):
    config = config_from_dut(dut)
    cases = all_position_cases(config.links)
    plain = jtp_algo.BankSettings()
    bench = JtpBench(dut, Scenario(seed=41, banks=[plain, plain], ready_probability=0.9))
    bench.links.grid_of = lambda crossing: grids.empty(config.links)
    bench.links.placement = lambda link, crossing: (5 * link + crossing) % 8
    await bench.bring_up()

    first = bench.plan_from(bench.model.align + 4)
    for index, case in enumerate(cases):
        bench.links.grids[first + index] = case.grid
        if index % 4 == 0:
            bench.timing.request(first + index + bench.model.align + 6, first + index,
                                 offset=index % 8)
    await bench.run_until_crossing(first + len(cases) + bench.model.align + TAIL)
    await bench.drain()

    seen = {}
    for _, words in bench.rt.records:
        seen.setdefault(words[0] & 0xFFF, []).append(tuple(words))
    for index, case in enumerate(cases):
        bcid = bench.timing.bcid_of(first + index)
        records = seen.get(bcid, [])
        if len(records) != 1:
            bench.error(f"{case.name}: {len(records)} real-time records")
            continue
        record = jtp_algo.decode_record(records[0])
        expected = plain_record(case, config.links, config.top_k, bcid=bcid, bank=record.bank)
        for difference in jtp_algo.diff_records(expected, record):
            bench.error(f"{case.name}: {difference}")
        if positions(record.jets) != case.jets:
            bench.error(f"{case.name}: jets at {positions(record.jets)}, expected {case.jets}")
    bench.finish(minimum_fragments=(len(cases) + 3) // 4, minimum_records=len(cases))


def test_positions_in_the_model():
    for config in (DEFAULT, LINKS_8):
        for case in all_position_cases(config.links):
            record = plain_record(case, config.links, config.top_k)
            assert positions(record.all_jets) == case.jets, case.name


@pytest.mark.parametrize("config", [DEFAULT, LINKS_8], ids=lambda config: f"links{config.links}")
def test_jet_positions(config):
    run_jtp("test_jtp_top_jet_position", "jet_positions", config)
