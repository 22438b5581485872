# =============================================================================
# test_egamma.py
# e/gamma finder testbench against a datasheet model
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_NS = 2.5
MAX_REPORTED = 8

ROWS = 24
COLS = 24
CORE_FIRST = 4
CORE_LAST = 19
SAT = 255
ET_SAT = 1023
PHASES = 8
WINDOW_ROWS = 10
ANCHORS = 32

CELL_W = 26
EG_W = 21
STEP_W = 5

# cal_cfg_t fields from bit 0 up
CFG_FIELDS = (('opmode', 2), ('latency', 9), ('restart_id', 7), ('eg_seed', 10),
              ('eg_hoe', 5), ('eg_iso', 12), ('jet_seed', 11), ('ht_thr', 15),
              ('cos', 176), ('sin', 176))
CFG_W = sum(width for _, width in CFG_FIELDS)

DEFAULT_CFG = {'eg_seed': 8, 'eg_hoe': 4, 'eg_iso': 8}


# =============================================================================
# Reference
# =============================================================================

class Grid:
    """ECAL and HCAL of the 24 x 24 towers, all zero at first."""

    def __init__(self):
        self.ecal = [[0] * COLS for _ in range(ROWS)]
        self.hcal = [[0] * COLS for _ in range(ROWS)]

    def put(self, i, j, ecal, hcal=0):
        self.ecal[i][j] = ecal
        self.hcal[i][j] = hcal


def cluster(grid, i, j):
    towers = [(i, j), (i, j + 1), (i + 1, j), (i + 1, j + 1)]
    ecal = [grid.ecal[a][b] for a, b in towers]
    hcal = [grid.hcal[a][b] for a, b in towers]
    saturated = SAT in ecal
    return {
        'c': sum(ecal),
        'hc': sum(hcal),
        'saturated': saturated,
        'v': ET_SAT if saturated else sum(ecal),
        'sat_any': saturated or SAT in hcal,
    }


def expected_candidates(grid, cfg):
    """Section 6 applied to every reported anchor, keyed by (i, j)."""
    anchors = {(i, j): cluster(grid, i, j)
               for i in range(CORE_FIRST - 1, CORE_LAST + 2)
               for j in range(CORE_FIRST - 1, CORE_LAST + 2)}
    result = {}
    for i in range(CORE_FIRST, CORE_LAST + 1):
        for j in range(CORE_FIRST, CORE_LAST + 1):
            own = anchors[(i, j)]
            peak = True
            for di in (-1, 0, 1):
                for dj in (-1, 0, 1):
                    if di == 0 and dj == 0:
                        continue
                    other = anchors[(i + di, j + dj)]['v']
                    before = (di, dj) < (0, 0)
                    if before and not own['v'] > other:
                        peak = False
                    if not before and not own['v'] >= other:
                        peak = False
            hoe = own['saturated'] or 16 * own['hc'] <= cfg['eg_hoe'] * own['c']
            if not (peak and own['v'] >= cfg['eg_seed'] and hoe):
                result[(i, j)] = 0
                continue
            square = sum(grid.ecal[a][b] for a in range(i - 1, i + 3) for b in range(j - 1, j + 3))
            iso = int(square - own['c'] <= cfg['eg_iso'])
            result[(i, j)] = pack_eg(1, int(own['sat_any']), iso, i - 4, j - 4, own['v'])
    return result


def pack_eg(valid, sat_any, iso, eta, phi, et):
    return (valid << 20) | (sat_any << 19) | (iso << 18) | (eta << 14) | (phi << 10) | et


def describe_eg(word):
    if not word >> 20:
        return 'none'
    return 'et %d eta %d phi %d iso %d sat_any %d' % (word & 0x3FF, (word >> 14) & 15,
                                                     (word >> 10) & 15, (word >> 18) & 1,
                                                     (word >> 19) & 1)


def phase_words(expected, phase):
    words = []
    for k in range(ANCHORS):
        i = 4 + 2 * phase + k // 16
        j = 4 + k % 16
        words.append(expected[(i, j)])
    return words


# =============================================================================
# Port packing
# =============================================================================

def pack_cell(ecal, hcal):
    sat = int(ecal == SAT or hcal == SAT)
    return ecal | (hcal << 8) | ((ecal + hcal) << 16) | (sat << 25)


