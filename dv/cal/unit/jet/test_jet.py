# =============================================================================
# test_jet.py
# Jet finder testbench against a datasheet model
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 2.5
MAX_REPORTED = 8

ROWS = 24
COLS = 24
SAT = 255
BLOCKS = 12
JET_FIRST = 2
JET_LAST = 9
JET_ET_SAT = 32767
PHASES = 8
WINDOW_ROWS = 10
JETS = 8
LATENCY = 3
CROSSING_CYCLES = 10

CELL_W = 26
JET_W = 23
TOWER_MAX = 254  # largest unsaturated E or H

# cal_cfg_t fields from bit 0 up
CFG_FIELDS = (('opmode', 2), ('latency', 9), ('restart_id', 7), ('eg_seed', 10),
              ('eg_hoe', 5), ('eg_iso', 12), ('jet_seed', 11), ('ht_thr', 15),
              ('cos', 176), ('sin', 176))

CFG_W = sum(width for _, width in CFG_FIELDS)

NEIGHBOURS = [(da, db) for da in (-1, 0, 1) for db in (-1, 0, 1) if (da, db) != (0, 0)]


def read(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, 'to_unsigned') else int(value)


# =============================================================================
# Reference
# =============================================================================

class Grid:
    """ECAL and HCAL of the 24 x 24 towers."""

    def __init__(self):
        self.ecal = [[0] * COLS for _ in range(ROWS)]
        self.hcal = [[0] * COLS for _ in range(ROWS)]

    def put(self, i, j, ecal, hcal=0):
        self.ecal[i][j] = ecal
        self.hcal[i][j] = hcal

    def tsum(self, i, j):
        return self.ecal[i][j] + self.hcal[i][j]

    def saturated(self, i, j):
        return self.ecal[i][j] == SAT or self.hcal[i][j] == SAT

    def set_block(self, a, b, total):
        """Spread a block sum over its four towers without saturating any."""
        for i in (2 * a, 2 * a + 1):
            for j in (2 * b, 2 * b + 1):
                self.put(i, j, 0, 0)
        rest = total
        for i in (2 * a, 2 * a + 1):
            for j in (2 * b, 2 * b + 1):
                ecal = min(rest, TOWER_MAX)
                rest -= ecal
                hcal = min(rest, TOWER_MAX)
                rest -= hcal
                self.put(i, j, ecal, hcal)
        assert rest == 0, f'block sum {total} too large'


class JetModel:
    """Section 7 on the whole grid."""

    def __init__(self, grid):
        self.tb = [[sum(grid.tsum(i, j) for i in (2 * a, 2 * a + 1) for j in (2 * b, 2 * b + 1))
                    for b in range(BLOCKS)] for a in range(BLOCKS)]
        block_sat = [[any(grid.saturated(i, j) for i in (2 * a, 2 * a + 1)
                          for j in (2 * b, 2 * b + 1))
                      for b in range(BLOCKS)] for a in range(BLOCKS)]
        self.jet = {}
        self.sat = {}
        self.value = {}
        for a in range(1, BLOCKS - 1):
            for b in range(1, BLOCKS - 1):
                square = [(a + da, b + db) for da in (-1, 0, 1) for db in (-1, 0, 1)]
                self.jet[(a, b)] = sum(self.tb[x][y] for x, y in square)
                self.sat[(a, b)] = any(block_sat[x][y] for x, y in square)
                self.value[(a, b)] = JET_ET_SAT if self.sat[(a, b)] else self.jet[(a, b)]

    def local_max(self, a, b):
        own = self.value[(a, b)]
        for da, db in NEIGHBOURS:
            other = self.value[(a + da, b + db)]
            if (da, db) < (0, 0) and not own > other:
                return False
            if (da, db) > (0, 0) and not own >= other:
                return False
        return True

    def candidate(self, a, b, seed):
        return self.local_max(a, b) and (self.tb[a][b] >= seed or self.sat[(a, b)])

    def word(self, a, b, seed):
        if not self.candidate(a, b, seed):
            return 0
        return ((1 << 22) | (int(self.sat[(a, b)]) << 21) | ((a - JET_FIRST) << 18) |
                ((b - JET_FIRST) << 15) | self.value[(a, b)])

    def phase_words(self, phase, seed):
        a = phase + JET_FIRST
        return [self.word(a, b, seed) for b in range(JET_FIRST, JET_LAST + 1)]


