import itertools
import random

import numpy as np
import pytest

import jtp_directed
import jtp_grids as grids
from jtp.model import jtp_algo

ROWS = 12


# second formulation: whole-grid arrays, a strict total order for the maxima, sort for ranking

def prepare_arrays(raw, status_errored, used, settings, links):
    raw = np.array(raw, dtype=np.int64)
    cut = np.array(settings.noise_cut, dtype=np.int64)[:links]
    mask = np.array(settings.mask, dtype=bool)[:links]
    link_ok = np.array(used, dtype=bool) & ~np.array(status_errored, dtype=bool)
    keep = link_ok[:, None] & ~mask & (raw >= cut)
    towers = np.where(keep, raw, 0)
    saturated = keep & (raw == 1023)
    zeroed = sum(1 << l for l in range(links) if not link_ok[l])
    inactive = sum(1 << l for l in range(links) if not used[l])
    return towers, saturated, zeroed, inactive


# sum over (2 half + 1)^2 boxes by a summed-area table, valid centres only
def box_sums(values, half):
    table = np.zeros((values.shape[0] + 1, values.shape[1] + 1), dtype=np.int64)
    table[1:, 1:] = values.astype(np.int64).cumsum(0).cumsum(1)
    size = 2 * half + 1
    sums = table[size:, size:] - table[:-size, size:] - table[size:, :-size] + table[:-size, :-size]
    full = np.full(values.shape, -1, dtype=np.int64)
    full[half:values.shape[0] - half, half:values.shape[1] - half] = sums
    return full


# local maxima under the key (value, earlier position), which is a strict total order
def strict_maxima(values, links):
    order = np.arange(links)[:, None] * ROWS + np.arange(ROWS)[None, :]
    key = values.astype(np.int64) * 1000 - order
    result = np.zeros(values.shape, dtype=bool)
    for c in range(2, links - 2):
        for r in range(2, ROWS - 2):
            block = key[c - 1:c + 2, r - 1:r + 2].copy()
            centre = block[1, 1]
            block[1, 1] = np.iinfo(np.int64).min
            result[c, r] = centre > block.max()
    return result


def second_model(rows, used, settings, links, top_k):
    raw = [list(row.towers) for row in rows]
    errored = [row.errored for row in rows]
    towers, saturated, zeroed, inactive = prepare_arrays(raw, errored, used, settings, links)
    s3 = box_sums(towers, 1)
    s5 = box_sums(towers, 2)
    sat3 = box_sums(saturated.astype(np.int64), 1) > 0
    sat5 = box_sums(saturated.astype(np.int64), 2) > 0
    e3 = np.where(sat3, 16383, s3)
    e5 = np.where(sat5, 32767, s5)

    core = np.zeros((links, ROWS), dtype=bool)
    core[2:links - 2, 2:ROWS - 2] = True
    cluster_at = core & strict_maxima(towers, links) & (towers >= max(settings.cluster_seed, 1))
    # jet key (E3, S3, T) packed into one integer, S3 below 2^14 and T below 2^10
    jet_key = (e3 * (1 << 14) + s3) * (1 << 10) + towers
    jet_at = core & strict_maxima(jet_key, links) & (e5 >= max(settings.jet_seed, 1))
    isolated = 16 * (s5 - s3) <= settings.iso_fraction * s3 + 16 * settings.iso_offset

    jets = sorted(((int(e5[c, r]), c, r, bool(sat5[c, r])) for c, r in zip(*np.nonzero(jet_at))),
                  key=lambda item: (-item[0], item[1], item[2]))
    clusters = sorted(((int(e3[c, r]), c, r, bool(isolated[c, r]), bool(sat3[c, r]))
                       for c, r in zip(*np.nonzero(cluster_at))),
                      key=lambda item: (-item[0], item[1], item[2]))

    jet_energy = np.array([item[0] for item in jets], dtype=np.int64)
    cluster_energy = np.array([item[0] for item in clusters], dtype=np.int64)
    cluster_isolated = np.array([item[3] for item in clusters], dtype=bool)
    jet_mult = [min(7, int((jet_energy >= settings.jet_threshold[i]).sum())) for i in range(8)]
    cluster_mult = []
    for i in range(8):
        passing = cluster_energy >= settings.cluster_threshold[i]
        if settings.cluster_iso_only[i]:
            passing &= cluster_isolated
        cluster_mult.append(min(7, int(passing.sum())))
    total = 131071 if saturated[core].any() else int(towers[core].sum())

    bits = np.zeros(512, dtype=np.uint8)

    def put(low, width, value):
        assert 0 <= value < (1 << width)
        for bit in range(width):
            bits[low + bit] = (value >> bit) & 1

    put(0, 12, 0)
    put(12, 1, 1)
    put(14, 1, int(len(jets) > top_k))
    put(15, 1, int(len(clusters) > top_k))
    put(16, 17, total)
    for i in range(8):
        put(48 + 3 * i, 3, jet_mult[i])
        put(72 + 3 * i, 3, cluster_mult[i])
    put(96, 16, zeroed)
    put(112, 16, inactive)
    for slot, (energy, c, r, sat) in enumerate(jets[:top_k]):
        low = 128 + 24 * slot
        put(low, 15, energy)
        put(low + 15, 4, r)
        put(low + 19, 4, c)
        put(low + 23, 1, int(sat))
    for slot, (energy, c, r, iso, sat) in enumerate(clusters[:top_k]):
        low = 128 + 192 + 24 * slot
        put(low, 14, energy)
        put(low + 14, 4, r)
        put(low + 18, 4, c)
        put(low + 22, 1, int(iso))
        put(low + 23, 1, int(sat))
    words = tuple(sum(int(bits[128 * w + b]) << b for b in range(128)) for w in range(4))
    return words, jet_at, cluster_at