def pack_window(grid, phase):
    value = 0
    for w in range(WINDOW_ROWS):
        i = 2 * phase + w
        for j in range(COLS):
            cell = pack_cell(grid.ecal[i][j], grid.hcal[i][j])
            value |= cell << ((w * COLS + j) * CELL_W)
    return value


def pack_cfg(cfg):
    value = 0
    offset = 0
    for name, width in CFG_FIELDS:
        value |= (cfg.get(name, 0) & ((1 << width) - 1)) << offset
        offset += width
    return value


def pack_step(valid, phase, bank):
    return (valid << 4) | (phase << 1) | bank


# =============================================================================
# Bench
# =============================================================================

class EgammaBench:
    """Drives phases on falling edges and compares every eg_step against the model."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.cycle = 0
        self.errors = []
        self.checks = 0
        self.cfg = [dict(DEFAULT_CFG), dict(DEFAULT_CFG)]
        self.pending = []
        self.latencies = set()
        self.last_bank = None
        self.last_cfg = None

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit='ns').start()
        self.dut.rst_n.value = 0
        self.dut.grid_step.value = 0
        self.dut.grid_window.value = 0
        self.apply_cfg()
        for _ in range(5):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        cocotb.start_soon(self.monitor())

    def apply_cfg(self):
        self.dut.regs_cfg.value = pack_cfg(self.cfg[0]) | (pack_cfg(self.cfg[1]) << CFG_W)

    def read(self, name):
        text = str(getattr(self.dut, name).value)
        if text.strip('01'):
            self.fail('%s not 0/1' % name, text[:80])
            return 0
        return int(text, 2)

    def check(self, what, expected, seen, stimulus=''):
        self.checks += 1
        if expected != seen:
            self.fail(what, 'stimulus: %s\n    expected: %s\n    seen:     %s'
                      % (stimulus, expected, seen))

    def fail(self, what, detail=''):
        self.errors.append('cycle %d: %s\n    %s' % (self.cycle, what, detail))
        self.dut._log.error('%s: %s', what, detail)

    async def idle(self, count):
        self.dut.grid_step.value = 0
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def crossing(self, grid, bank, cfg=None, label='', gap=2):
        """Eight phases of one grid, tagged with bank, using cfg for that bank."""
        cfg = dict(DEFAULT_CFG, **(cfg or {}))

        # a bank's thresholds must not change under a crossing still in the pipe
        if bank == self.last_bank and cfg != self.last_cfg:
            gap = max(gap, 4)
        await self.idle(gap)
        self.cfg[bank] = cfg
        self.apply_cfg()
        self.last_bank = bank
        self.last_cfg = cfg

        expected = expected_candidates(grid, cfg)
        for phase in range(PHASES):
            self.pending.append((self.cycle, phase, bank, phase_words(expected, phase), label))
            self.dut.grid_step.value = pack_step(1, phase, bank)
            self.dut.grid_window.value = pack_window(grid, phase)
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.dut.grid_step.value = 0

    async def monitor(self):
        while True:
            await ReadOnly()
            step = self.read('eg_step')
            cand = self.read('eg_cand')
            if step >> 4:
                self.compare(step, cand)
            else:
                self.check('eg_cand zero without a step', 0, cand)
            await FallingEdge(self.dut.clk)

    def compare(self, step, cand):
        if not self.pending:
            self.fail('eg_step without a phase driven', hex(step))
            return
        cycle, phase, bank, words, label = self.pending.pop(0)
        self.latencies.add(self.cycle - cycle)
        self.check('eg_step phase', phase, (step >> 1) & 7, label)
        self.check('eg_step bank', bank, step & 1, label)
        for k in range(ANCHORS):
            seen = (cand >> (EG_W * k)) & ((1 << EG_W) - 1)
            where = '%s, phase %d entry %d (i %d, j %d)' % (label, phase, k, 4 + 2 * phase + k // 16,
                                                            4 + k % 16)
            self.check('eg_cand', describe_eg(words[k]), describe_eg(seen), where)

    async def drain(self):
        await self.idle(8)
        self.check('every phase came out', 0, len(self.pending))
        self.check('one latency', 1, len(self.latencies), sorted(self.latencies))

    def finish(self):
        self.dut._log.info('%s: %d checks, %d errors, latency %s', self.name, self.checks,
                           len(self.errors), sorted(self.latencies))
        assert self.checks > 0, 'no check ran'
        assert not self.errors, '\n'.join(self.errors[:MAX_REPORTED])


def count_candidates(grid, cfg):
    return sum(1 for word in expected_candidates(grid, dict(DEFAULT_CFG, **cfg)).values() if word)


# =============================================================================
# Directed grids
# =============================================================================

def block(grid, i, j, ecal, hcal=0, rows=2, cols=2):
    for a in range(i, i + rows):
        for b in range(j, j + cols):
            grid.put(a, b, ecal, hcal)


def tie_grid(i, j, di, dj, ecal=60):
    """Anchors (i, j) and (i + di, j + dj) with equal cluster sums."""
    grid = Grid()
    block(grid, i, j, ecal)
    block(grid, i + di, j + dj, ecal)
    return grid


DIRECTIONS = [(di, dj) for di in (-1, 0, 1) for dj in (-1, 0, 1) if (di, dj) != (0, 0)]


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_saturation_cases(dut):
    bench = EgammaBench(dut, 'egamma saturation')
    await bench.start()

    # E = 255 beside a 400 GeV cluster
    grid = Grid()
    block(grid, 8, 8, 200)
    grid.put(8, 10, SAT)
    assert expected_candidates(grid, DEFAULT_CFG)[(8, 8)] == 0
    await bench.crossing(grid, 0, label='E 255 beside 400 GeV')
    grid = Grid()
    block(grid, 12, 12, 200)
    grid.put(11, 11, SAT)
    await bench.crossing(grid, 1, label='E 255 before 400 GeV')

    # 400 GeV electron with H = 40, and H/E at its limit
    for hoe, hcal_sum in ((4, 40), (0, 40), (1, 40), (4, 200), (4, 201), (31, 0), (0, 0)):
        grid = Grid()
        block(grid, 10, 6, 200)
        for k in range(4):
            grid.hcal[10 + k // 2][6 + k % 2] = hcal_sum // 4 + (1 if k < hcal_sum % 4 else 0)
        await bench.crossing(grid, hoe % 2, {'eg_hoe': hoe},
                             label='400 GeV, Hc %d, EG_HOE %d' % (hcal_sum, hoe))

    # H = 255 under small ECAL clusters
    for ecal, hoe in ((10, 4), (10, 31), (140, 31), (131, 31), (132, 31)):
        grid = Grid()
        grid.put(14, 14, ecal, SAT)
        await bench.crossing(grid, 0, {'eg_hoe': hoe},
                             label='H 255 under E %d, EG_HOE %d' % (ecal, hoe))

    # E = 255 with HCAL above any H/E limit
    grid = Grid()
    grid.put(6, 17, SAT, 200)
    grid.put(7, 17, 20, 200)
    await bench.crossing(grid, 1, {'eg_hoe': 0}, label='E 255 with large H')

    # two saturated clusters side by side and a saturated cluster in the halo
    grid = Grid()
    grid.put(9, 9, SAT)
    grid.put(9, 12, SAT)
    grid.put(3, 10, SAT)
    grid.put(4, 14, 100)
    await bench.crossing(grid, 0, label='saturated pairs')
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_ties(dut):
    bench = EgammaBench(dut, 'egamma ties')
    await bench.start()

    # every direction in the middle, across a phase boundary and on the core edges
    places = [(10, 10), (5, 9), (6, 9), (4, 4), (4, 19), (19, 4), (19, 19), (4, 11), (12, 19)]
    for i, j in places:
        for di, dj in DIRECTIONS:
            grid = tie_grid(i, j, di, dj)
            bank = (di + dj) & 1
            await bench.crossing(grid, bank, label='tie (%d, %d) + (%d, %d)' % (i, j, di, dj),
                                 gap=(i + dj) % 3)

    # one tower gives four equal anchors
    for i, j in ((10, 10), (4, 4), (19, 19), (20, 20), (3, 3), (4, 20), (20, 4)):
        grid = Grid()
        grid.put(i, j, 100)
        await bench.crossing(grid, 0, label='single tower (%d, %d)' % (i, j))

    # a plateau of equal towers
    grid = Grid()
    block(grid, 8, 8, 30, rows=4, cols=5)
    await bench.crossing(grid, 1, label='plateau')
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_halo_neighbours(dut):
    bench = EgammaBench(dut, 'egamma halo')
    await bench.start()

    # core edge clusters against halo anchors of equal, larger and smaller value
    for edge_value, halo_value in ((100, 100), (100, 120), (120, 100), (0, 100)):
        grid = Grid()
        grid.put(4, 10, edge_value)
        grid.put(3, 14, halo_value)
        grid.put(3, 15, edge_value)
        grid.put(10, 4, edge_value)
        grid.put(10, 3, halo_value)
        grid.put(20, 12, halo_value)
        grid.put(19, 12, edge_value)
        grid.put(12, 20, halo_value)
        grid.put(12, 19, edge_value)
        grid.put(20, 20, halo_value)
        grid.put(19, 19, edge_value)
        grid.put(3, 3, halo_value)
        grid.put(4, 4, edge_value)
        await bench.crossing(grid, edge_value % 2,
                             label='halo %d against edge %d' % (halo_value, edge_value))

    # halo towers outside the anchor range never matter
    grid = Grid()
    for i in range(ROWS):
        for j in range(COLS):
            if i < 3 or i > 20 or j < 3 or j > 20:
                grid.put(i, j, SAT, SAT)
    grid.put(5, 5, 50)
    await bench.crossing(grid, 0, label='outer halo saturated')
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_thresholds(dut):
    bench = EgammaBench(dut, 'egamma thresholds')
    await bench.start()

    # EG_SEED at the compare value, one above and one below
    for seed in (99, 100, 101, 0, 1023):
        grid = Grid()
        block(grid, 8, 12, 25)
        grid.put(16, 6, SAT)
        await bench.crossing(grid, seed % 2, {'eg_seed': seed}, label='EG_SEED %d' % seed)

    # EG_ISO at the ring sum, one above and one below
    for iso in (29, 30, 31, 0, 4095):
        grid = Grid()
        block(grid, 10, 10, 100)
        grid.put(9, 9, 10)
        grid.put(12, 12, 12)
        grid.put(11, 9, 8)
        await bench.crossing(grid, iso % 2, {'eg_iso': iso}, label='EG_ISO %d' % iso)

    # the largest ring of a peak, 12 towers at 199 around 200
    grid = Grid()
    block(grid, 7, 7, 199, rows=4, cols=4)
    block(grid, 8, 8, 200)
    for iso in (2388, 2387):
        await bench.crossing(grid, iso % 2, {'eg_iso': iso}, label='EG_ISO %d, ring 2388' % iso)
    await bench.drain()
    bench.finish()


def random_grid(rng):
    grid = Grid()
    noise = rng.choice((0, 0, 2, 6))
    for i in range(ROWS):
        for j in range(COLS):
            if noise:
                grid.put(i, j, rng.randrange(noise + 1), rng.randrange(noise + 1))
    levels = rng.choice(((40, 80), (20, 60, 100, 200), tuple(range(0, 256, 5))))
    for _ in range(rng.randrange(1, 25)):
        i = rng.randrange(1, ROWS - 2)
        j = rng.randrange(1, COLS - 2)
        for di in range(2):
            for dj in range(2):
                if rng.random() < 0.7:
                    ecal = rng.choice(levels)
                    if rng.random() < 0.04:
                        ecal = SAT
                    hcal = rng.choice((0, 0, 3, rng.randrange(64), ecal // 4))
                    if rng.random() < 0.03:
                        hcal = SAT
                    grid.put(i + di, j + dj, min(ecal, SAT), min(hcal, SAT))
    return grid


def random_cfg(rng):
    return {
        'eg_seed': rng.choice((0, 8, 8, 40, rng.randrange(1024))),
        'eg_hoe': rng.choice((0, 4, 4, 31, rng.randrange(32))),
        'eg_iso': rng.choice((0, 8, 8, 60, rng.randrange(4096))),
        'jet_seed': rng.randrange(1 << 11),
        'ht_thr': rng.randrange(1 << 15),
    }


@cocotb.test()
async def test_random_windows(dut):
    bench = EgammaBench(dut, 'egamma random')
    rng = random.Random(8317)
    await bench.start()
    found = 0
    for n in range(300):
        grid = random_grid(rng)
        cfg = random_cfg(rng)
        found += count_candidates(grid, cfg)
        await bench.crossing(grid, rng.randrange(2), cfg, label='random %d' % n,
                             gap=rng.choice((0, 1, 2, 2, 5)))
    await bench.drain()
    dut._log.info('random grids: %d candidates expected', found)
    assert found > 300, 'random grids gave only %d candidates' % found
    bench.finish()