def describe(word):
    if not word >> 22:
        return 'none'
    return 'et %d eta %d phi %d sat %d' % (word & 0x7FFF, (word >> 18) & 7, (word >> 15) & 7,
                                           (word >> 21) & 1)


# =============================================================================
# Port packing
# =============================================================================

def pack_window(grid, phase):
    word = 0
    for w in range(WINDOW_ROWS):
        for j in range(COLS):
            i = 2 * phase + w
            cell = ((int(grid.saturated(i, j)) << 25) | (grid.tsum(i, j) << 16) |
                    (grid.hcal[i][j] << 8) | grid.ecal[i][j])
            word |= cell << ((w * COLS + j) * CELL_W)
    return word


def pack_cfg(banks):
    word = 0
    for bank, cfg in enumerate(banks):
        offset = 0
        for name, width in CFG_FIELDS:
            word |= (cfg.get(name, 0) & ((1 << width) - 1)) << (offset + bank * CFG_W)
            offset += width
    return word


# =============================================================================
# Bench
# =============================================================================

class Crossing:

    def __init__(self, grid, bank, name):
        self.grid = grid
        self.bank = bank
        self.name = name
        self.model = JetModel(grid)


class JetBench:

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        self.errors = []
        self.checks = 0
        self.phases_seen = 0
        self.candidates_seen = 0
        self.banks = [self.random_cfg(), self.random_cfg()]

    def random_cfg(self):
        cfg = {name: self.rng.getrandbits(width) for name, width in CFG_FIELDS}
        cfg['jet_seed'] = 10
        return cfg

    async def reset(self):
        Clock(self.dut.clk, CLOCK_NS, unit='ns').start()
        self.dut.rst_n.value = 0
        self.dut.grid_step.value = 0
        self.dut.grid_window.value = 0
        self.dut.regs_cfg.value = pack_cfg(self.banks)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def set_seeds(self, seed0, seed1):
        self.banks[0]['jet_seed'] = seed0
        self.banks[1]['jet_seed'] = seed1
        self.dut.regs_cfg.value = pack_cfg(self.banks)

    def check(self, what, expected, seen):
        self.checks += 1
        if expected != seen:
            self.errors.append(f'{what}\n    expected: {expected}\n    seen:     {seen}')
            self.dut._log.error('%s: expected %s, seen %s', what, expected, seen)

    async def run(self, crossings, gaps=None):
        """Phases on consecutive cycles, crossings CROSSING_CYCLES or more apart."""
        gaps = gaps or [CROSSING_CYCLES] * len(crossings)
        plan = {}
        cycle = 2
        for n, crossing in enumerate(crossings):
            for phase in range(PHASES):
                plan[cycle + phase] = (n, phase)
            cycle += gaps[n]
        expect = {c + LATENCY: v for c, v in plan.items()}
        for cycle in range(max(expect) + 3):
            await FallingEdge(self.dut.clk)
            self.compare(cycle, crossings, expect)
            if cycle in plan:
                n, phase = plan[cycle]
                crossing = crossings[n]
                self.dut.grid_step.value = (1 << 4) | (phase << 1) | crossing.bank
                self.dut.grid_window.value = pack_window(crossing.grid, phase)
            else:
                self.dut.grid_step.value = 0
                self.dut.grid_window.value = self.rng.getrandbits(WINDOW_ROWS * COLS * CELL_W)

    def compare(self, cycle, crossings, expect):
        step = read(self.dut.jet_step)
        if cycle not in expect:
            self.check(f'jet_step.valid in cycle {cycle}', 0, step >> 4)
            return
        n, phase = expect[cycle]
        crossing = crossings[n]
        self.check(f'jet_step of {crossing.name} phase {phase}',
                   (1 << 4) | (phase << 1) | crossing.bank, step)
        seed = self.banks[crossing.bank]['jet_seed']
        expected = crossing.model.phase_words(phase, seed)
        cand = read(self.dut.jet_cand)
        for k in range(JETS):
            seen = (cand >> (k * JET_W)) & ((1 << JET_W) - 1)
            self.check(f'{crossing.name} phase {phase} jet {k}', describe(expected[k]),
                       describe(seen))
            self.check(f'{crossing.name} phase {phase} jet {k} word', expected[k], seen)
            self.candidates_seen += seen >> 22
        self.phases_seen += 1

    def finish(self, crossings):
        self.dut._log.info('%d checks, %d phases, %d candidates, %d errors', self.checks,
                           self.phases_seen, self.candidates_seen, len(self.errors))
        assert self.phases_seen == PHASES * len(crossings), 'phases missing'
        assert not self.errors, '\n'.join(self.errors[:MAX_REPORTED])


