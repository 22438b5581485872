# =============================================================================
# test_gather.py
# Pad-map gatherer testbench
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import vmt_algo as algo
import vmt_geometry as geometry
import vmt_pack as pack
from vmt_bench import Bench
from vmt_gather_model import GatherModel, NUM_SLOTS, PAIRED_LANES

DEADLINE_D = 4
ABORT_SETTLE = 2
FLAG_DELAY = 2


# =============================================================================
# Crossings
# =============================================================================

class Crossing:
    def __init__(self, ident, order, t, latency):
        self.id = ident
        self.order = order
        self.t = t
        self.d = t + latency - DEADLINE_D
        self.slots = []
        self.written = 0
        self.dropped = False
        self.aborted = False
        self.waiting_expected = None

    def is_open(self, cycle):
        return self.t + 2 <= cycle <= self.d - 1


def make_candidates(rng, g, half, count):
    seeds = sorted(rng.sample(range(224), count))
    cands = []
    for s in seeds:
        entry = g.nbr[s]
        sides = [(t, 2 if right else 1) for t, right in entry.m2_sectors()]
        m2, side = rng.choice([(s, 0)] + sides)
        cands.append(algo.Cand(s, m2, rng.choice([s] + entry.mask_sectors()),
                               rng.choice([s] + entry.mask_sectors()), side))
    lanes, sectors = algo.crossing_requests(g, cands, half)
    fields = []
    for cand, need in zip(cands, sectors):
        sector = []
        m1_lane = []
        geo = []
        for j in range(4):
            if need['m1'][j] is None:
                sector.append(rng.choice((0xFF, rng.randrange(256))))
                m1_lane.append(rng.randrange(4))
                geo.append(rng.getrandbits(22))
            else:
                sector.append(need['m1'][j][0])
                m1_lane.append(need['m1'][j][1])
                geo.append(pack.geo_word(g.geo[need['m1'][j][0]]))
        for s in (need['m2'], need['m3'], need['m4'], need['m5']):
            sector.append(s)
            geo.append(pack.geo_word(g.geo[s]))
        m1_valid = sum(1 << j for j in range(4) if need['m1'][j] is not None)
        fields.append(dict(sector=sector, m1_lane=m1_lane, m1_valid=m1_valid, geo=geo))
    return fields, lanes


# =============================================================================
# Bench
# =============================================================================

