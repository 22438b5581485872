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
BLOCK_SAT = 2047
BLOCK_MAX = 2032  # four unsaturated towers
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
        self.block_sat = [[any(grid.saturated(i, j) for i in (2 * a, 2 * a + 1)
                               for j in (2 * b, 2 * b + 1))
                           for b in range(BLOCKS)] for a in range(BLOCKS)]
        self.vb = [[BLOCK_SAT if self.block_sat[a][b] else self.tb[a][b] for b in range(BLOCKS)]
                   for a in range(BLOCKS)]
        self.jet = {}
        self.sat = {}
        self.et = {}
        for a in range(JET_FIRST, JET_LAST + 1):
            for b in range(JET_FIRST, JET_LAST + 1):
                towers = [(i, j) for i in range(2 * a - 2, 2 * a + 4)
                          for j in range(2 * b - 2, 2 * b + 4)]
                self.jet[(a, b)] = sum(grid.tsum(i, j) for i, j in towers)
                self.sat[(a, b)] = any(grid.saturated(i, j) for i, j in towers)
                self.et[(a, b)] = JET_ET_SAT if self.sat[(a, b)] else self.jet[(a, b)]

    def local_max(self, a, b):
        own = self.vb[a][b]
        for da, db in NEIGHBOURS:
            other = self.vb[a + da][b + db]
            if (da, db) < (0, 0) and not own > other:
                return False
            if (da, db) > (0, 0) and not own >= other:
                return False
        return True

    def candidate(self, a, b, seed):
        return self.local_max(a, b) and self.vb[a][b] >= seed

    def candidates(self, seed):
        return {pos for pos in self.jet if self.candidate(*pos, seed)}

    def word(self, a, b, seed):
        if not self.candidate(a, b, seed):
            return 0
        return ((1 << 22) | (int(self.sat[(a, b)]) << 21) | ((a - JET_FIRST) << 18) |
                ((b - JET_FIRST) << 15) | self.et[(a, b)])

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

def in_core(pos):
    return JET_FIRST <= pos[0] <= JET_LAST and JET_FIRST <= pos[1] <= JET_LAST


def square(pos):
    return {(pos[0] + da, pos[1] + db) for da in (-1, 0, 1) for db in (-1, 0, 1)}


def saturate_block(grid, pos, tower, hcal):
    """One tower of the block at 255, the others as they are."""
    i, j = 2 * pos[0] + tower[0], 2 * pos[1] + tower[1]
    if hcal:
        grid.put(i, j, grid.ecal[i][j] % SAT, SAT)
    else:
        grid.put(i, j, SAT, grid.hcal[i][j] % SAT)


def ring_grid(rng, peaks, top):
    """Given blocks, and the rest of their 3 by 3 squares below top."""
    grid = Grid()
    for pos in set().union(*(square(peak) for peak in peaks)):
        if 0 <= min(pos) and max(pos) < BLOCKS and pos not in peaks:
            grid.set_block(*pos, rng.randrange(top))
    for pos, value in peaks.items():
        grid.set_block(*pos, value)
    return grid


def peak_grid(rng, centre, peak):
    return ring_grid(rng, {centre: peak}, max(peak, 1))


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
                    grid.set_block(a, b, rng.choice((rng.randrange(BLOCK_MAX + 1),
                                                     rng.randrange(40))))
    elif style == 'ties':
        levels = [rng.randrange(BLOCK_MAX + 1) for _ in range(3)]
        for a in range(BLOCKS):
            for b in range(BLOCKS):
                grid.set_block(a, b, rng.choice(levels + [0]))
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


def expect(crossing, seed, positions):
    """The pattern gives the intended candidates under the datasheet model."""
    found = crossing.model.candidates(seed)
    assert found == set(positions), f'{crossing.name}: pattern gives {sorted(found)}'


# =============================================================================
# Tests
# =============================================================================

EDGE_BLOCKS = [(2, 2), (2, 9), (9, 2), (9, 9), (2, 5), (9, 6), (4, 2), (7, 9), (5, 6)]
HALO_BLOCKS = [(1, 1), (1, 5), (10, 10), (6, 10), (3, 1), (0, 4), (11, 11), (5, 0)]