# stimulus

def random_settings(rng, links):
    settings = jtp_algo.BankSettings()
    settings.cluster_seed = rng.choice([0, 1, 5, 30, rng.randint(0, 1023)])
    settings.jet_seed = rng.choice([0, 1, 20, 200, rng.randint(0, 5000)])
    settings.iso_fraction = rng.choice([0, 4, 16, rng.randint(0, 255)])
    settings.iso_offset = rng.choice([0, 10, rng.randint(0, 16383)])
    for i in range(8):
        settings.jet_threshold[i] = rng.choice([0, 1, rng.randint(0, 3000), 32767])
        settings.cluster_threshold[i] = rng.choice([0, 1, rng.randint(0, 1500), 16383])
        settings.cluster_iso_only[i] = rng.random() < 0.4
    cut_rate = rng.choice([0.0, 0.1, 0.5])
    mask_rate = rng.choice([0.0, 0.05, 0.2])
    for link in range(16):
        for row in range(ROWS):
            if rng.random() < cut_rate:
                settings.noise_cut[link][row] = rng.randint(0, 200)
            settings.mask[link][row] = rng.random() < mask_rate
    return settings


def random_grid(rng, links):
    kind = rng.randrange(7)
    if kind == 0:
        return grids.random_grid(rng, links, occupancy=rng.random(), maximum=rng.choice([5, 60, 1023]))
    if kind == 1:
        return grids.tie_grid(rng, links)
    if kind == 2:
        return grids.random_grid(rng, links, occupancy=0.5, saturation=0.05)
    if kind == 3:
        return grids.random_deposits(rng, links, rng.randint(1, 30))
    if kind == 4:
        return grids.flat_field(links, rng.choice([1, 10, 1023]))
    if kind == 5:
        grid = grids.empty(links)
        for _ in range(rng.randint(1, 4)):
            centre = (rng.randrange(2, links - 2), rng.randrange(2, ROWS - 2))
            grids.add_jet(grid, centre, scale=rng.randint(1, 15))
        return grid
    return grids.all_core_over(links, rng.randint(1, 300), rng.randint(300, 700))


def random_rows(rng, grid):
    rows = []
    for column in grid:
        status = [rng.random() < 0.05 for _ in range(4)]
        rows.append(jtp_algo.Row(tuple(column), *status))
    return rows


def random_case(seed):
    rng = random.Random(seed)
    links = rng.choice([8, 10, 12, 14, 16])
    top_k = rng.randint(4, 8)
    rows = random_rows(rng, random_grid(rng, links))
    used = [rng.random() < 0.9 for _ in range(links)]
    settings = random_settings(rng, links)
    return rows, used, settings, links, top_k


def neighbours(position):
    c, r = position
    return {(c + dc, r + dr) for dc in (-1, 0, 1) for dr in (-1, 0, 1) if (dc, dr) != (0, 0)}


