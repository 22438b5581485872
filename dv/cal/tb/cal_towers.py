# =============================================================================
# cal_towers.py
# Tower crossings for the calorimeter trigger
# =============================================================================

import random
from itertools import chain

SIZE       = 24
FULL_SCALE = 255
NUM_LANES  = 36
LANE_BITS  = 258

DEFAULT_KNOBS = {'showers': (0, 4), 'jets': (0, 3), 'noise': 0.03, 'saturate': 0.05,
                 'ties': 0.1, 'edge': 0.2}
BUSY_KNOBS = {'showers': (4, 10), 'jets': (6, 14), 'jet_widths': (1,), 'jet_energy': 300,
              'noise': 0.08, 'saturate': 0.1, 'ties': 0.3, 'edge': 0.5, 'lattice': 0.5}


def empty_grid():
    return [[(0, 0)] * SIZE for _ in range(SIZE)]


def full_grid():
    return [[(FULL_SCALE, FULL_SCALE)] * SIZE for _ in range(SIZE)]


def add(grid, i, j, e, h):
    if 0 <= i < SIZE and 0 <= j < SIZE:
        old_e, old_h = grid[i][j]
        grid[i][j] = (min(FULL_SCALE, old_e + max(0, int(e))),
                      min(FULL_SCALE, old_h + max(0, int(h))))


def put(grid, i, j, e, h):
    if 0 <= i < SIZE and 0 <= j < SIZE:
        grid[i][j] = (int(e), int(h))


# =============================================================================
# Lane packing
# =============================================================================

def lane_patch(grid, lane):
    row, column = divmod(lane, 6)
    return [grid[4 * row + a][4 * column + b] for a in range(4) for b in range(4)]


def pack_patch(patch, flag0=0, flag1=0):
    word = 0
    for k, (e, h) in enumerate(patch):
        word |= (e & 0xFF) << (16 * k)
        word |= (h & 0xFF) << (16 * k + 8)
    return word | ((flag0 & 1) << 256) | ((flag1 & 1) << 257)


def lane_words(grid):
    """Tower bits of every lane, flags clear."""
    words = []
    for row in range(0, SIZE, 4):
        rows = grid[row:row + 4]
        for column in range(0, SIZE, 4):
            patch = list(chain.from_iterable(chain.from_iterable(line[column:column + 4]
                                                                 for line in rows)))
            # a value past 8 bits is masked as pack_patch does
            try:
                words.append(int.from_bytes(bytes(patch), 'little'))
            except ValueError:
                words.append(pack_patch(lane_patch(grid, len(words))))
    return words


def is_core_lane(lane):
    row, column = divmod(lane, 6)
    return 1 <= row <= 4 and 1 <= column <= 4


CORE_LANES = [lane for lane in range(NUM_LANES) if is_core_lane(lane)]
HALO_LANES = [lane for lane in range(NUM_LANES) if not is_core_lane(lane)]


# =============================================================================
# Deposits
# =============================================================================

def noise(grid, rng, density, level=6):
    draw = rng.random
    pick = rng.randint
    for row in grid:
        for j in range(SIZE):
            if draw() < density:
                energy_e = pick(0, level)
                energy_h = pick(0, level)
                old_e, old_h = row[j]
                row[j] = (min(FULL_SCALE, old_e + energy_e), min(FULL_SCALE, old_h + energy_h))


def em_shower(grid, rng, i, j, energy=None, hadronic=None):
    """Electron or photon: most energy in one tower, the rest in a 3 x 3 halo."""
    energy = 10 + rng.expovariate(1 / 120) if energy is None else energy
    hadronic = rng.choice((0.0, 0.02, 0.1, 0.2, 0.4)) if hadronic is None else hadronic
    centre = energy * rng.uniform(0.5, 0.85)
    add(grid, i, j, centre, centre * hadronic)
    rest = energy - centre
    neighbours = [(di, dj) for di in (-1, 0, 1) for dj in (-1, 0, 1) if di or dj]
    weights = [rng.random() ** 2 for _ in neighbours]
    total = sum(weights) or 1.0
    for (di, dj), weight in zip(neighbours, weights):
        share = rest * weight / total
        add(grid, i + di, j + dj, share, share * hadronic * rng.uniform(0.5, 1.5))


def jet(grid, rng, i, j, width=None, energy=None):
    """Hadronic jet spread over a square of 2 width + 1 towers."""
    width = rng.choice((1, 2, 3)) if width is None else width
    energy = 60 + rng.expovariate(1 / 500) if energy is None else energy
    electromagnetic = rng.uniform(0.2, 0.7)
    cells = [(di, dj) for di in range(-width, width + 1) for dj in range(-width, width + 1)]
    weights = [rng.random() / (1 + di * di + dj * dj) for di, dj in cells]
    total = sum(weights) or 1.0
    for (di, dj), weight in zip(cells, weights):
        share = energy * weight / total
        add(grid, i + di, j + dj, share * electromagnetic, share * (1 - electromagnetic))


def saturate(grid, rng, i, j):
    e, h = grid[i][j]
    kind = rng.choice(('E', 'H', 'EH'))
    put(grid, i, j, FULL_SCALE if 'E' in kind else e, FULL_SCALE if 'H' in kind else h)


def cluster_tie(grid, rng, i, j):
    """Two equal 2 x 2 blocks side by side, so three neighbouring anchors share one sum."""
    value = rng.randint(4, 120)
    di, dj = rng.choice(((0, 2), (2, 0), (2, 2), (2, -2)))
    for a in (0, 1):
        for b in (0, 1):
            put(grid, i + a, j + b, value, 0)
            put(grid, i + di + a, j + dj + b, value, 0)