@cocotb.test()
async def test_one_block(dut):
    """A deposit inside one block gives one jet at that block, at every tower of the block."""
    bench = JetBench(dut)
    bench.set_seeds(1, 0)
    await bench.reset()
    crossings = []
    towers = [(0, 0), (0, 1), (1, 0), (1, 1)]
    for pos in EDGE_BLOCKS + HALO_BLOCKS:
        for tower in towers:
            for kind in ('ecal', 'hcal', 'both'):
                grid = Grid()
                energy = bench.rng.choice((1, 2, bench.rng.randrange(1, TOWER_MAX + 1)))
                i, j = 2 * pos[0] + tower[0], 2 * pos[1] + tower[1]
                if kind == 'ecal':
                    grid.put(i, j, energy, 0)
                elif kind == 'hcal':
                    grid.put(i, j, 0, energy)
                else:
                    grid.put(i, j, energy, bench.rng.randrange(1, TOWER_MAX + 1))
                crossing = Crossing(grid, bench.rng.randrange(2), f'tower {tower} of {pos} {kind}')
                expect(crossing, 1, [pos] if in_core(pos) else [])
                expect(crossing, 0, [pos] if in_core(pos) else [])
                if in_core(pos):
                    assert crossing.model.et[pos] == grid.tsum(i, j)
                crossings.append(crossing)
        # two, three and four towers of the block
        for count in (2, 3, 4):
            grid = Grid()
            for tower in bench.rng.sample(towers, count):
                grid.put(2 * pos[0] + tower[0], 2 * pos[1] + tower[1],
                         bench.rng.randrange(1, TOWER_MAX + 1), bench.rng.randrange(TOWER_MAX + 1))
            crossing = Crossing(grid, bench.rng.randrange(2), f'{count} towers of {pos}')
            expect(crossing, 1, [pos] if in_core(pos) else [])
            crossings.append(crossing)
    await bench.run(crossings)
    bench.finish(crossings)


@cocotb.test()
async def test_ties(dut):
    """Equal blocks in each of the eight directions, in the core and at its edge."""
    bench = JetBench(dut)
    bench.set_seeds(1, 30)
    await bench.reset()
    centres = [(5, 5), (2, 2), (2, 9), (9, 2), (9, 9), (2, 6), (9, 4), (6, 2), (4, 9)]
    crossings = []
    for centre in centres:
        for direction in NEIGHBOURS:
            other = (centre[0] + direction[0], centre[1] + direction[1])
            first = min(centre, other)
            for saturated in (False, True):
                high = bench.rng.randrange(40, BLOCK_MAX + 1)
                grid = ring_grid(bench.rng, {centre: high, other: high}, high)
                if saturated:
                    saturate_block(grid, centre, (1, 0), False)
                    saturate_block(grid, other, (0, 1), True)
                crossing = Crossing(grid, bench.rng.randrange(2),
                                    f'tie {centre} {direction} sat {int(saturated)}')
                assert crossing.model.vb[centre[0]][centre[1]] == crossing.model.vb[other[0]][other[1]]
                seed = bench.banks[crossing.bank]['jet_seed']
                expect(crossing, seed, [first] if in_core(first) else [])
                crossings.append(crossing)
    await bench.run(crossings)
    bench.finish(crossings)


@cocotb.test()
async def test_overlap(dut):
    """Jets two blocks apart share towers, and both are reported."""
    bench = JetBench(dut)
    bench.set_seeds(20, 1)
    await bench.reset()
    offsets = [(da, db) for da in range(-2, 3) for db in range(-2, 3) if max(abs(da), abs(db)) == 2]
    crossings = []
    for first in [(2, 2), (5, 5), (7, 3), (3, 7)]:
        for da, db in offsets:
            second = (first[0] + da, first[1] + db)
            if not in_core(second):
                continue
            peaks = {first: bench.rng.randrange(100, BLOCK_MAX + 1),
                     second: bench.rng.randrange(100, BLOCK_MAX + 1)}
            grid = ring_grid(bench.rng, peaks, min(peaks.values()))
            crossing = Crossing(grid, bench.rng.randrange(2), f'jets {first} and {second}')
            expect(crossing, 20, [first, second])
            shared = square(first) & square(second)
            assert shared
            crossings.append(crossing)
    await bench.run(crossings)
    bench.finish(crossings)


@cocotb.test()
async def test_saturation(dut):
    """A saturated block beats a larger unsaturated neighbour and passes any seed."""
    bench = JetBench(dut)
    bench.set_seeds(1, 2047)
    await bench.reset()
    crossings = []
    for centre in [(5, 5), (2, 2), (9, 9), (2, 9), (6, 2)]:
        for direction in NEIGHBOURS:
            block = (centre[0] + direction[0], centre[1] + direction[1])
            for hcal in (False, True):
                grid = ring_grid(bench.rng, {centre: 2000}, 600)
                grid.set_block(*block, bench.rng.randrange(40))
                saturate_block(grid, block, bench.rng.choice(((0, 0), (1, 1))), hcal)
                crossing = Crossing(grid, bench.rng.randrange(2),
                                    f'saturated {block} beside {centre}')
                model = crossing.model
                assert model.tb[block[0]][block[1]] < model.tb[centre[0]][centre[1]]
                expect(crossing, bench.banks[crossing.bank]['jet_seed'],
                       [block] if in_core(block) else [])
                if in_core(block):
                    assert model.sat[block] and model.et[block] == JET_ET_SAT
                crossings.append(crossing)
    # saturated towers outside every square that reaches the core
    grid = ring_grid(bench.rng, {(2, 2): 1500, (9, 9): 700}, 300)
    for i, j in [(0, 0), (1, 23), (23, 0), (22, 22), (0, 12), (12, 1)]:
        grid.put(i, j, SAT, SAT)
    crossing = Crossing(grid, 1, 'saturated outer ring')
    expect(crossing, 2047, [])
    expect(crossing, 700, [(2, 2), (9, 9)])
    crossings.append(crossing)
    await bench.run(crossings)
    bench.finish(crossings)
    # the same outer ring at a seed the unsaturated jets pass
    bench.set_seeds(700, 700)
    bench.phases_seen = 0
    await bench.run([crossing])
    bench.finish([crossing])


