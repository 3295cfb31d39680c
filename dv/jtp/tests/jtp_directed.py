from dataclasses import dataclass, field

import jtp_grids as grids
from jtp.model import jtp_algo

ROWS = grids.ROWS
FAULT_KINDS = ("frame_error", "bcid_mismatch", "missing", "second_frame")


@dataclass
class Crossing:
    grid: list
    # link to one of FAULT_KINDS, for a link whose row is errored
    faults: dict = field(default_factory=dict)


@dataclass
class DirectedCase:
    name: str
    settings: jtp_algo.BankSettings
    crossings: list
    quarantined: tuple = ()
    disabled: tuple = ()
    flooded: tuple = ()
    checks: list = field(default_factory=list)


def plain(grid_list):
    return [Crossing(grid) for grid in grid_list]


def bank(**values):
    settings = jtp_algo.BankSettings()
    for name, value in values.items():
        setattr(settings, name, value)
    return settings


def middle(links):
    return (links // 2, 5)


def isolated_deposits(links, top_k):
    grid_list = [grids.isolated_deposits(links)]
    grid_list.append(grids.isolated_deposits(links, values=(1, 2, 3, 1022)))
    rng = grids.seeded(11)
    for _ in range(4):
        grid = grids.empty(links)
        for c in range(2, links - 2, 3):
            for r in (2, 5, 8):
                if rng.random() < 0.7:
                    grid[c][r] = rng.randint(1, 1022)
        grid_list.append(grid)
    return DirectedCase("isolated_deposits", bank(cluster_seed=2, jet_seed=3), plain(grid_list))


def jets_5x5(links, top_k):
    grid_list = []
    for c in range(2, links - 2):
        grid_list.append(grids.jet_5x5(links, (c, 2 + (c % 8)), scale=1 + c % 5))
    overlap = grids.jet_5x5(links, (4, 4), scale=3)
    grids.add_jet(overlap, (7, 6), scale=3)
    grids.add_jet(overlap, (links - 4, 8), scale=2)
    grid_list.append(overlap)
    grid_list.append(grids.jet_5x5(links, (1, 1), scale=10))
    grid_list.append(grids.jet_5x5(links, (links - 2, ROWS - 2), scale=10))
    settings = bank(cluster_seed=20, jet_seed=100, iso_fraction=4, iso_offset=8,
                    jet_threshold=[0, 100, 150, 200, 300, 450, 600, 1000],
                    cluster_threshold=[0, 60, 100, 150, 200, 300, 400, 800])
    return DirectedCase("jets_5x5", settings, plain(grid_list))


def equal_neighbours(links, top_k):
    centre = middle(links)
    grid_list = [grids.equal_neighbours(links, centre, direction)
                 for direction in grids.DIRECTIONS]
    grid_list.append(grids.equal_ring(links, centre))
    grid_list.append(grids.plateau(links, (3, 3), (3, 4)))
    grid_list.append(grids.plateau(links, (2, 2), (2, 2)))
    # equal 3x3 sums on neighbouring positions, the jet test's ties
    sums = grids.empty(links)
    sums[centre[0]][centre[1]] = 40
    sums[centre[0] + 1][centre[1] + 1] = 40
    grid_list.append(sums)
    return DirectedCase("equal_neighbours", bank(), plain(grid_list))


def flat_fields(links, top_k):
    grid_list = [grids.flat_field(links, value) for value in (1, 10, 200, 1022, 1023)]
    corner = grids.flat_field(links, 30)
    corner[2][2] = 31
    grid_list.append(corner)
    return DirectedCase("flat_fields", bank(), plain(grid_list))


def saturated_towers(links, top_k):
    c, r = middle(links)
    grid_list = [
        grids.saturated_towers(links, [(c, r)]),
        grids.saturated_towers(links, [(2, 2), (links - 3, ROWS - 3)], background=5),
        grids.saturated_towers(links, [(0, 0), (1, 6)], background=0),
        grids.saturated_towers(links, [(c, r), (c + 1, r)]),
        grids.saturated_towers(links, [(c, 1)]),
    ]
    beside = grids.jet_5x5(links, (c - 1, r), scale=8)
    beside[c + 2][r] = 1023
    grid_list.append(beside)
    settings = bank(jet_threshold=[0, 1000, 16383, 32766, 32767, 0, 0, 0],
                    cluster_threshold=[0, 1023, 16383, 0, 0, 0, 0, 0])
    return DirectedCase("saturated_towers", settings, plain(grid_list))


def all_core_over(links, top_k):
    grid_list = [grids.all_core_over(links), grids.all_core_over(links, 1, 2),
                 grids.all_core_over(links, 500, 900)]
    settings = bank(cluster_seed=1, jet_seed=1, iso_fraction=255, iso_offset=16383,
                    cluster_iso_only=[True, False] * 4)

    # one cluster in every 2x2 core block, so no overflow is possible at 8 links and K = 8
    blocks = (links // 2 - 2) * 4

    def check(records):
        for record in records:
            assert len(record.all_clusters) == blocks
            assert record.cluster_overflow == (blocks > top_k)
            assert record.cluster_mult == (7,) * 8 and record.jet_mult[0] == 7

    return DirectedCase("all_core_over", settings, plain(grid_list), checks=[check])


def environment(links, top_k):
    grid_list = [grids.environment_deposits(links), grids.environment_next_to_core(links)]
    ring = grids.empty(links)
    for c, r in grids.environment_positions(links):
        ring[c][r] = 100 + c + r
    grid_list.append(ring)
    return DirectedCase("environment", bank(), plain(grid_list))


def masked_towers(links, top_k):
    c, r = middle(links)
    settings = bank(cluster_seed=5)
    settings.mask[c][r] = True
    settings.mask[2][2] = True
    settings.mask[links - 1][ROWS - 1] = True
    for row in range(ROWS):
        settings.mask[3][row] = True
    grid_list = [grids.jet_5x5(links, (c, r), scale=5), grids.flat_field(links, 40)]
    grid = grids.empty(links)
    grid[c][r] = 1023
    grid[c - 1][r] = 300
    grid[2][2] = 1023
    grid[3] = [1023] * ROWS
    grid_list.append(grid)
    return DirectedCase("masked_towers", settings, plain(grid_list))


def stuck_next_to_deposits(links, top_k):
    # a masked tower and a quarantined link at full scale, beside real jets and clusters
    c, r = middle(links)
    settings = bank(cluster_seed=5, jet_seed=10)
    settings.mask[c - 1][r - 1] = True
    grid_list = []
    for scale in (1, 4, 9):
        grid = grids.jet_5x5(links, (c, r), scale=scale)
        grid[c - 1][r - 1] = 1023
        grid = grids.stuck_column(grid, c + 2)
        grid_list.append(grid)
    return DirectedCase("stuck_next_to_deposits", settings, plain(grid_list),
                        quarantined=(c + 2,))


def flooded_link(links, top_k):
    # a link quarantined by its error score, then sending clean frames at full scale
    c, r = middle(links)
    settings = bank(cluster_seed=5, jet_seed=10)
    grid_list = []
    for scale in (3, 8):
        grid = grids.jet_5x5(links, (c, r), scale=scale)
        grid_list.append(grids.stuck_column(grid, c + 1))
    return DirectedCase("flooded_link", settings, plain(grid_list), flooded=(c + 1,))


def disabled_link(links, top_k):
    # a link whose enable is cleared, sending full scale beside a jet
    c, r = middle(links)
    grid_list = []
    for scale in (2, 7):
        grid = grids.jet_5x5(links, (c, r), scale=scale)
        grid_list.append(grids.stuck_column(grid, c - 2))
    return DirectedCase("disabled_link", bank(cluster_seed=5, jet_seed=10), plain(grid_list),
                        disabled=(c - 2,))


def noise_cuts(links, top_k):
    c, r = middle(links)
    settings = bank()
    for link in range(links):
        for row in range(ROWS):
            settings.noise_cut[link][row] = 20 + (link + row) % 3
    grid_list = [grids.flat_field(links, value) for value in (20, 21, 22)]
    grid = grids.jet_5x5(links, (c, r), scale=2)
    grid_list.append(grid)
    settings.noise_cut[c][r] = 1023
    edge = grids.empty(links)
    edge[c][r] = 1023
    edge[c - 2][r] = 1022
    settings.noise_cut[c - 2][r] = 1023
    grid_list.append(edge)
    return DirectedCase("noise_cuts", settings, plain(grid_list))


def isolation_edges(links, top_k):
    c, r = middle(links)
    settings = bank(cluster_seed=50, iso_fraction=16, iso_offset=0,
                    cluster_threshold=[0] * 4 + [160] * 4,
                    cluster_iso_only=[False, True] * 4)
    grid_list = [grids.isolation_ring(links, (c, r), 160, total)
                 for total in (0, 159, 160, 161, 320)]
    return DirectedCase("isolation_edges", settings, plain(grid_list))


def isolation_offset(links, top_k):
    c, r = middle(links)
    settings = bank(cluster_seed=50, iso_fraction=8, iso_offset=20,
                    cluster_iso_only=[True] * 8,
                    cluster_threshold=[0, 100, 160, 161, 16383, 0, 0, 0])
    grid_list = [grids.isolation_ring(links, (c, r), 160, total) for total in (100, 101)]
    wide = bank(cluster_seed=50, iso_fraction=255, iso_offset=16383, cluster_iso_only=[True] * 8)
    return DirectedCase("isolation_offset", settings, plain(grid_list)), DirectedCase(
        "isolation_wide", wide, plain([grids.isolation_ring(links, (c, r), 1000, 1000 * 16)]))


def thresholds_isolated_only(links, top_k):
    grid = grids.isolation_ring(links, (3, 3), 160, 160)
    other = grids.isolation_ring(links, (links - 4, 8), 200, 300)
    for c in range(links):
        for r in range(ROWS):
            grid[c][r] += other[c][r]
    settings = bank(cluster_seed=50, iso_fraction=16,
                    cluster_threshold=[0, 160, 161, 200, 0, 160, 161, 200],
                    cluster_iso_only=[False] * 4 + [True] * 4,
                    jet_threshold=[0, 159, 160, 161, 199, 200, 201, 32767])

    def check(records):
        assert records[0].cluster_mult == (2, 2, 1, 1, 1, 1, 0, 0)

    return DirectedCase("thresholds_isolated_only", settings, plain([grid]), checks=[check])


def link_faults(links, top_k):
    c, r = middle(links)
    grid = grids.jet_5x5(links, (c, r), scale=6)
    crossings = [Crossing(grid, {c: kind}) for kind in FAULT_KINDS]
    crossings.append(Crossing(grid))
    return DirectedCase("link_faults", bank(cluster_seed=5), crossings)


def boundary_ties(links, top_k):
    # equal neighbours across column pairs and 2x2 blocks, at every parity of column and row
    grid_list = []
    for centre in ((5, 4), (6, 5), (links - 4, 7), (links // 2, 8)):
        for direction in ("west", "north", "west_north", "east_north"):
            grid_list.append(grids.equal_neighbours(links, centre, direction, value=60))
    # equal 3x3 sums on the two sides of a pair boundary
    sums = grids.empty(links)
    sums[4][5] = 30
    sums[6][5] = 30
    sums[4][8] = 25
    sums[6][9] = 25
    grid_list.append(sums)
    return DirectedCase("boundary_ties", bank(), plain(grid_list))


def equal_energies(links, top_k):
    # many candidates of one energy, so the rank follows the position order alone
    flat_peaks = grids.all_core_over(links, 100, 300)
    for c in range(links):
        for r in range(grids.ROWS):
            if flat_peaks[c][r] != 100:
                flat_peaks[c][r] = 300
    rising = grids.empty(links)
    falling = grids.empty(links)
    for c in range(2, links - 2, 2):
        for r in (2, 5, 8):
            rising[c][r] = 50 + 10 * c
            falling[c][r] = 300 - 10 * c
    spaced = grids.empty(links)
    for c in range(2, links - 2, 3):
        for r in range(2, grids.ROWS - 2, 3):
            spaced[c][r] = 77
    return DirectedCase("equal_energies", bank(), plain([flat_peaks, rising, falling, spaced]))


def seeds_at_edges(links, top_k):
    c, r = middle(links)
    exact = grids.empty(links)
    exact[c][r] = 200
    exact[c - 3][r] = 199
    exact[c + 3][r + 3] = 1022
    saturated = grids.saturated_towers(links, [(c, r)])
    settings = bank(cluster_seed=200, jet_seed=200)
    full = bank(cluster_seed=1023, jet_seed=32767)
    return (DirectedCase("seeds_at_edges", settings, plain([exact, saturated])),
            DirectedCase("seeds_at_full_scale", full, plain([exact, saturated])))


def large_isolation(links, top_k):
    # the largest 3x3 sum that keeps its centre a maximum, and its ring exactly at the cut
    c, r = middle(links)

    def cluster(ring_total):
        grid = grids.isolation_ring(links, (c, r), 1022, ring_total)
        for dc in (-1, 0, 1):
            for dr in (-1, 0, 1):
                if (dc, dr) != (0, 0):
                    grid[c + dc][r + dr] = 1021
        return grid

    s3 = 1022 + 8 * 1021
    fraction = bank(cluster_seed=1000, iso_fraction=16, cluster_iso_only=[True] * 8)
    offset = bank(cluster_seed=1000, iso_offset=s3, cluster_iso_only=[True] * 8)
    full = bank(cluster_seed=1000, iso_fraction=255, iso_offset=16383,
                cluster_iso_only=[True] * 8)
    return (DirectedCase("isolation_large_fraction", fraction,
                         plain([cluster(s3), cluster(s3 + 1)])),
            DirectedCase("isolation_large_offset", offset, plain([cluster(s3), cluster(s3 + 1)])),
            DirectedCase("isolation_large_full", full, plain([cluster(16 * 1022)])))


def multiplicity_edges(links, top_k):
    # six, seven and eight clusters over the threshold, the rest under it
    grid_list = []
    spots = [(c, r) for c in range(2, links - 2, 2) for r in (2, 6)]
    for count in (6, 7, 8):
        grid = grids.empty(links)
        for index, (c, r) in enumerate(spots):
            grid[c][r] = 500 if index < count else 100
        grid_list.append(grid)
    settings = bank(cluster_threshold=[500, 501, 0, 101, 100, 499, 16383, 1],
                    jet_threshold=[500, 501, 0, 101, 100, 499, 32767, 1])
    return DirectedCase("multiplicity_edges", settings, plain(grid_list))


def random_settings(rng, links):
    settings = bank(cluster_seed=rng.choice([0, 1, 3, 20]), jet_seed=rng.choice([0, 1, 10, 60]),
                    iso_fraction=rng.randrange(0, 40), iso_offset=rng.randrange(0, 60))
    settings.jet_threshold = [rng.randrange(0, 400) for _ in range(8)]
    settings.cluster_threshold = [rng.randrange(0, 200) for _ in range(8)]
    settings.cluster_iso_only = [rng.random() < 0.5 for _ in range(8)]
    for link in range(links):
        for row in range(ROWS):
            settings.noise_cut[link][row] = rng.choice([0, 0, 0, 1, 2, 40])
            settings.mask[link][row] = rng.random() < 0.05
    return settings


def random_ties(links, top_k):
    # few distinct values, so equal towers and equal sums meet in every direction
    rng = grids.seeded(23)
    grid_list = [grids.tie_grid(rng, links, levels) for levels in
                 [(0, 1), (0, 1, 2, 3), (0, 0, 0, 5), (1022, 1023), (0, 1023)] * 4]
    return DirectedCase("random_ties", random_settings(rng, links), plain(grid_list))


def random_dense(links, top_k):
    rng = grids.seeded(29)
    grid_list = [grids.random_grid(rng, links, occupancy=rng.random(),
                                   maximum=rng.choice([30, 300, 1023]),
                                   saturation=rng.choice([0.0, 0.0, 0.02]))
                 for _ in range(20)]
    return DirectedCase("random_dense", random_settings(rng, links), plain(grid_list))


def random_mixed(links, top_k):
    # every kind of grid above in random order, with a few errored rows
    rng = grids.seeded(31)
    makers = [
        lambda: grids.tie_grid(rng, links, rng.choice([(0, 1, 2), (0, 0, 7), (0, 1023)])),
        lambda: grids.random_grid(rng, links, rng.random(), rng.choice([20, 1023]), 0.01),
        lambda: grids.random_deposits(rng, links, rng.randint(1, 40)),
        lambda: grids.all_core_over(links, rng.randint(1, 200), rng.randint(200, 700)),
        lambda: grids.flat_field(links, rng.randint(0, 1023)),
        lambda: grids.jet_5x5(links, (rng.randrange(links), rng.randrange(ROWS)),
                              scale=rng.randint(1, 17)),
    ]
    faults = list(FAULT_KINDS)
    crossings = []
    for _ in range(100):
        grid = rng.choice(makers)()
        errored = {link: rng.choice(faults) for link in range(links) if rng.random() < 0.02}
        crossings.append(Crossing(grid, errored))
    return DirectedCase("random_mixed", random_settings(rng, links), crossings)


CASES = [isolated_deposits, jets_5x5, equal_neighbours, flat_fields, saturated_towers,
         all_core_over, environment, masked_towers, stuck_next_to_deposits, flooded_link, disabled_link, noise_cuts,
         isolation_edges, isolation_offset, thresholds_isolated_only, link_faults, boundary_ties,
         equal_energies, seeds_at_edges, large_isolation, multiplicity_edges, random_ties,
         random_dense, random_mixed]


def all_cases(links, top_k):
    cases = []
    for make in CASES:
        made = make(links, top_k)
        cases.extend(made if isinstance(made, tuple) else [made])
    return cases


def case_names():
    return [case.name for case in all_cases(16, 6)]


def case_by_name(name, links, top_k):
    for case in all_cases(links, top_k):
        if case.name == name:
            return case
    raise KeyError(name)