# =============================================================================
# Directed patterns
# =============================================================================

def tie_grid(centre, direction, high, low):
    """Jets at centre and centre + direction tie, above all their other neighbours."""
    a, b = centre
    other = (a + direction[0], b + direction[1])
    own_square = {(a + da, b + db) for da in (-1, 0, 1) for db in (-1, 0, 1)}
    other_square = {(other[0] + da, other[1] + db) for da in (-1, 0, 1) for db in (-1, 0, 1)}
    grid = Grid()
    for x, y in own_square | other_square:
        grid.set_block(x, y, high if (x, y) in own_square & other_square else low)
    return grid, other


def peak_grid(centre, peak, ring):
    """One block of a given sum with a lower ring around it."""
    a, b = centre
    grid = Grid()
    for da in (-1, 0, 1):
        for db in (-1, 0, 1):
            grid.set_block(a + da, b + db, peak if (da, db) == (0, 0) else ring)
    return grid


def random_grid(rng, style):
    grid = Grid()
    if style == 'noise':
        level = rng.choice((4, 20, 80))
        for i in range(ROWS):
            for j in range(COLS):
                grid.put(i, j, rng.randrange(level), rng.randrange(level))
    elif style == 'clusters':
        for _ in range(rng.randrange(1, 12)):
            i, j = rng.randrange(ROWS), rng.randrange(COLS)
            energy = rng.randrange(10, 250)
            for di in (-1, 0, 1):
                for dj in (-1, 0, 1):
                    if 0 <= i + di < ROWS and 0 <= j + dj < COLS:
                        share = energy >> (abs(di) + abs(dj))
                        grid.put(i + di, j + dj, min(TOWER_MAX, share + rng.randrange(4)),
                                 min(TOWER_MAX, share // 2))
    elif style == 'blocks':
        for a in range(BLOCKS):
            for b in range(BLOCKS):
                if rng.random() < 0.3:
                    grid.set_block(a, b, rng.choice((rng.randrange(2033), rng.randrange(40))))
    else:
        for i in range(ROWS):
            for j in range(COLS):
                grid.put(i, j, rng.choice((0, 0, 1, 2, 3)), rng.choice((0, 0, 1, 2, 3)))
    for _ in range(rng.choice((0, 0, 0, 1, 3))):
        i, j = rng.randrange(ROWS), rng.randrange(COLS)
        if rng.random() < 0.5:
            grid.put(i, j, SAT, rng.randrange(SAT + 1))
        else:
            grid.put(i, j, rng.randrange(SAT + 1), SAT)
    return grid


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_ties(dut):
    """Exact ties with each of the eight neighbours, in the core and at its edge."""
    bench = JetBench(dut)
    bench.set_seeds(0, 30)
    await bench.reset()
    centres = [(5, 5), (2, 2), (2, 9), (9, 2), (9, 9), (2, 6), (9, 4), (6, 2), (4, 9)]
    crossings = []
    for centre in centres:
        for direction in NEIGHBOURS:
            other = (centre[0] + direction[0], centre[1] + direction[1])
            if not all(1 <= x <= BLOCKS - 2 for x in other):
                continue
            high = bench.rng.randrange(40, 2033)
            low = bench.rng.randrange(1, high // 2)
            grid, other = tie_grid(centre, direction, high, low)
            crossing = Crossing(grid, bench.rng.randrange(2), f'tie {centre} {direction}')
            model = crossing.model
            assert model.value[centre] == model.value[other], 'pattern does not tie'
            for pos in (centre, other):
                for da, db in NEIGHBOURS:
                    near = (pos[0] + da, pos[1] + db)
                    if near in model.value and near not in (centre, other):
                        assert model.value[near] < model.value[pos], 'pattern not a peak'
            wins = direction > (0, 0)
            assert model.local_max(*centre) == wins
            if JET_FIRST <= other[0] <= JET_LAST and JET_FIRST <= other[1] <= JET_LAST:
                assert model.local_max(*other) != wins
            crossings.append(crossing)
    await bench.run(crossings)
    bench.finish(crossings)


@cocotb.test()
async def test_saturation(dut):
    """A saturated jet beats a larger unsaturated neighbour and passes any seed."""
    bench = JetBench(dut)
    bench.set_seeds(2047, 2047)
    await bench.reset()
    crossings = []
    for centre in [(5, 5), (3, 7), (8, 3), (2, 2), (9, 8), (6, 2)]:
        a, b = centre
        # the saturated block lies outside the big jet, and the first jet of
        # the saturated square in raster order is its right or lower neighbour
        for block, winner in (((a + 1, b + 2), (a, b + 1)), ((a + 2, b + 1), (a + 1, b))):
            if block[0] >= BLOCKS or block[1] >= BLOCKS or max(winner) > JET_LAST:
                continue
            for hcal_sat in (False, True):
                grid = peak_grid(centre, 2000, 900)
                i, j = 2 * block[0] + 1, 2 * block[1]
                if hcal_sat:
                    grid.put(i, j, 1, SAT)
                else:
                    grid.put(i, j, SAT, 0)
                crossing = Crossing(grid, bench.rng.randrange(2), f'saturated {winner} by {centre}')
                model = crossing.model
                assert not model.sat[centre] and model.jet[centre] > model.jet[winner]
                assert model.sat[winner] and model.tb[winner[0]][winner[1]] < 2047
                assert not model.candidate(a, b, 2047)
                assert model.candidate(*winner, 2047)
                crossings.append(crossing)
    await bench.run(crossings)
    bench.finish(crossings)


@cocotb.test()
async def test_seed(dut):
    """TB of the centre block at JET_SEED - 1, JET_SEED and JET_SEED + 1."""
    bench = JetBench(dut)
    await bench.reset()
    for seed in (0, 1, 37, 600, 2031, 2047):
        bench.set_seeds(seed, max(seed - 1, 0))
        crossings = []
        # 2032 is the largest block sum of four unsaturated towers
        for peak in sorted({min(max(seed + offset, 0), 2032) for offset in (-1, 0, 1)}):
            for centre in [(5, 6), (2, 9), (9, 2)]:
                for bank in (0, 1):
                    ring = bench.rng.randrange(1, 60)
                    grid = peak_grid(centre, peak, ring)
                    crossing = Crossing(grid, bank, f'peak {peak} seed {seed} bank {bank}')
                    bank_seed = bench.banks[bank]['jet_seed']
                    assert crossing.model.candidate(*centre, bank_seed) == (peak >= bank_seed)
                    crossings.append(crossing)
        await bench.run(crossings)
        bench.finish(crossings)
        bench.phases_seen = 0


@cocotb.test()
async def test_random(dut):
    """Random grids of several kinds with random seeds and banks."""
    bench = JetBench(dut)
    await bench.reset()
    for batch in range(6):
        bench.set_seeds(bench.rng.choice((0, 5, 10, 40)), bench.rng.randrange(120))
        crossings = []
        for n in range(10):
            style = bench.rng.choice(('noise', 'clusters', 'blocks', 'low'))
            crossings.append(Crossing(random_grid(bench.rng, style), bench.rng.randrange(2),
                                      f'random {batch}.{n} {style}'))
        gaps = [bench.rng.choice((10, 10, 11, 14)) for _ in crossings]
        await bench.run(crossings, gaps)
        bench.finish(crossings)
        bench.phases_seen = 0