class GatherBench(Bench):
    def __init__(self, dut, seed, ready_rate=0.8, error_rate=0.3, missing_rate=0.1,
                 late_rate=0.1, beat_rate=0.9):
        super().__init__(dut, 'gather')
        self.rng = random.Random(seed)
        self.half = self.rng.randrange(2)
        self.model = GatherModel(self.half)
        self.geom = geometry.generate(self.rng)
        self.ready_rate = ready_rate
        self.error_rate = error_rate
        self.missing_rate = missing_rate
        self.late_rate = late_rate
        self.beat_rate = beat_rate
        self.edges = {}
        self.crossings = []
        self.queue = []
        self.writing = None
        self.lane_items = [[] for _ in range(8)]
        self.free_seen = 0
        self.written_at = {}
        self.released = {}
        self.loads = 0
        self.load_delays = []
        self.most_held = 0
        self.counts = {'mismatch': 0, 'late': 0, 'waiting': 0, 'aborts': 0}

    async def setup(self):
        await self.start({'regs_gath_half': self.half, 'disp_gath_wr_valid': 0,
                          'disp_gath_wr_slot': 0, 'disp_gath_wr_cand': 0, 'rep_valid': 0,
                          'rep_data': 0, 'dec_gath_open': 0, 'dec_gath_abort_valid': 0,
                          'dec_gath_abort_id': 0, 'pool_gath_ready': 0})

    # ------------------------------------------------------------------
    # Stimulus planning
    # ------------------------------------------------------------------
    def add_crossing(self, ident, t, latency, count):
        crossing = Crossing(ident, len(self.crossings), t, latency)
        fields, lanes = make_candidates(self.rng, self.geom, self.half, count)
        crossing.fields = fields
        crossing.lanes = lanes
        self.crossings.append(crossing)
        self.queue.append(crossing)

    def plan_replies(self, crossing, cycle):
        rng = self.rng
        round_trip = rng.randrange(4, 30)
        for lane, sectors in enumerate(crossing.lanes):
            for sector in sectors:
                width = 32 if lane < PAIRED_LANES else 16
                pads = rng.getrandbits(width)
                ready = cycle + round_trip + rng.randrange(20)
                if rng.random() < self.missing_rate:
                    continue
                if rng.random() < self.late_rate:
                    ready = crossing.d + rng.randrange(-2, 6)
                edge = self.edges.get(crossing.order)
                if edge is not None and edge[0] == lane:
                    ready = crossing.d + edge[1]
                self.enqueue(lane, ready, crossing.id, sector, pads)
                if rng.random() < self.error_rate:
                    self.inject(crossing, lane, sector, pads, ready)

    def enqueue(self, lane, ready, ident, sector, pads):
        if lane < PAIRED_LANES:
            beats = [(ident, sector, pads & 0xFFFF), (ident, sector, pads >> 16)]
        else:
            beats = [(ident, sector, pads & 0xFFFF)]
        self.lane_items[lane].append([ready, beats])

    def inject(self, crossing, lane, sector, pads, ready):
        rng = self.rng
        kind = rng.choice(('duplicate', 'sector', 'identifier', 'half', 'split', 'lane'))
        ready += rng.randrange(-3, 15)
        if kind == 'duplicate':
            self.enqueue(lane, ready + 5, crossing.id, sector, pads)
        elif kind == 'sector':
            self.enqueue(lane, ready, crossing.id, (sector & 0x100) | rng.randrange(224), pads)
        elif kind == 'identifier':
            self.enqueue(lane, ready, rng.randrange(128), sector, pads)
        elif kind == 'half':
            self.enqueue(lane, ready, crossing.id, sector ^ 0x100, pads)
        elif kind == 'lane':
            self.enqueue(rng.randrange(8), ready, crossing.id, sector, rng.getrandbits(32))
        elif lane < PAIRED_LANES:
            # a low half whose partner never comes, ahead of the good reply
            wrong = rng.choice(((crossing.id, rng.randrange(512)), (rng.randrange(128), sector)))
            self.lane_items[lane].append([ready - 1, [(wrong[0], wrong[1], rng.getrandbits(16))]])

    # ------------------------------------------------------------------
    # One cycle of drive
    # ------------------------------------------------------------------
    def drive(self, cycle):
        rng = self.rng
        dut = self.dut
        open_bits = 0
        for crossing in self.crossings:
            if crossing.is_open(cycle):
                open_bits |= 1 << crossing.id
        dut.dec_gath_open.value = open_bits
        self.open_now = open_bits

        # abort at the deadline when anything of the crossing is left
        abort = None
        for crossing in self.crossings:
            if crossing.d == cycle and not crossing.aborted:
                left = any(slot.id == crossing.id for slot in self.model.slots.values())
                unfinished = crossing.written < len(crossing.fields) and not crossing.dropped
                if left or unfinished or rng.random() < 0.1:
                    abort = crossing
        dut.dec_gath_abort_valid.value = int(abort is not None)
        dut.dec_gath_abort_id.value = abort.id if abort else rng.randrange(128)
        self.abort_now = abort

        # dispatcher
        write = None
        if self.writing is None and self.queue:
            head = self.queue[0]
            need = len(head.fields)
            if cycle + need + 2 >= head.d:
                head.dropped = True
                self.queue.pop(0)
            elif cycle >= head.t + 12 and len(self.free_slots()) >= need:
                self.writing = self.queue.pop(0)
        if self.writing is not None:
            crossing = self.writing
            if cycle >= crossing.d:
                self.writing = None
            else:
                slot = rng.choice(self.free_slots())
                fields = dict(crossing.fields[crossing.written], id=crossing.id,
                              bank=rng.randrange(2), lut_bank=rng.randrange(2))
                write = (slot, crossing, fields)
                crossing.written += 1
                if crossing.written == len(crossing.fields):
                    self.writing = None
                    self.plan_replies(crossing, cycle)
        dut.disp_gath_wr_valid.value = int(write is not None)
        if write:
            dut.disp_gath_wr_slot.value = write[0]
            dut.disp_gath_wr_cand.value = pack.SLOT_CAND.pack(**write[2])
        else:
            dut.disp_gath_wr_slot.value = rng.randrange(NUM_SLOTS)
            dut.disp_gath_wr_cand.value = rng.getrandbits(pack.SLOT_CAND.width)
        self.write_now = write

        # reply beats, one item at a time per lane
        valid = 0
        data = 0
        beats = []
        for lane in range(8):
            items = self.lane_items[lane]
            current = [item for item in items if item[0] is None]
            if not current:
                ready = [item for item in items if item[0] <= cycle]
                if ready and rng.random() < self.beat_rate:
                    current = [min(ready, key=lambda item: item[0])]
                    current[0][0] = None
            if current and rng.random() < self.beat_rate:
                item = current[0]
                ident, sector, pads = item[1].pop(0)
                if not item[1]:
                    items.remove(item)
                valid |= 1 << lane
                data |= pack.REPLY.pack(id=ident, sector=sector, pads=pads) << (32 * lane)
                beats.append((lane, ident, sector, pads))
            else:
                data |= rng.getrandbits(32) << (32 * lane)
        dut.rep_valid.value = valid
        dut.rep_data.value = data
        self.beats_now = beats

        self.ready_now = int(rng.random() < self.ready_rate)
        dut.pool_gath_ready.value = self.ready_now

    def free_slots(self):
        return [n for n in range(NUM_SLOTS)
                if (self.free_seen >> n) & 1 and n not in self.model.slots
                and n not in self.written_at]

    # ------------------------------------------------------------------
    # One cycle of model and checks
    # ------------------------------------------------------------------
    def step(self, cycle):
        model = self.model

        def is_open(ident):
            return (self.open_now >> ident) & 1 == 1

        if self.write_now:
            slot, crossing, fields = self.write_now
            model.write(slot, crossing.order, fields)
            self.written_at[slot] = cycle
            self.released.pop(slot, None)
        for lane, ident, sector, pads in self.beats_now:
            model.beat(lane, ident, sector, pads, cycle, is_open)

        # load
        valid = self.read('gath_pool_valid')
        if valid and self.ready_now:
            self.check_load(cycle, pack.ENG_CAND.unpack(self.read('gath_pool_cand')))

        # deadline snapshot of waiting slots, counting replies up to d - 1
        for crossing in self.crossings:
            if crossing.d == cycle + 1:
                crossing.waiting_expected = model.waiting(crossing.id)

        if self.abort_now:
            crossing = self.abort_now
            crossing.aborted = True
            self.counts['aborts'] += 1
            for slot in model.abort(crossing.id):
                self.released[slot] = cycle + ABORT_SETTLE
                self.written_at.pop(slot, None)
            if self.writing is crossing:
                self.writing = None

        # flags two cycles after the reply
        mismatch, late = model.flags(cycle - FLAG_DELAY)
        model.forget(cycle - FLAG_DELAY)
        seen_mismatch = self.read('gath_dec_mismatch')
        seen_late = self.read('gath_all_late')
        self.counts['mismatch'] += bin(mismatch).count('1')
        self.counts['late'] += bin(late).count('1')
        if seen_mismatch != mismatch or seen_late != late:
            self.check(f'reply flags for replies of cycle {cycle - FLAG_DELAY}',
                       {'mismatch ids': bits(mismatch), 'late lanes': bits(late)},
                       {'mismatch ids': bits(seen_mismatch), 'late lanes': bits(seen_late)},
                       self.recent_beats(cycle - FLAG_DELAY))
        else:
            self.checks += 1

        waiting = self.read('gath_dec_waiting')
        for crossing in self.crossings:
            if crossing.d + 1 == cycle:
                self.counts['waiting'] += int(crossing.waiting_expected)
                self.check(f'gath_dec_waiting of crossing {crossing.id} in d + 1',
                           int(crossing.waiting_expected), (waiting >> crossing.id) & 1,
                           f'deadline {crossing.d}, slots {self.slot_summary(crossing.id)}')

        # slot free flags
        free = self.read('gath_disp_free')
        for slot, when in self.written_at.items():
            if cycle > when and (free >> slot) & 1:
                self.fail(f'slot {slot} free while it holds a candidate',
                          f'written in cycle {when}')
        for slot, when in list(self.released.items()):
            if cycle >= when and slot not in self.model.slots:
                self.check(f'slot {slot} free after abort', 1, (free >> slot) & 1)
                del self.released[slot]
        self.free_seen = free
        self.most_held = max(self.most_held, len(self.model.slots))
        self.history.append((cycle, list(self.beats_now)))
        self.history = self.history[-8:]

    def check_load(self, cycle, seen):
        model = self.model
        for crossing in self.crossings:
            gone = crossing.aborted and crossing.d + ABORT_SETTLE <= cycle
            if gone and crossing.id == seen['id']:
                self.fail(f'load of crossing {crossing.id} after its abort in cycle {crossing.d}',
                          str(seen))
                return
        candidates = sorted(model.complete_slots(), key=lambda slot: (slot.order, slot.number))
        match = None
        for slot in candidates:
            if same_load(slot.engine_fields(), seen):
                match = slot
                break
        if match is None:
            if any(c.aborted and c.id == seen['id'] for c in self.crossings):
                self.checks += 1
                return
            oldest = model.oldest_complete()
            self.fail('load matches no complete slot',
                      f'expected {oldest.engine_fields() if oldest else "no load"}\n'
                      f'    seen: {seen}')
            same = [slot for slot in candidates if slot.id == seen['id']]
            if same:
                model.take(same[0].number)
                self.written_at.pop(same[0].number, None)
            return
        passed = [slot for slot in candidates
                  if (slot.order, slot.number) < (match.order, match.number)
                  and slot.complete_cycle <= match.complete_cycle]
        self.check('oldest complete slot loaded first', [],
                   [f'slot {slot.number} id {slot.id} complete in {slot.complete_cycle}'
                    for slot in passed],
                   f'loaded slot {match.number} id {match.id} complete in {match.complete_cycle}')
        model.take(match.number)
        self.written_at.pop(match.number, None)
        self.loads += 1
        self.load_delays.append(cycle - match.complete_cycle)

    def slot_summary(self, ident):
        return [(slot.number, sorted(slot.wants), sorted(slot.pads))
                for slot in self.model.slots.values() if slot.id == ident]

    def recent_beats(self, cycle):
        return [f'cycle {c}: ' + ', '.join(f'lane {b[0]} id {b[1]} sector {b[2]:#x}' for b in beats)
                for c, beats in self.history if cycle - 6 <= c <= cycle and beats]

    async def run(self, cycles):
        self.history = []
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            cycle = self.cycle
            self.drive(cycle)
            await self.settle()
            self.step(cycle)

    def finish_checks(self):
        self.check('complete slots never loaded', [],
                   [slot.number for slot in self.model.complete_slots()])
        self.check('slots still held at the end', [],
                   [(n, slot.id, sorted(slot.wants), sorted(slot.pads))
                    for n, slot in self.model.slots.items()])
        self.dut._log.info('%d loads, at most %d slots held, load after completion %s cycles, '
                           'events %s', self.loads, self.most_held,
                           f'{min(self.load_delays)} to {max(self.load_delays)}'
                           if self.load_delays else 'none', self.counts)


