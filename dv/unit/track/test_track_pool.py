# =============================================================================
# test_track_pool.py
# Tracking pool testbench
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge

import vmt_algo as algo
import vmt_geometry as geometry
import vmt_pack as pack
from vmt_bench import Bench

TRACK_BUDGET = 40
NUM_ENGINES = 8
DRAIN_CYCLES = 400
READY_WATCHDOG = 2 * TRACK_BUDGET
ABORT_SETTLE = 2
DEFAULT_FOI_X = (16, 5, 3, 5)
DEFAULT_FOI_Y = (1, 1, 1, 1)


# =============================================================================
# Stimulus
# =============================================================================

def random_bits(rng, width, density):
    value = 0
    for bit in range(width):
        if rng.random() < density:
            value |= 1 << bit
    return value


def small_geometry(geo, m1win):
    g = geometry.Geometry([(0, 0, 0)] * 224, [], [[0xFF] * 4 for _ in range(768)])
    for s, entry in geo.items():
        g.geo[s] = entry
    for index, window in m1win.items():
        g.m1win[index] = window
    return g


class Item:
    """One candidate as the gatherer would load it."""

    def __init__(self, g, cand, pads, ident, bank, lut_bank, rng, note):
        self.g = g
        self.cand = cand
        self.pads = pads
        self.id = ident
        self.bank = bank
        self.lut_bank = lut_bank
        self.note = note
        window = g.m1win[256 * cand.side + cand.seed]
        geo = []
        for j in range(4):
            if window[j] == 0xFF:
                geo.append(rng.getrandbits(22))
            else:
                geo.append(pack.geo_word(g.geo[window[j]]))
        for sector in (cand.m2, cand.seed, cand.m4, cand.m5):
            geo.append(pack.geo_word(g.geo[sector]))
        m1_valid = sum(1 << j for j in range(4) if window[j] != 0xFF)
        m1_pads = [pads['m1'][j] if window[j] != 0xFF else rng.getrandbits(32) for j in range(4)]
        self.word = pack.ENG_CAND.pack(m1_pads=m1_pads, m5_pads=pads['m5'], m4_pads=pads['m4'],
                                       m3_pads=pads['m3'], m2_pads=pads['m2'], m1_valid=m1_valid,
                                       geo=geo, bank=bank, lut_bank=lut_bank, id=ident)
        self.expected = None
        self.load_cycle = None

    def describe(self):
        window = self.g.m1win[256 * self.cand.side + self.cand.seed]
        geo = {name: self.g.geo[s] for name, s in (('m2', self.cand.m2), ('m3', self.cand.seed),
                                                    ('m4', self.cand.m4), ('m5', self.cand.m5))}
        geo['m1'] = [self.g.geo[s] if s != 0xFF else None for s in window]
        pads = {k: (v if k != 'm1' else [None if p is None else f'{p:08x}' for p in v])
                for k, v in self.pads.items()}
        return (f'{self.note}: id {self.id} bank {self.bank} lut {self.lut_bank} '
                f'geo {geo} pads {pads}')


def geometry_cand(rng, g, density, full=False):
    s = rng.randrange(224)
    entry = g.nbr[s]
    # central sectors half the time, as most tracks bend little
    choices = [(s, 0)] + [(t, 2 if right else 1) for t, right in entry.m2_sectors()]
    m2, side = choices[0] if rng.random() < 0.5 else rng.choice(choices)
    m4 = s if rng.random() < 0.5 else rng.choice(entry.mask_sectors())
    m5 = s if rng.random() < 0.5 else rng.choice(entry.mask_sectors())
    cand = algo.Cand(s, m2, m4, m5, side)
    window = g.m1win[256 * side + s]
    if full:
        pads = {'m1': [None if t == 0xFF else 0xFFFFFFFF for t in window], 'm2': 0xFFFFFFFF,
                'm3': 0xFFFF, 'm4': 0xFFFF, 'm5': 0xFFFF}
    else:
        pads = {'m1': [None if t == 0xFF else random_bits(rng, 32, density) for t in window],
                'm2': random_bits(rng, 32, density), 'm3': random_bits(rng, 16, density),
                'm4': random_bits(rng, 16, density), 'm5': random_bits(rng, 16, density)}
    return cand, pads