@cocotb.test()
async def test_halo(dut):
    """Halo blocks are neighbours and jet towers only, and blocks 0 and 11 play no part."""
    bench = JetBench(dut)
    bench.set_seeds(1, 1)
    await bench.reset()
    crossings = []
    for centre in [(2, 2), (2, 6), (9, 9), (5, 9), (9, 3), (4, 2)]:
        for direction in NEIGHBOURS:
            halo = (centre[0] + direction[0], centre[1] + direction[1])
            if in_core(halo):
                continue
            peak = bench.rng.randrange(50, 1500)
            for name, value in (('larger', peak + 1 + bench.rng.randrange(400)),
                                ('equal', peak), ('smaller', bench.rng.randrange(peak))):
                grid = ring_grid(bench.rng, {centre: peak}, peak)
                grid.set_block(*halo, value)
                crossing = Crossing(grid, bench.rng.randrange(2),
                                    f'halo {halo} {name} beside {centre}')
                wins = value < peak or (value == peak and halo > centre)
                expect(crossing, 1, [centre] if wins else [])
                crossings.append(crossing)
    # blocks of rows and columns 0 and 11 are read by no jet
    for centre, outer in [((2, 5), (0, 5)), ((5, 2), (5, 0)), ((9, 9), (11, 11)),
                          ((9, 4), (11, 3)), ((2, 2), (0, 0))]:
        grid = ring_grid(bench.rng, {centre: 90}, 90)
        grid.set_block(*outer, BLOCK_MAX)
        saturate_block(grid, outer, (1, 1), False)
        crossing = Crossing(grid, bench.rng.randrange(2), f'outer {outer} beside {centre}')
        expect(crossing, 1, [centre])
        assert not crossing.model.sat[centre] and crossing.model.et[centre] < JET_ET_SAT
        crossings.append(crossing)
    await bench.run(crossings)
    bench.finish(crossings)


@cocotb.test()
async def test_seed(dut):
    """Central block at JET_SEED - 1, JET_SEED and JET_SEED + 1 in both banks."""
    bench = JetBench(dut)
    await bench.reset()
    for seed in (0, 1, 37, 600, 2031, 2032, 2047):
        bench.set_seeds(seed, max(seed - 1, 0))
        crossings = []
        for peak in sorted({min(max(seed + offset, 1), BLOCK_MAX) for offset in (-1, 0, 1)}):
            for centre in [(5, 6), (2, 9), (9, 2)]:
                for bank in (0, 1):
                    grid = peak_grid(bench.rng, centre, peak)
                    crossing = Crossing(grid, bank, f'peak {peak} seed {seed} bank {bank}')
                    bank_seed = bench.banks[bank]['jet_seed']
                    expect(crossing, bank_seed, [centre] if peak >= bank_seed else [])
                    crossings.append(crossing)
        # a saturated block passes every seed
        grid = peak_grid(bench.rng, (4, 4), 10)
        saturate_block(grid, (4, 4), (0, 1), True)
        crossing = Crossing(grid, 0, f'saturated block seed {seed}')
        expect(crossing, seed, [(4, 4)])
        crossings.append(crossing)
        await bench.run(crossings)
        bench.finish(crossings)
        bench.phases_seen = 0


@cocotb.test()
async def test_random(dut):
    """Random grids of several kinds with random seeds and banks."""
    bench = JetBench(dut)
    await bench.reset()
    for batch in range(8):
        bench.set_seeds(bench.rng.choice((0, 1, 5, 10, 40)), bench.rng.randrange(120))
        crossings = []
        for n in range(10):
            style = bench.rng.choice(('noise', 'clusters', 'blocks', 'ties', 'low'))
            crossings.append(Crossing(random_grid(bench.rng, style), bench.rng.randrange(2),
                                      f'random {batch}.{n} {style}'))
        gaps = [bench.rng.choice((10, 10, 11, 14)) for _ in crossings]
        await bench.run(crossings, gaps)
        bench.finish(crossings)
        bench.phases_seen = 0