def bits(value):
    return [k for k in range(value.bit_length()) if (value >> k) & 1]


def same_load(expected, seen):
    for name, value in expected.items():
        if isinstance(value, list):
            if any(v is not None and v != s for v, s in zip(value, seen[name])):
                return False
        elif value != seen[name]:
            return False
    return True


# =============================================================================
# Tests
# =============================================================================

async def traffic(bench, crossings, spacing=10, latency=120, count=(1, 6), tail=300):
    rng = bench.rng
    ident = rng.randrange(128)
    t = 20
    for k in range(crossings):
        bench.add_crossing(ident, t, latency, rng.randrange(*count))
        ident = (ident + 1) % 128
        t += spacing * (1 + (rng.random() < 0.2))
    await bench.run(t + latency + tail)
    bench.finish_checks()
    bench.finish()


@cocotb.test()
async def test_clean(dut):
    bench = GatherBench(dut, 31, ready_rate=1.0, error_rate=0.0, missing_rate=0.0, late_rate=0.0)
    await bench.setup()
    await traffic(bench, 40)


@cocotb.test()
async def test_backpressure(dut):
    bench = GatherBench(dut, 32, ready_rate=0.3, error_rate=0.0, missing_rate=0.0, late_rate=0.0)
    await bench.setup()
    await traffic(bench, 40, spacing=20, count=(2, 9))