# =============================================================================
# Bench
# =============================================================================

class TrackBench(Bench):
    def __init__(self, dut, seed):
        super().__init__(dut, 'track pool')
        self.rng = random.Random(seed)
        self.tables = [[0] * 4096, [0] * 4096]
        self.banks = [dict(foi_x=DEFAULT_FOI_X, foi_y=DEFAULT_FOI_Y),
                      dict(foi_x=DEFAULT_FOI_X, foi_y=DEFAULT_FOI_Y)]
        self.outstanding = []
        self.dropped = []
        self.aborted = {}
        self.latencies = []
        self.results = 0
        self.tracks = 0
        self.most_busy = 0
        self.last_result = None

    async def setup(self):
        await self.start({'regs_pool_cfg_bank': 0, 'regs_pool_pt_wr': 0, 'gath_pool_valid': 0,
                          'gath_pool_cand': 0, 'dec_pool_abort_valid': 0, 'dec_pool_abort_id': 0})
        self.apply_banks()
        cocotb.start_soon(self.monitor())

    def apply_banks(self):
        words = [pack.cfg_bank(coinc=self.rng.randrange(2), cap=self.rng.randrange(1, 13),
                               foi_x=b['foi_x'], foi_y=b['foi_y']) for b in self.banks]
        self.dut.regs_pool_cfg_bank.value = pack.cfg_banks(*words)

    async def write_table(self, bank, values=None):
        values = values or [self.rng.randrange(256) for _ in range(4096)]
        self.tables[bank] = list(values)
        for address in range(1024):
            data = sum(values[4 * address + k] << (8 * k) for k in range(4))
            self.dut.regs_pool_pt_wr.value = pack.PT_WR.pack(valid=1, bank=bank, addr=address,
                                                             data=data)
            await FallingEdge(self.dut.clk)
        self.dut.regs_pool_pt_wr.value = pack.PT_WR.pack(valid=0, bank=1 - bank,
                                                         addr=self.rng.randrange(1024),
                                                         data=self.rng.getrandbits(32))

    def expect(self, item):
        bank = self.banks[item.bank]
        item.expected = algo.track(item.g, item.cand, item.pads, bank['foi_x'], bank['foi_y'],
                                   self.tables[item.lut_bank])
        return item.expected

    async def load(self, item):
        """Present the candidate until the pool takes it."""
        self.expect(item)
        self.dut.gath_pool_valid.value = 1
        self.dut.gath_pool_cand.value = item.word
        waited = 0
        while True:
            await self.settle()
            # an engine frees within the budget, so a longer wait is a hang
            waited += 1
            if waited > READY_WATCHDOG:
                self.fail('pool not ready', f'{READY_WATCHDOG} cycles with a candidate waiting')
                raise AssertionError(f'cycle watchdog: pool not ready for {READY_WATCHDOG} cycles')
            if self.read('pool_gath_ready'):
                item.load_cycle = self.cycle
                self.outstanding.append(item)
                busy = len(self.outstanding)
                if self.read('pool_dec_valid') and self.last_result != self.cycle:
                    busy -= 1
                self.most_busy = max(self.most_busy, busy)
                if busy > NUM_ENGINES:
                    self.fail('more candidates taken than engines', f'{busy} outstanding')
                await FallingEdge(self.dut.clk)
                self.dut.gath_pool_valid.value = 0
                self.dut.gath_pool_cand.value = self.rng.getrandbits(pack.ENG_CAND.width)
                return
            await FallingEdge(self.dut.clk)

    async def abort(self, ident):
        self.dut.dec_pool_abort_valid.value = 1
        self.dut.dec_pool_abort_id.value = ident
        await self.settle()
        self.aborted[ident] = self.cycle
        self.dropped += [item for item in self.outstanding if item.id == ident]
        self.outstanding = [item for item in self.outstanding if item.id != ident]
        await FallingEdge(self.dut.clk)
        self.dut.dec_pool_abort_valid.value = 0
        self.dut.dec_pool_abort_id.value = self.rng.randrange(128)

    async def monitor(self):
        while True:
            await FallingEdge(self.dut.clk)
            await self.settle()
            if not self.read('pool_dec_valid'):
                continue
            seen = pack.RESULT.unpack(self.read('pool_dec_result'))
            self.last_result = self.cycle
            ident = seen['id']
            self.results += 1
            result = (seen['pt1'], seen['pt2'], seen['tracks'])
            if ident in self.aborted and self.cycle >= self.aborted[ident] + ABORT_SETTLE:
                self.fail(f'result for id {ident} after its abort in cycle {self.aborted[ident]}',
                          str(seen))
                continue
            matches = [item for item in self.outstanding + self.dropped if item.id == ident]
            exact = [item for item in matches if item.expected == result]
            if not exact:
                self.fail(f'result for id {ident}',
                          f'expected one of {[m.expected for m in matches]}\n    seen: {result}'
                          + ''.join(f'\n    case {m.describe()}' for m in matches[:2]))
                if matches:
                    self.outstanding.remove(matches[0])
                continue
            item = exact[0]
            self.checks += 1
            if item in self.dropped:
                self.dropped.remove(item)
                continue
            self.outstanding.remove(item)
            self.tracks += item.expected[2]
            self.latencies.append(self.cycle - item.load_cycle)

    async def drain(self):
        for _ in range(DRAIN_CYCLES):
            if not self.outstanding:
                break
            await FallingEdge(self.dut.clk)
        self.check('candidates without a result', [],
                   [item.describe() for item in self.outstanding])
        await FallingEdge(self.dut.clk)

    def finish(self):
        self.check(f'every result within {TRACK_BUDGET} cycles of its load', [],
                   [cycles for cycles in self.latencies if cycles > TRACK_BUDGET])
        super().finish()

    def report(self):
        if self.latencies:
            self.dut._log.info('%d results, %d tracks, load to result %d to %d cycles, '
                               'at most %d candidates in the pool', self.results, self.tracks,
                               min(self.latencies), max(self.latencies), self.most_busy)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_random(dut):
    bench = TrackBench(dut, 21)
    rng = bench.rng
    await bench.setup()
    await bench.write_table(0)
    await bench.write_table(1)
    ident = 0
    for stage in range(4):
        g = geometry.generate(rng)
        if stage == 1:
            bench.banks = [dict(foi_x=(31, 31, 31, 31), foi_y=(7, 7, 7, 7)),
                           dict(foi_x=(0, 0, 0, 0), foi_y=(0, 0, 0, 0))]
        else:
            bench.banks = [dict(foi_x=[rng.randrange(32) for _ in range(4)],
                                foi_y=[rng.randrange(8) for _ in range(4)]),
                           dict(foi_x=DEFAULT_FOI_X, foi_y=DEFAULT_FOI_Y)]
        bench.apply_banks()

        # standby table rewritten while the other bank is in use
        writer = None
        if stage == 2:
            writer = cocotb.start_soon(bench.write_table(1))
        for k in range(60):
            cand, pads = geometry_cand(rng, g, rng.choice((0.1, 0.3, 0.6)))
            lut_bank = 0 if writer is not None and not writer.done() else rng.randrange(2)
            item = Item(g, cand, pads, ident, rng.randrange(2), lut_bank, rng,
                        f"random stage {stage}")
            await bench.load(item)
            ident = (ident + 1) % 128
            if rng.random() < 0.3:
                await bench.cycles(rng.randrange(1, 20))
        if writer is not None:
            await writer
        await bench.drain()
    bench.report()
    bench.finish()


