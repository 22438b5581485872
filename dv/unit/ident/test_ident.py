# =============================================================================
# test_ident.py
# Identification array testbench
# =============================================================================

import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import FallingEdge

import vmt_algo as algo
import vmt_geometry as geometry
import vmt_pack as pack
from vmt_bench import Bench

XING_SPACING = 10
DRAIN_CYCLES = 200


# =============================================================================
# Stimulus
# =============================================================================

def random_entries(rng):
    """Entries that stretch section 5.1: 12 neighbours, repeats, empty parts."""
    entries = []
    for s in range(224):
        sections = [rng.randrange(16) if rng.random() < 0.2 else rng.randrange(14)
                    for _ in range(4)]
        if rng.random() < 0.3:
            sections[rng.randrange(4)] = sections[rng.randrange(4)]
        sections[rng.randrange(4)] = s // 16
        positions = rng.sample(range(64), rng.randrange(13))
        mask = 0
        for p in positions:
            mask |= 1 << p
        own = 16 * sections.index(s // 16) + s % 16
        mask &= ~(1 << own)
        m2 = []
        for _ in range(4):
            m2.append((rng.random() < 0.7, bool(rng.getrandbits(1)), rng.randrange(64)))
        entries.append(geometry.NbrEntry(sections, mask, m2))
    return geometry.Geometry([(0, 0, 0)] * 224, entries, [])


def set_bits(value, station, sectors):
    for s in sectors:
        if s is not None:
            value |= 1 << (224 * station + s)
    return value


def station_choice(rng, central, neighbours):
    """Central only, one, two or no neighbours, or central and some."""
    kind = rng.choice(('central', 'one', 'one', 'two', 'none', 'both'))
    picked = [t for t in neighbours if t is not None]
    if kind == 'central':
        return [central]
    if kind == 'none' or not picked:
        return []
    if kind == 'one':
        return [rng.choice(picked)]
    if kind == 'two':
        return rng.sample(picked, min(2, len(picked)))
    return [central] + rng.sample(picked, min(rng.randrange(1, 4), len(picked)))


def targeted(rng, geom, seeds, noise=0.0):
    value = 0
    for s in seeds:
        entry = geom.nbr[s]
        value = set_bits(value, 1, [s])
        value = set_bits(value, 0, station_choice(rng, s, [t for t, _ in entry.m2_sectors()]))
        value = set_bits(value, 2, station_choice(rng, s, entry.mask_sectors()))
        value = set_bits(value, 3, station_choice(rng, s, entry.mask_sectors()))
    for bit in range(896):
        if rng.random() < noise:
            value |= 1 << bit
    return value


def describe(hits):
    maps = algo.station_maps(hits)
    return ' '.join(f'{name} {[s for s in range(224) if (maps[name] >> s) & 1]}' for name in maps)


def central_only(seeds):
    value = 0
    for station in range(4):
        value = set_bits(value, station, seeds)
    return value


def boundary_seeds(geom):
    out = []
    for s in range(224):
        if any(geom.geo[t][0] != geom.geo[s][0] for t in geom.nbr[s].mask_sectors()):
            out.append(s)
    return out


def two_neighbours(rng, geom, s):
    """Seed hit with two M4 or two M5 neighbours hit and the other stations central."""
    entry = geom.nbr[s]
    sectors = entry.mask_sectors()
    value = set_bits(0, 1, [s])
    value = set_bits(value, 0, [s])
    station = rng.choice((2, 3))
    value = set_bits(value, station, rng.sample(sectors, min(2, len(sectors))))
    value = set_bits(value, 5 - station, [s] if rng.random() < 0.7 else [rng.choice(sectors)])
    return value


# =============================================================================
# Bench
# =============================================================================

class IdentBench(Bench):
    def __init__(self, dut, seed):
        super().__init__(dut, 'ident')
        self.rng = random.Random(seed)
        self.expected = deque()
        self.banks = [dict(coinc=0, cap=12), dict(coinc=1, cap=12)]
        self.next_id = self.rng.randrange(128)
        self.geom = None
        self.lists = 0
        self.kinds = {}
        self.sides = Counter()

    async def setup(self):
        await self.start({'align_ident_valid': 0, 'align_ident_xing': 0, 'align_ident_hits': 0,
                          'regs_ident_tbl_wr': 0, 'regs_ident_cfg_bank': 0})
        self.apply_banks()
        cocotb.start_soon(self.monitor())

    def apply_banks(self):
        words = [pack.cfg_bank(coinc=b['coinc'], cap=b['cap'],
                               latency=self.rng.randrange(64, 512),
                               threshold=self.rng.randrange(256),
                               foi_x=[self.rng.randrange(32) for _ in range(4)],
                               foi_y=[self.rng.randrange(8) for _ in range(4)])
                 for b in self.banks]
        self.dut.regs_ident_cfg_bank.value = pack.cfg_banks(*words)

    async def load_table(self, geom):
        """Neighbour entries in random order, with other tables' writes mixed in."""
        self.geom = geom
        writes = [(pack.TBL_NBR, s, w, geom.nbr_words(s)[w]) for s in range(224) for w in range(4)]
        self.rng.shuffle(writes)
        for table_sel, index, word, data in writes:
            if self.rng.random() < 0.05:
                await self.table_write(self.rng.choice((pack.TBL_GEO, pack.TBL_M1WIN)),
                                       self.rng.randrange(768), self.rng.randrange(4),
                                       self.rng.getrandbits(32))
            await self.table_write(table_sel, index, word, data)
        self.dut.regs_ident_tbl_wr.value = pack.TBL_WR.pack(valid=0, index=self.rng.randrange(224),
                                                            data=self.rng.getrandbits(32))
        await FallingEdge(self.dut.clk)

    async def table_write(self, table_sel, index, word, data):
        self.dut.regs_ident_tbl_wr.value = pack.TBL_WR.pack(valid=1, table_sel=table_sel,
                                                            index=index, word=word, data=data)
        await FallingEdge(self.dut.clk)

    async def crossing(self, hits, bank=None, sync_err=False, gap=0, note=''):
        """One aligned crossing, then filler cycles with changing inputs."""
        bank = self.rng.randrange(2) if bank is None else bank
        xing = dict(ts=(self.cycle) % 4096, id=self.next_id, bank=bank,
                    lut_bank=self.rng.randrange(2), sync_err=int(sync_err),
                    resync=self.rng.randrange(2))
        self.next_id = (self.next_id + 1) % 128
        if sync_err:
            expect = dict(cands=[], count=0, overflow=0)
        else:
            cands, count, overflow = algo.identify(hits, self.geom, self.banks[bank]["coinc"],
                                                   self.banks[bank]['cap'])
            expect = dict(cands=cands, count=count, overflow=int(overflow))
        expect.update(xing)
        expect['note'] = f'{note}, bank {bank} {self.banks[bank]}, hit sectors {describe(hits)}'
        self.expected.append(expect)

        self.dut.align_ident_valid.value = 1
        self.dut.align_ident_xing.value = pack.XING.pack(**xing)
        self.dut.align_ident_hits.value = hits
        await FallingEdge(self.dut.clk)
        for _ in range(XING_SPACING - 1 + XING_SPACING * gap):
            self.dut.align_ident_valid.value = 0
            self.dut.align_ident_xing.value = self.rng.getrandbits(pack.XING.width)
            self.dut.align_ident_hits.value = self.rng.getrandbits(896)
            await FallingEdge(self.dut.clk)

    async def monitor(self):
        while True:
            await FallingEdge(self.dut.clk)
            await self.settle()
            if not self.read('ident_disp_valid'):
                continue
            seen = pack.CAND_LIST.unpack(self.read('ident_disp_list'))
            self.lists += 1
            if not self.expected:
                self.fail('list with no crossing outstanding', str(seen))
                continue
            expect = self.expected.popleft()
            n = len(expect['cands'])
            want = dict(id=expect['id'], ts=expect['ts'], bank=expect['bank'],
                        lut_bank=expect['lut_bank'], sync_err=expect['sync_err'],
                        n=n, count=expect['count'], overflow=expect['overflow'],
                        cand=[dict(seed=c.seed, m2=c.m2, m4=c.m4, m5=c.m5, side=c.side)
                              for c in expect['cands']])
            got = {k: seen[k] for k in ('id', 'ts', 'bank', 'lut_bank', 'sync_err', 'n',
                                        'count', 'overflow')}
            got['cand'] = [pack.CAND.unpack(word) for word in seen['cand'][:min(seen['n'], 12)]]
            self.check(f'list of crossing {expect["id"]}', want, got, expect['note'])
            kind = ('sync' if expect['sync_err'] else 'overflow' if expect['overflow']
                    else 'candidates' if n else 'empty')
            self.kinds[kind] = self.kinds.get(kind, 0) + 1
            self.sides.update(c.side for c in expect['cands'])

    def finish(self):
        self.dut._log.info('lists by kind %s, candidate sides %s', self.kinds, dict(self.sides))
        super().finish()

    async def drain(self):
        for _ in range(DRAIN_CYCLES):
            if not self.expected:
                break
            await FallingEdge(self.dut.clk)
        self.check('lists outstanding after drain', 0, len(self.expected))
        for _ in range(XING_SPACING):
            await FallingEdge(self.dut.clk)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_random_geometry(dut):
    bench = IdentBench(dut, 11)
    await bench.setup()
    rng = bench.rng
    for _ in range(2):
        await bench.load_table(geometry.generate(rng))
        for k in range(60):
            if k % 20 == 0:
                bench.banks = [dict(coinc=0, cap=rng.randrange(1, 13)),
                               dict(coinc=1, cap=rng.randrange(1, 13))]
                await bench.drain()
                bench.apply_banks()
            seeds = rng.sample(range(224), rng.choice((1, 2, 4, 8, 16)))
            hits = targeted(rng, bench.geom, seeds, noise=rng.choice((0, 0.01, 0.05)))
            await bench.crossing(hits, gap=rng.choice((0, 0, 0, 1)), note='random')
        await bench.drain()
    bench.finish()


@cocotb.test()
async def test_random_entries(dut):
    bench = IdentBench(dut, 12)
    await bench.setup()
    rng = bench.rng
    await bench.load_table(random_entries(rng))
    for k in range(80):
        seeds = rng.sample(range(224), rng.choice((1, 3, 6, 12)))
        await bench.crossing(targeted(rng, bench.geom, seeds, noise=rng.choice((0, 0.02, 0.2))),
                             note='random entries')
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_corners(dut):
    bench = IdentBench(dut, 13)
    await bench.setup()
    rng = bench.rng
    await bench.load_table(geometry.fixed())
    geom = bench.geom

    # every seed and every station hit, then full M3 with sparse others
    for bank in (0, 1):
        await bench.crossing((1 << 896) - 1, bank=bank, note='all hit')
    await bench.crossing(set_bits(0, 1, range(224)) | set_bits(0, 2, range(224))
                         | set_bits(0, 3, range(224)), bank=1, note='all but M2')

    # boundary seeds with two neighbours hit
    for s in boundary_seeds(geom)[:24]:
        await bench.crossing(two_neighbours(rng, geom, s), note=f'boundary seed {s}')

    # zero, one and several neighbours per station
    for s in rng.sample(range(224), 30):
        await bench.crossing(targeted(rng, geom, [s]), note=f'neighbours of {s}')

    # cap and cap + 1 in both modes
    for cap in range(1, 13):
        bench.banks = [dict(coinc=0, cap=cap), dict(coinc=1, cap=13 - cap)]
        await bench.drain()
        bench.apply_banks()
        for bank in (0, 1):
            limit = bench.banks[bank]['cap']
            for n in (limit, limit + 1):
                seeds = rng.sample(range(224), n)
                await bench.crossing(central_only(seeds), bank=bank, note=f'cap {limit} n {n}')

    # sync errors between good crossings
    bench.banks = [dict(coinc=0, cap=12), dict(coinc=1, cap=12)]
    await bench.drain()
    bench.apply_banks()
    for k in range(20):
        seeds = rng.sample(range(224), rng.randrange(1, 8))
        await bench.crossing(central_only(seeds), sync_err=(k % 3 == 1), note='sync')
    await bench.crossing((1 << 896) - 1, sync_err=True, note='sync all hit')
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = IdentBench(dut, 14)
    await bench.setup()
    rng = bench.rng
    await bench.load_table(geometry.generate(rng))
    for k in range(6):
        hits = targeted(rng, bench.geom, rng.sample(range(224), 6))
        await bench.crossing(hits, note='before reset')
    await bench.crossing(targeted(rng, bench.geom, rng.sample(range(224), 6)), note='cut by reset')
    bench.expected.clear()
    bench.dut.align_ident_valid.value = 0
    await bench.reset(4, ['ident_disp_valid'])

    # table write in the first cycle after reset, then traffic again
    await bench.load_table(geometry.generate(rng))
    for k in range(20):
        hits = targeted(rng, bench.geom, rng.sample(range(224), 6))
        await bench.crossing(hits, note='after reset')
    await bench.drain()
    bench.finish()