@cocotb.test()
async def test_reply_errors(dut):
    bench = GatherBench(dut, 33, ready_rate=0.8, error_rate=0.3, missing_rate=0.0, late_rate=0.0)
    await bench.setup()
    await traffic(bench, 50)


@cocotb.test()
async def test_missing_late_abort(dut):
    bench = GatherBench(dut, 34, ready_rate=0.7, error_rate=0.1, missing_rate=0.02, late_rate=0.03)
    await bench.setup()
    await traffic(bench, 60, latency=80)


@cocotb.test()
async def test_full_slots(dut):
    bench = GatherBench(dut, 35, ready_rate=0.3, error_rate=0.05, missing_rate=0.02, late_rate=0.0)
    await bench.setup()
    await traffic(bench, 30, spacing=40, count=(6, 13), latency=300)


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = GatherBench(dut, 36, ready_rate=0.5, error_rate=0.1, missing_rate=0.0, late_rate=0.0)
    await bench.setup()
    rng = bench.rng
    ident = 100
    for k in range(12):
        bench.add_crossing(ident + k, 20 + 10 * k, 120, rng.randrange(2, 6))
    await bench.run(150)

    # everything in flight is lost with the reset
    bench.crossings.clear()
    bench.queue.clear()
    bench.writing = None
    bench.lane_items = [[] for _ in range(8)]
    bench.written_at.clear()
    bench.released.clear()
    bench.model = GatherModel(bench.half)
    await FallingEdge(dut.clk)
    for name in ('disp_gath_wr_valid', 'rep_valid', 'dec_gath_abort_valid', 'dec_gath_open'):
        getattr(dut, name).value = 0
    await bench.reset(4, ['gath_pool_valid', 'gath_dec_mismatch', 'gath_all_late',
                          'gath_disp_free'])
    # no slot is offered in the first cycle after reset either
    await ReadOnly()
    bench.check('no slot free in the first cycle after reset', 0, bench.read('gath_disp_free'))
    await FallingEdge(dut.clk)
    await ReadOnly()
    bench.free_seen = bench.read('gath_disp_free')
    bench.check('every slot free after reset', (1 << NUM_SLOTS) - 1, bench.free_seen)

    # a slot write in the first cycle after reset, then traffic
    start = bench.cycle + 1
    for k in range(20):
        bench.add_crossing((ident + 20 + k) % 128, start - 12 + 10 * k, 120, rng.randrange(1, 6))
    await bench.run(600)
    bench.finish_checks()
    bench.finish()


@cocotb.test()
async def test_deadline_edges(dut):
    """Last reply one cycle before the deadline, in it and after it."""
    bench = GatherBench(dut, 37, ready_rate=1.0, error_rate=0.0, missing_rate=0.0, late_rate=0.0,
                        beat_rate=1.0)
    await bench.setup()
    rng = bench.rng
    cases = [(5, -1), (5, 0), (7, -1), (7, 0), (4, -2), (4, -1), (0, -2), (0, -1), (6, 1)]
    for k, (lane, offset) in enumerate(cases):
        bench.add_crossing((10 + k) % 128, 20 + 60 * k, 100, 1)
        bench.edges[k] = (lane, offset)
    await bench.run(20 + 60 * len(cases) + 300)
    waiting = [c.waiting_expected for c in bench.crossings]
    last_beat = [offset + (1 if lane < PAIRED_LANES else 0) for lane, offset in cases]
    bench.check('deadline cases exercised', [last >= 0 for last in last_beat], waiting)
    bench.finish_checks()
    bench.finish()