@cocotb.test()
async def test_directed(dut):
    bench = TrackBench(dut, 22)
    rng = bench.rng
    await bench.setup()
    await bench.write_table(0)
    await bench.write_table(1)
    bench.banks = [dict(foi_x=DEFAULT_FOI_X, foi_y=DEFAULT_FOI_Y),
                   dict(foi_x=(31, 31, 31, 31), foi_y=(7, 7, 7, 7))]
    bench.apply_banks()
    items = []

    # M2 tie in x, then in row
    g = small_geometry({0: (0, 0, 0), 1: (0, 0, 0)}, {0: [1, 0xFF, 0xFF, 0xFF]})
    cand = algo.Cand(0, 0, 0, 0, 0)
    for m2 in ((1 << 14) | (1 << 15), (1 << 30) | (1 << 15) | (1 << 29), (1 << 14) | (1 << 30)):
        pads = {'m1': [0xFFFFFFFF, None, None, None], 'm2': m2, 'm3': 0x80, 'm4': 0x80, 'm5': 0x80}
        items.append(Item(g, cand, pads, len(items), 0, 0, rng, 'M2 tie'))

    # M1 ties: X, row and window position
    g = small_geometry({0: (0, 0, 0), 1: (1, 12, 0), 2: (0, 0, 0), 3: (0, 0, 0)},
                       {0: [1, 2, 0xFF, 0xFF], 256: [2, 3, 0xFF, 0xFF]})
    for side, m1 in ((0, [1 << 0, 1 << 12]), (0, [0, (1 << 12) | (1 << 28)]),
                     (1, [1 << 13, 1 << 13]), (1, [0, 1 << 13])):
        pads = {'m1': m1 + [None, None], 'm2': 1 << 14, 'm3': 0x80, 'm4': 0x80, 'm5': 0x80}
        items.append(Item(g, algo.Cand(0, 0, 0, 0, side), pads, len(items), 1, 0, rng, 'M1 tie'))

    # M1 ties at one X in sectors of regions 1 and 2, which differ in the index
    g = small_geometry({0: (1, 0, 0), 1: (1, 0, 0), 2: (2, 1, 0), 3: (2, 1, 2)},
                       {0: [2, 1, 0xFF, 0xFF], 256: [1, 2, 0xFF, 0xFF], 512: [1, 3, 0xFF, 0xFF]})
    for side, m1, note in ((0, [1 << 0, 1 << 1], 'window position'),
                           (1, [1 << 1, 1 << 0], 'window position'),
                           (1, [1 << 17, 1 << 0], 'row'),
                           (2, [1 << 17, 1 << 0], 'row index against y')):
        pads = {'m1': m1 + [None, None], 'm2': 1 << 1, 'm3': 1, 'm4': 1, 'm5': 1}
        items.append(Item(g, algo.Cand(0, 0, 0, 0, side), pads, len(items), 1, 1, rng,
                          f'M1 tie, {note}'))

    # high pT on a larger offset
    g = small_geometry({0: (0, 0, 0), 1: (0, 0, 0)}, {0: [1, 0xFF, 0xFF, 0xFF]})
    pads = {'m1': [(1 << 4) | (1 << 6) | (1 << 12), None, None, None],
            'm2': (1 << 2) | (1 << 3) | (1 << 6), 'm3': 0b1110, 'm4': 0xFF, 'm5': 0xFF}
    dr1 = Item(g, algo.Cand(0, 0, 0, 0, 0), pads, len(items), 0, 0, rng, 'high pT on larger offset')
    detail = algo.track_detail(g, dr1.cand, pads, DEFAULT_FOI_X, DEFAULT_FOI_Y, bench.tables[0])
    values = [30, 20, 45]
    table = list(bench.tables[0])
    for step, value in zip(detail, values):
        table[step['index']] = value
    await bench.write_table(0, table)
    items.append(dr1)

    # offsets at both ends with the largest registers, seed in each region
    for region in range(4):
        scale = 1 << region
        for sign in (1, -1):
            seed_ox = 10 if sign > 0 else 1000
            x3 = 2 * seed_ox + 2 * scale
            x2 = x3 + sign * 31 * scale
            reach = 9 * x2 - 7 * x3 + sign * 62 * scale
            x1 = reach // 2 if sign > 0 else -(-reach // 2)
            if x1 < 2:
                continue
            m1_geo = (1, (x1 - 2) // 2, 0) if x1 % 2 == 0 else (0, (x1 - 1) // 2, 0)
            g = small_geometry({0: (region, seed_ox, 0), 1: (region, (x2 - scale) // 2, 0),
                                2: m1_geo}, {0: [2, 0xFF, 0xFF, 0xFF]})
            assert all(0 <= g.geo[s][1] < 1024 for s in range(3)), g.geo[:3]
            pads = {'m1': [1, None, None, None], 'm2': 1, 'm3': 1, 'm4': 1, 'm5': 1}
            item = Item(g, algo.Cand(0, 1, 0, 0, 0), pads, len(items), 1, 1, rng,
                        f'offset end {sign:+d} region {region}')
            step = algo.track_detail(g, item.cand, pads, (31, 31, 31, 31), (7, 7, 7, 7),
                                     bench.tables[1])[0]
            assert step['track'], step
            offset = (step['index'] & 0xFF) - (256 if step['index'] & 0x80 else 0)
            assert abs(offset) >= 69, step
            items.append(item)

    for item in items:
        await bench.load(item)
    await bench.drain()
    bench.report()
    bench.finish()


@cocotb.test()
async def test_worst_case(dut):
    """Every station full, 16 seeds, engines kept busy, budget asserted."""
    bench = TrackBench(dut, 23)
    rng = bench.rng
    await bench.setup()
    await bench.write_table(0)
    await bench.write_table(1)
    g = geometry.generate(rng)
    ident = 10
    for banks in ((DEFAULT_FOI_X, DEFAULT_FOI_Y), ((31, 31, 31, 31), (7, 7, 7, 7))):
        bench.banks = [dict(foi_x=banks[0], foi_y=banks[1])] * 2
        bench.apply_banks()
        for burst in range(3):
            for k in range(12):
                cand, pads = geometry_cand(rng, g, 1.0, full=True)
                await bench.load(Item(g, cand, pads, ident, rng.randrange(2), rng.randrange(2),
                                      rng, 'worst case'))
            ident += 1
        await bench.drain()
    bench.report()
    bench.check('all engines used', NUM_ENGINES, bench.most_busy)
    bench.finish()


@cocotb.test()
async def test_abort(dut):
    bench = TrackBench(dut, 24)
    rng = bench.rng
    await bench.setup()
    await bench.write_table(0)
    await bench.write_table(1)
    g = geometry.generate(rng)
    ident = 40
    for stage in range(12):
        victim = ident
        for k in range(rng.randrange(1, 6)):
            cand, pads = geometry_cand(rng, g, rng.choice((0.3, 1.0)), full=rng.random() < 0.5)
            await bench.load(Item(g, cand, pads, victim, 0, 0, rng, 'aborted'))
        ident += 1
        other = ident
        for k in range(rng.randrange(0, 4)):
            cand, pads = geometry_cand(rng, g, 0.5, full=rng.random() < 0.5)
            await bench.load(Item(g, cand, pads, other, 1, 1, rng, 'alongside abort'))
        ident += 1
        await bench.cycles(rng.randrange(0, 25))
        await bench.abort(victim)
        await bench.cycles(rng.randrange(0, 10))

        # an abort for an identifier with nothing in the pool
        if stage % 3 == 0:
            await bench.abort(ident + 64)
    await bench.drain()
    await bench.cycles(60)
    bench.report()
    bench.check('pool idle after aborts', [], [item.describe() for item in bench.outstanding])
    bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = TrackBench(dut, 25)
    rng = bench.rng
    await bench.setup()
    await bench.write_table(0)
    await bench.write_table(1)
    g = geometry.generate(rng)
    for k in range(10):
        cand, pads = geometry_cand(rng, g, 1.0, full=True)
        await bench.load(Item(g, cand, pads, 50 + k, 0, 0, rng, 'before reset'))
    await bench.cycles(5)
    bench.outstanding.clear()
    bench.dut.gath_pool_valid.value = 0
    await bench.reset(4, ['pool_dec_valid', 'pool_gath_ready'])

    # table write in the first cycle after reset, a quiet pool, then traffic
    await bench.write_table(0)
    await bench.write_table(1)
    await bench.cycles(60)
    for k in range(30):
        cand, pads = geometry_cand(rng, g, rng.choice((0.3, 1.0)))
        await bench.load(Item(g, cand, pads, 70 + k, rng.randrange(2), rng.randrange(2), rng,
                              'after reset'))
    await bench.drain()
    bench.report()
    bench.finish()