def check_against_second_model(rows, used, settings, links, top_k):
    record = jtp_algo.process_crossing(rows, used, settings, links, top_k)
    words, jet_at, cluster_at = second_model(rows, used, settings, links, top_k)
    assert record.words == words, jtp_algo.diff_records(jtp_algo.decode_record(words), record)
    assert jtp_algo.decode_record(record.words).words == record.words

    for name, found in (("jet", jet_at), ("cluster", cluster_at)):
        positions = {(int(c), int(r)) for c, r in zip(*np.nonzero(found))}
        for position in positions:
            assert not neighbours(position) & positions, f"{name} maxima are neighbours"
        for pair in range(1, links // 2 - 1):
            for block in range(4):
                cells = itertools.product((2 * pair, 2 * pair + 1), (2 + 2 * block, 3 + 2 * block))
                assert sum(1 for cell in cells if cell in positions) <= 1
    assert len(record.all_jets) == int(jet_at.sum())
    assert len(record.all_clusters) == int(cluster_at.sum())
    return record


@pytest.mark.parametrize("chunk", range(8))
def test_random_grids_agree(chunk):
    for seed in range(chunk * 250, (chunk + 1) * 250):
        check_against_second_model(*random_case(seed))


@pytest.mark.parametrize("links", [8, 16])
@pytest.mark.parametrize("top_k", [4, 6, 8])
def test_directed_grids_agree(links, top_k):
    rng = random.Random(links * 10 + top_k)
    settings = random_settings(rng, links)
    plain = jtp_algo.BankSettings()
    middle = (links // 2, 5)
    cases = [
        grids.isolated_deposits(links),
        grids.jet_5x5(links, middle),
        grids.flat_field(links, 10),
        grids.flat_field(links, 1023),
        grids.saturated_towers(links, [(3, 3), middle], background=2),
        grids.all_core_over(links),
        grids.environment_deposits(links),
        grids.environment_next_to_core(links),
        grids.equal_ring(links, middle),
        grids.plateau(links, (3, 3), (3, 4)),
        grids.plateau(links, (middle[0] - 1, 4), (3, 3), grids.TOWER_FULL),
        grids.plateau(links, (3, 4), (2, 3), grids.TOWER_FULL),
        grids.isolation_ring(links, middle, 160, 160),
        grids.stuck_column(grids.jet_5x5(links, middle), 3),
    ] + [grids.equal_neighbours(links, middle, direction) for direction in grids.DIRECTIONS]
    for grid in cases:
        rows = [jtp_algo.Row(tuple(column)) for column in grid]
        for bank in (plain, settings):
            check_against_second_model(rows, [True] * links, bank, links, top_k)


# hand-worked cases, independent of both formulations

def clean_rows(grid):
    return [jtp_algo.Row(tuple(column)) for column in grid]


def run(grid, settings=None, links=16, top_k=6, used=None):
    settings = settings or jtp_algo.BankSettings()
    used = [True] * links if used is None else used
    return jtp_algo.process_crossing(clean_rows(grid), used, settings, links, top_k)


def test_single_tower():
    grid = grids.empty(16)
    grid[5][5] = 100
    record = run(grid)
    assert record.clusters == (jtp_algo.Cluster(100, 5, 5, True, False),)
    # every 3x3 window around the tower holds 100, and the tower itself is the largest centre
    assert record.jets == (jtp_algo.Jet(100, 5, 5, False),)
    assert record.total == 100
    assert not record.jet_overflow and not record.cluster_overflow
    assert record.jet_mult == (1,) * 8 and record.cluster_mult == (1,) * 8


def test_tower_on_core_corner_gives_jet_at_tower():
    grid = grids.empty(16)
    grid[2][2] = 100
    record = run(grid)
    assert record.clusters == (jtp_algo.Cluster(100, 2, 2, True, False),)
    assert record.jets == (jtp_algo.Jet(100, 2, 2, False),)


def test_environment_tower_gives_no_jet():
    # the windows around (1, 5) reach the core at column 2, but the largest centre is outside
    grid = grids.empty(16)
    grid[1][5] = 100
    record = run(grid)
    assert record.jets == () and record.clusters == ()


@pytest.mark.parametrize("direction", list(grids.DIRECTIONS))
def test_equal_neighbours_first_wins(direction):
    grid = grids.equal_neighbours(16, (7, 5), direction, value=80)
    dc, dr = grids.DIRECTIONS[direction]
    first = min((7, 5), (7 + dc, 5 + dr))
    record = run(grid)
    assert [(cluster.column, cluster.row) for cluster in record.clusters] == [first]
    assert record.clusters[0].energy == 160


def test_flat_field_has_no_candidates():
    record = run(grids.flat_field(16, 10))
    assert record.jets == () and record.clusters == ()
    assert record.total == 96 * 10


def test_saturated_tower_forces_windows_and_total():
    grid = grids.empty(16)
    grid[5][5] = 1023
    record = run(grid)
    assert record.clusters == (jtp_algo.Cluster(16383, 5, 5, True, True),)
    assert record.jets == (jtp_algo.Jet(32767, 5, 5, True),)
    assert record.total == 131071


def test_saturated_3x3_plateau_gives_jet_at_centre():
    # E3 is 16383 from (4, 3) to (8, 7) and T is 1023 on the block, but S3 peaks at 9 x 1023
    grid = grids.plateau(16, (5, 4), (3, 3), grids.TOWER_FULL)
    record = run(grid)
    assert record.all_jets == (jtp_algo.Jet(32767, 5, 6, True),)


def test_saturated_2x3_plateau_gives_jet_at_first_of_two_centres():
    # (6, 5) and (7, 5) both hold S3 = 6 x 1023 and T = 1023, so position order decides
    grid = grids.plateau(16, (6, 4), (2, 3), grids.TOWER_FULL)
    assert run(grid).all_jets == (jtp_algo.Jet(32767, 5, 6, True),)

    # turned by a quarter, (6, 5) and (6, 6) tie the same way
    grid = grids.plateau(16, (5, 5), (3, 2), grids.TOWER_FULL)
    assert run(grid).all_jets == (jtp_algo.Jet(32767, 5, 6, True),)


def test_saturated_window_keys_on_the_sum_before_the_tower():
    # the windows at (6, 5) and (7, 5) are both saturated, and (7, 5) holds the larger sum
    # (2023 against 1523) although (6, 5) holds the larger centre tower
    grid = grids.place(grids.empty(16), {(6, 5): 1023, (7, 5): 500, (8, 5): 500})
    record = run(grid)
    assert record.all_jets == (jtp_algo.Jet(32767, 5, 7, True),)


def test_masked_and_unused_full_scale_towers_vanish():
    grid = grids.empty(16)
    grid[5][5] = 1023
    grid[9] = [1023] * ROWS
    grid[7][7] = 90
    settings = jtp_algo.BankSettings()
    settings.mask[5][5] = True
    used = [True] * 16
    used[9] = False
    record = run(grid, settings, used=used)
    assert record.clusters == (jtp_algo.Cluster(90, 7, 7, True, False),)
    assert record.total == 90
    assert record.zeroed_links == 1 << 9 and record.inactive_links == 1 << 9


def test_errored_row_zeroes_link_but_stays_active():
    grid = grids.empty(16)
    grid[6][6] = 500
    rows = clean_rows(grid)
    rows[6] = jtp_algo.Row(tuple(grid[6]), missing=True)
    record = jtp_algo.process_crossing(rows, [True] * 16, jtp_algo.BankSettings(), 16, 6)
    assert record.clusters == () and record.total == 0
    assert record.zeroed_links == 1 << 6 and record.inactive_links == 0


def test_noise_cut_is_inclusive():
    grid = grids.empty(16)
    grid[5][5] = 30
    grid[8][5] = 29
    settings = jtp_algo.BankSettings()
    settings.noise_cut[5][5] = 30
    settings.noise_cut[8][5] = 30
    record = run(grid, settings)
    assert [(cluster.column, cluster.energy) for cluster in record.clusters] == [(5, 30)]


@pytest.mark.parametrize("ring_total, isolated", [(160, True), (161, False)])
def test_isolation_at_the_cut(ring_total, isolated):
    settings = jtp_algo.BankSettings()
    settings.cluster_seed = 50
    settings.iso_fraction = 16
    grid = grids.isolation_ring(16, (7, 5), 160, ring_total)
    record = run(grid, settings)
    assert record.clusters == (jtp_algo.Cluster(160, 5, 7, isolated, False),)


def test_isolation_offset_and_fraction():
    settings = jtp_algo.BankSettings()
    settings.cluster_seed = 50
    settings.iso_fraction = 8
    settings.iso_offset = 20
    # 16 x 100 <= 8 x 160 + 16 x 20 = 1600 holds exactly
    record = run(grids.isolation_ring(16, (7, 5), 160, 100), settings)
    assert record.clusters[0].isolated
    record = run(grids.isolation_ring(16, (7, 5), 160, 101), settings)
    assert not record.clusters[0].isolated


def test_isolated_only_threshold():
    settings = jtp_algo.BankSettings()
    settings.cluster_seed = 50
    settings.iso_fraction = 16
    grid = grids.isolation_ring(16, (4, 4), 160, 160)
    other = grids.isolation_ring(16, (10, 6), 200, 300)
    for c in range(16):
        for r in range(ROWS):
            grid[c][r] += other[c][r]
    settings.cluster_threshold = [0, 160, 161, 200, 0, 160, 161, 200]
    settings.cluster_iso_only = [False] * 4 + [True] * 4
    record = run(grid, settings)
    assert [(cluster.energy, cluster.isolated) for cluster in record.clusters] == [
        (200, False), (160, True)]
    assert record.cluster_mult == (2, 2, 1, 1, 1, 1, 0, 0)


def test_every_core_tower_over_threshold():
    settings = jtp_algo.BankSettings()
    settings.cluster_seed = 100
    record = run(grids.all_core_over(16), settings, top_k=8)
    assert len(record.all_clusters) == 24
    assert record.cluster_overflow and len(record.clusters) == 8
    assert record.cluster_mult == (7,) * 8
    energies = [cluster.energy for cluster in record.clusters]
    assert energies == sorted(energies, reverse=True)


def test_ranking_ties_by_position():
    grid = grids.empty(16)
    for c, r in [(11, 3), (4, 8), (4, 3), (8, 6)]:
        grid[c][r] = 70
    record = run(grid, top_k=4)
    assert [(cluster.column, cluster.row) for cluster in record.clusters] == [
        (4, 3), (4, 8), (8, 6), (11, 3)]


def test_seed_zero_acts_as_one():
    record = run(grids.empty(16))
    assert record.jets == () and record.clusters == ()
    assert record.words[1:] == (0, 0, 0)


def test_register_round_trip():
    rng = random.Random(3)
    settings = random_settings(rng, 16)
    words = settings.to_registers()
    assert jtp_algo.BankSettings.from_registers(*words) == settings


def test_word_layout():
    grid = grids.empty(16)
    grid[5][5] = 100
    record = jtp_algo.process_crossing(clean_rows(grid), 0xFFFF, jtp_algo.BankSettings(), 16, 6,
                                       bcid=0xABC, bank=1)
    summary = record.words[0]
    assert summary & 0xFFF == 0xABC
    assert (summary >> 12) & 0x3 == 0b11
    assert (summary >> 16) & 0x1FFFF == 100
    # jet slot 0: energy 100, row 5, column 5
    assert record.words[1] & 0xFFFFFF == 100 | (5 << 15) | (5 << 19)
    # cluster slot 0 at field bit 192, word 2 bit 64: energy 100, row 5, column 5, isolated
    assert (record.words[2] >> 64) & 0xFFFFFF == 100 | (5 << 14) | (5 << 18) | (1 << 22)
    invalid = jtp_algo.invalid_record(0x123, 1)
    assert invalid.words == (0x123 | (1 << 13), 0, 0, 0)


@pytest.mark.parametrize("links", [8, 16])
def test_stuck_towers_equal_zeroed_towers(links):
    # a masked tower and an unused link at full scale next to real deposits
    middle = links // 2
    grid = grids.jet_5x5(links, (middle, 5), scale=4)
    grid[middle - 1][4] = 1023
    grid = grids.stuck_column(grid, middle + 1)
    settings = jtp_algo.BankSettings()
    settings.mask[middle - 1][4] = True
    used = [True] * links
    used[middle + 1] = False
    stuck = run(grid, settings, links=links, used=used)

    zeroed = grids.copy(grid)
    zeroed[middle - 1][4] = 0
    zeroed[middle + 1] = [0] * ROWS
    reference = run(zeroed, jtp_algo.BankSettings(), links=links, used=used)
    assert stuck.words == reference.words
    assert not any(jet.saturated for jet in stuck.all_jets)
    assert stuck.total < 131071


def directed_rows(crossing):
    rows = []
    for link, column in enumerate(crossing.grid):
        kind = crossing.faults.get(link)
        rows.append(jtp_algo.Row(tuple(column), **({kind: True} if kind else {})))
    return rows


@pytest.mark.parametrize("links, top_k", [(16, 6), (8, 4), (16, 8), (8, 8), (16, 4)])
def test_directed_cases_in_the_model(links, top_k):
    for case in jtp_directed.all_cases(links, top_k):
        out = set(case.quarantined) | set(case.disabled) | set(case.flooded)
        used = [link not in out for link in range(links)]
        records = [check_against_second_model(directed_rows(crossing), used, case.settings,
                                              links, top_k)
                   for crossing in case.crossings]
        for check in case.checks:
            check(records)
