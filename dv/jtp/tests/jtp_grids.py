import random

ROWS = 12
MARGIN = 2
TOWER_FULL = 1023

# neighbour offsets (column, row), in the position order of the grid
DIRECTIONS = {
    "west_north": (-1, -1),
    "west": (-1, 0),
    "west_south": (-1, 1),
    "north": (0, -1),
    "south": (0, 1),
    "east_north": (1, -1),
    "east": (1, 0),
    "east_south": (1, 1),
}


def empty(links):
    return [[0] * ROWS for _ in range(links)]


def copy(grid):
    return [list(column) for column in grid]


def core_columns(links):
    return range(MARGIN, links - MARGIN)


def core_rows():
    return range(MARGIN, ROWS - MARGIN)


def core_positions(links):
    return [(c, r) for c in core_columns(links) for r in core_rows()]


def environment_positions(links):
    core = set(core_positions(links))
    return [(c, r) for c in range(links) for r in range(ROWS) if (c, r) not in core]


def place(grid, deposits):
    for (c, r), value in deposits.items():
        grid[c][r] = value
    return grid


# single towers three or more positions apart, each well inside the core
def isolated_deposits(links, values=(40, 75, 120, 300)):
    grid = empty(links)
    spots = [(c, r) for c in range(3, links - 3, 4) for r in (3, 7)]
    for index, (c, r) in enumerate(spots):
        grid[c][r] = values[index % len(values)]
    return grid


JET_PROFILE = (
    (1, 2, 3, 2, 1),
    (2, 6, 12, 6, 2),
    (3, 12, 60, 12, 3),
    (2, 6, 12, 6, 2),
    (1, 2, 3, 2, 1),
)


def jet_5x5(links, centre, profile=JET_PROFILE, scale=1):
    grid = empty(links)
    add_jet(grid, centre, profile, scale)
    return grid


def add_jet(grid, centre, profile=JET_PROFILE, scale=1):
    c0, r0 = centre
    for dc in range(-2, 3):
        for dr in range(-2, 3):
            c, r = c0 + dc, r0 + dr
            if 0 <= c < len(grid) and 0 <= r < ROWS:
                grid[c][r] = min(TOWER_FULL, grid[c][r] + profile[dc + 2][dr + 2] * scale)
    return grid


# two equal towers side by side, of which the first in position order must win
def equal_neighbours(links, centre, direction, value=80):
    dc, dr = DIRECTIONS[direction]
    grid = empty(links)
    c, r = centre
    grid[c][r] = value
    grid[c + dc][r + dr] = value
    return grid


# a tower with all eight neighbours equal to it
def equal_ring(links, centre, value=80):
    grid = empty(links)
    c0, r0 = centre
    for dc in (-1, 0, 1):
        for dr in (-1, 0, 1):
            grid[c0 + dc][r0 + dr] = value
    return grid


def flat_field(links, value=10):
    return [[value] * ROWS for _ in range(links)]


def plateau(links, corner, size, value=50):
    grid = empty(links)
    c0, r0 = corner
    for c in range(c0, min(links, c0 + size[0])):
        for r in range(r0, min(ROWS, r0 + size[1])):
            grid[c][r] = value
    return grid


def saturated_towers(links, positions, background=0):
    grid = [[background] * ROWS for _ in range(links)]
    for c, r in positions:
        grid[c][r] = TOWER_FULL
    return grid


# every core tower at least `low`, with peaks on a 2x2 lattice so every core block holds a
# cluster and a jet
def all_core_over(links, low=200, high=400):
    grid = empty(links)
    for c in range(links):
        for r in range(ROWS):
            peak = c % 2 == 0 and r % 2 == 0
            grid[c][r] = high + 3 * c + r if peak else low
    return grid


# deposits on each of the environment rows and columns only
def environment_deposits(links, value=150):
    grid = empty(links)
    middle_column = links // 2
    for r in (0, 1, ROWS - 2, ROWS - 1):
        grid[middle_column][r] = value + r
    for c in (0, 1, links - 2, links - 1):
        grid[c][ROWS // 2] = value + c
    grid[0][0] = value
    grid[links - 1][ROWS - 1] = value
    return grid


# an environment tower next to a smaller core tower, so the core tower must lose
def environment_next_to_core(links, value=150, core_value=100):
    grid = empty(links)
    grid[1][5] = value
    grid[2][5] = core_value
    grid[links - 2][7] = value
    grid[links - 3][6] = core_value
    middle = links // 2 - 1
    grid[middle][1] = value
    grid[middle][2] = core_value
    grid[middle + 1][ROWS - 2] = value
    grid[middle + 1][ROWS - 3] = core_value
    return grid


def stuck_column(grid, link, value=TOWER_FULL):
    grid = copy(grid)
    grid[link] = [value] * ROWS
    return grid


def random_grid(rng, links, occupancy=0.3, maximum=TOWER_FULL, saturation=0.0):
    grid = empty(links)
    for c in range(links):
        for r in range(ROWS):
            if rng.random() < occupancy:
                grid[c][r] = rng.randint(1, maximum)
            if saturation and rng.random() < saturation:
                grid[c][r] = TOWER_FULL
    return grid


# few distinct values, so equal neighbours and equal sums are everywhere
def tie_grid(rng, links, levels=(0, 1, 2, 3)):
    return [[rng.choice(levels) for _ in range(ROWS)] for _ in range(links)]


def random_deposits(rng, links, count, low=20, high=400):
    grid = empty(links)
    for _ in range(count):
        c = rng.randrange(links)
        r = rng.randrange(ROWS)
        grid[c][r] = min(TOWER_FULL, grid[c][r] + rng.randint(low, high))
    return grid


# a tower with `ring_total` spread over the outer ring of its 5x5 window, so the isolation sum
# S5 - S3 is exactly `ring_total`
def isolation_ring(links, centre, tower, ring_total, ring_count=16):
    c0, r0 = centre
    grid = empty(links)
    grid[c0][r0] = tower
    ring = [(c0 + dc, r0 + dr) for dc in range(-2, 3) for dr in range(-2, 3)
            if max(abs(dc), abs(dr)) == 2][:ring_count]
    share, rest = divmod(ring_total, len(ring))
    for index, (c, r) in enumerate(ring):
        grid[c][r] = share + (1 if index < rest else 0)
    return grid


def seeded(seed):
    return random.Random(seed)