def single_tower_tie(grid, rng, i, j):
    """One tower alone: four anchors and nine jet positions share its energy."""
    put(grid, i, j, rng.randint(8, 254), rng.randint(0, 254))


def jet_tie(grid, rng, a, b):
    """Equal tower blocks three blocks apart give neighbouring jets equal sums."""
    value = rng.randint(5, 200)
    da, db = rng.choice(((0, 3), (3, 0), (3, 3), (0, 1), (1, 0)))
    for block_a, block_b in ((a, b), (a + da, b + db)):
        for x in (0, 1):
            for y in (0, 1):
                put(grid, 2 * block_a + x, 2 * block_b + y, value, value // 2)


def jet_lattice(grid, rng):
    """Peaked jets three blocks apart, each centred on its own tower block."""
    offset_a, offset_b = rng.randint(2, 4), rng.randint(2, 4)
    for a in range(offset_a, 10, 3):
        for b in range(offset_b, 10, 3):
            if rng.random() < 0.2:
                continue
            peak = rng.randint(12, 60)
            for i in range(2 * a - 2, 2 * a + 4):
                for j in range(2 * b - 2, 2 * b + 4):
                    centre = 2 * a <= i <= 2 * a + 1 and 2 * b <= j <= 2 * b + 1
                    value = peak if centre else peak // rng.randint(3, 6)
                    add(grid, i, j, value // 2, value - value // 2)


def edge_cluster(grid, rng):
    """Cluster on the core edge with energy in the halo next to it."""
    edge = rng.choice((3, 4, 19, 20))
    along = rng.randint(2, 21)
    outward = -1 if edge <= 4 else 1
    if rng.random() < 0.5:
        i, j, step = edge, along, (outward, 0)
    else:
        i, j, step = along, edge, (0, outward)
    em_shower(grid, rng, i, j, energy=rng.randint(40, 500))
    add(grid, i + step[0], j + step[1], rng.randint(10, 200), rng.randint(0, 30))
    add(grid, i + 2 * step[0], j + 2 * step[1], rng.randint(0, 100), rng.randint(0, 30))
    if rng.random() < 0.2:
        saturate(grid, rng, i + step[0], j + step[1])


# =============================================================================
# Crossings
# =============================================================================

class Towers:
    """Builds crossing serial n on demand, reproducibly from (seed, n).

    plan(n) gives the knobs of crossing n: 'showers' and 'jets' as (low, high)
    counts, 'noise' density, 'saturate', 'ties' and 'edge' probabilities, or
    'empty', 'full', 'grid' (a fixed grid) or 'custom' (a callable filling an
    empty grid).
    """

    def __init__(self, seed, plan=None):
        self.seed = seed
        self.plan = plan or (lambda n: DEFAULT_KNOBS)
        self.counts = {'empty': 0, 'full': 0, 'saturated': 0, 'crossings': 0}

    def grid(self, serial):
        rng = random.Random(self.seed * 1000003 + serial)
        knobs = self.plan(serial)
        self.counts['crossings'] += 1
        if knobs.get('empty'):
            self.counts['empty'] += 1
            return empty_grid()
        if knobs.get('full'):
            self.counts['full'] += 1
            return full_grid()
        if 'grid' in knobs:
            return [list(row) for row in knobs['grid']]
        grid = empty_grid()
        if 'custom' in knobs:
            knobs['custom'](grid, rng)
            return grid
        self._random(grid, rng, knobs)
        if FULL_SCALE in tuple(chain.from_iterable(chain.from_iterable(grid))):
            self.counts['saturated'] += 1
        return grid

    def _random(self, grid, rng, knobs):
        low, high = knobs.get('showers', (0, 3))
        for _ in range(rng.randint(low, high)):
            em_shower(grid, rng, rng.randint(2, 21), rng.randint(2, 21))
        low, high = knobs.get('jets', (0, 2))
        widths = knobs.get('jet_widths', (1, 2, 3))
        mean = knobs.get('jet_energy', 500)
        for _ in range(rng.randint(low, high)):
            jet(grid, rng, rng.randint(1, 22), rng.randint(1, 22), width=rng.choice(widths),
                energy=60 + rng.expovariate(1 / mean))
        if rng.random() < knobs.get('ties', 0.0):
            rng.choice((cluster_tie, single_tower_tie))(grid, rng, rng.randint(3, 18),
                                                        rng.randint(3, 18))
        if rng.random() < knobs.get('ties', 0.0):
            jet_tie(grid, rng, rng.randint(1, 7), rng.randint(1, 7))
        if rng.random() < knobs.get('edge', 0.0):
            edge_cluster(grid, rng)
        if rng.random() < knobs.get('lattice', 0.0):
            jet_lattice(grid, rng)
        if rng.random() < knobs.get('saturate', 0.0):
            saturate(grid, rng, rng.randrange(SIZE), rng.randrange(SIZE))
        density = knobs.get('noise', 0.0)
        if density:
            noise(grid, rng, density)


def random_plan(full=0.0, empty=0.0, busy=0.2, seed=0, **knobs):
    """Default knobs with shares of full-scale, empty and busy crossings."""
    settings = dict(DEFAULT_KNOBS)
    settings.update(knobs)

    def plan(serial):
        pick = random.Random(serial * 7919 + seed).random()
        if pick < full:
            return {'full': True}
        if pick < full + empty:
            return {'empty': True}
        if pick < full + empty + busy:
            return BUSY_KNOBS
        return settings
    return plan
