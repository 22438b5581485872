# =============================================================================
# test_align.py
# Calorimeter alignment supervisor testbench
# =============================================================================

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_NS = 2.5
MAX_REPORTED = 8

LANES = 36
DEPTH = 8
XING = 10
RESTART_DELAY = 4
FRAME_GAP = 6
ID_MOD = 128
TS_MOD = 1024
ROWS = 16
WORD_BITS = 258
PAYLOAD_BITS = 256
SKEW_MAX = 70
JITTER = 2

OP_NORMAL = 0
OP_SPY = 1
OP_INJECT = 2

CORE_LANES = [6 * r + c for r in range(1, 5) for c in range(1, 5)]
ALL_LANES = (1 << LANES) - 1

# cal_cfg_t from the least significant bit
CFG_FIELDS = (('opmode', 2), ('latency', 9), ('restart_id', 7), ('eg_seed', 10),
              ('eg_hoe', 5), ('eg_iso', 12), ('jet_seed', 11), ('ht_thr', 15),
              ('cos', 176), ('sin', 176))
CFG_BITS = sum(width for _, width in CFG_FIELDS)

# cal_xing_t from the least significant bit
XING_FIELDS = (('lane_off', 1), ('injected', 1), ('resync', 1), ('sync', 1),
               ('record', 1), ('bank', 1), ('id', 7), ('release_ts', 10))

# cal_align_status_t from the least significant bit
STATUS_FIELDS = (('reading', 1), ('hunting', 1), ('injecting', 1), ('idle', 1),
                 ('last_id', 7), ('lane_err', LANES), ('lane_not_ready', LANES))


def pack(fields, values):
    word, shift = 0, 0
    for name, width in fields:
        word |= (values[name] & ((1 << width) - 1)) << shift
        shift += width
    return word


def unpack(fields, word):
    values, shift = {}, 0
    for name, width in fields:
        values[name] = (word >> shift) & ((1 << width) - 1)
        shift += width
    return values


def make_word(flag0, flag1, payload):
    return payload | (flag0 << PAYLOAD_BITS) | (flag1 << (PAYLOAD_BITS + 1))


def flag0(word):
    return (word >> PAYLOAD_BITS) & 1


def flag1(word):
    return (word >> (PAYLOAD_BITS + 1)) & 1


def is_marker(word, restart_id):
    return flag1(word) == 1 and flag0(word) == (restart_id & 1)


# =============================================================================
# Reference model
# =============================================================================

class Pop:
    def __init__(self, cycle, kind, ident, bank, latency, keep, sync):
        self.cycle = cycle
        self.latency = latency
        self.kind = kind
        self.id = ident
        self.bank = bank
        self.keep = keep
        self.sync = sync


class AlignModel:
    """Cycle model of datasheet section 4, written from its rules."""

    def __init__(self):
        self.mode = 'idle'
        self.fifo = [[] for _ in range(LANES)]
        self.overflowed = [False] * LANES
        self.last_pop = None
        self.marker_cycle = None
        self.inject_due = None
        self.ident = 0
        self.release = None
        self.resync = False
        self.row = 0
        self.last_id = 0
        self.lane_err = 0
        self.pops = []
        self.overflows = []
        self.given_up = []

    def status(self):
        return dict(reading=int(self.mode == 'read'),
                    hunting=int(self.mode in ('hunt', 'wait')),
                    injecting=int(self.mode == 'inject'),
                    idle=int(self.mode == 'idle'),
                    last_id=self.last_id, lane_err=self.lane_err)

    def step(self, cycle, inp):
        cfg = inp['cfg']
        active = inp['active']
        restart_id = cfg[active]['restart_id']
        bank = 1 - active if inp['commit_ready'] else active
        enabled = [(inp['lane_en'] >> lane) & 1 == 1 for lane in range(LANES)]
        heads = [queue[0] if queue else None for queue in self.fifo]

        out = dict(valid=0, xing=None, pop=None, lanes=[head or 0 for head in heads],
                   fetch_valid=0, fetch_row=0, commit=0, discard=0, recovery=0,
                   status=self.status())

        # lanes not ready, from the heads of this cycle
        not_ready = 0
        for lane in range(LANES):
            if enabled[lane] and (heads[lane] is None or (
                    self.mode in ('hunt', 'wait') and not is_marker(heads[lane], restart_id))):
                not_ready |= 1 << lane
        out['status']['lane_not_ready'] = not_ready

        for lane in range(LANES):
            if not enabled[lane]:
                self.fifo[lane] = []
                self.overflowed[lane] = False

        if not inp['enable']:
            self.flush()
            self.mode = 'idle'
        elif self.mode in ('idle', 'hunt', 'wait') and cfg[active]['opmode'] == OP_INJECT:
            self.flush()
            self.mode = 'inject'
            self.ident = restart_id
            self.inject_due = cycle + XING
            self.resync = True
            self.fetch(out, first=True)
        else:
            if self.mode == 'idle':
                self.mode = 'hunt'
            if self.mode == 'hunt':
                self.resync = True
                self.hunt(cycle, inp, enabled, restart_id)
            elif self.mode == 'wait':
                due = self.marker_cycle + RESTART_DELAY
                if self.last_pop is not None:
                    due = max(due, self.last_pop + XING)
                if cycle == due:
                    self.link_pop(cycle, inp, out, enabled, bank, restart=True)
                else:
                    self.store(cycle, inp, enabled)
            elif self.mode == 'read':
                assert cycle <= self.last_pop + XING, 'model missed a read pop'
                if cycle == self.last_pop + XING:
                    self.link_pop(cycle, inp, out, enabled, bank, restart=False)
                else:
                    self.store(cycle, inp, enabled)
            else:
                self.flush()
                if cycle == self.inject_due:
                    self.finish_pop(cycle, inp, out, bank, self.ident, 'inject', False, 0)

        return out

    def flush(self):
        self.fifo = [[] for _ in range(LANES)]
        self.overflowed = [False] * LANES

    def fetch(self, out, first):
        out['fetch_valid'] = 1
        out['fetch_row'] = 0 if first else self.row
        self.row = (out['fetch_row'] + 1) % ROWS

    def put(self, cycle, lane, word):
        if len(self.fifo[lane]) == DEPTH:
            self.overflowed[lane] = True
            self.overflows.append((cycle, lane))
        else:
            self.fifo[lane].append(word)

    def store(self, cycle, inp, enabled):
        for lane, word in inp['words'].items():
            if enabled[lane]:
                self.put(cycle, lane, word)

    def hunt(self, cycle, inp, enabled, restart_id):
        every = all(self.fifo[lane] and is_marker(self.fifo[lane][0], restart_id)
                    for lane in range(LANES) if enabled[lane])
        for lane in range(LANES):
            if not enabled[lane]:
                continue
            queue = self.fifo[lane]
            word = inp['words'].get(lane)
            was_empty = not queue
            if queue:
                marker = is_marker(queue[0], restart_id)
                crowded = len(queue) == DEPTH and word is not None and not every
                if not marker or crowded:
                    if marker:
                        self.given_up.append((cycle, lane))
                    queue.pop(0)
                    self.overflowed[lane] = False
            if word is not None and not (was_empty and not is_marker(word, restart_id)):
                self.put(cycle, lane, word)
        if every:
            self.marker_cycle = cycle
            self.mode = 'wait'

    def link_pop(self, cycle, inp, out, enabled, bank, restart):
        cfg = inp['cfg'][bank]
        ident = cfg['restart_id'] if restart else self.ident
        at_restart = ident == cfg['restart_id']
        # a restart pop in error keeps no marker
        near = not restart and (at_restart or (ident + 1) % ID_MOD == cfg['restart_id'])
        errors = 0
        for lane in range(LANES):
            if not enabled[lane]:
                continue
            queue = self.fifo[lane]
            if (not queue or self.overflowed[lane] or flag0(queue[0]) != ident & 1
                    or flag1(queue[0]) != int(at_restart)):
                errors |= 1 << lane
        for lane in range(LANES):
            if not enabled[lane]:
                continue
            queue = self.fifo[lane]
            self.overflowed[lane] = False
            if queue and not (errors and flag1(queue[0]) and near):
                queue.pop(0)
            word = inp['words'].get(lane)
            if word is not None:
                self.put(cycle, lane, word)
        self.finish_pop(cycle, inp, out, bank, ident, 'restart' if restart else 'read',
                        errors != 0, errors)

    def finish_pop(self, cycle, inp, out, bank, ident, kind, sync, errors):
        cfg = inp['cfg'][bank]
        latency = cfg['latency']
        injected = kind == 'inject'
        keep = self.release is None or cycle + latency >= self.release + FRAME_GAP
        lane_off = any(not (inp['lane_en'] >> lane) & 1 for lane in CORE_LANES)
        out['valid'] = int(keep)
        out['xing'] = dict(release_ts=(inp['stamp'] + latency) % TS_MOD, id=ident, bank=bank,
                           record=int(cfg['opmode'] == OP_SPY and not injected),
                           sync=int(sync), resync=int(self.resync), injected=int(injected),
                           lane_off=int(lane_off))
        out['commit'] = int(inp['commit_ready'])
        out['discard'] = int(not keep)
        out['recovery'] = int(sync and cfg['opmode'] != OP_INJECT)
        out['pop'] = Pop(cycle, kind, ident, bank, latency, keep, sync)
        self.pops.append(out['pop'])

        self.last_pop = cycle
        self.ident = (ident + 1) % ID_MOD
        if keep:
            self.release = cycle + latency
            self.last_id = ident
            self.resync = False
        else:
            self.resync = True
        if sync:
            self.lane_err = errors

        if cfg['opmode'] == OP_INJECT:
            self.mode = 'inject'
            self.inject_due = cycle + XING
            if not injected:
                self.resync = True
            self.fetch(out, first=not injected)
        elif injected or sync:
            self.mode = 'hunt'
        else:
            self.mode = 'read'


# =============================================================================
# Front end traffic
# =============================================================================

class Traffic:
    """Lane words by cycle, one crossing at a time."""

    def __init__(self, rng):
        self.rng = rng
        self.words = {}
        self.where = {}
        self.crossings = []

    def put(self, cycle, lane, word):
        while lane in self.words.setdefault(cycle, {}):
            cycle += 1
        self.words[cycle][lane] = word
        return cycle

    def crossing(self, base, ident, restart_id, offsets, jitter=JITTER, lanes=range(LANES)):
        serial = len(self.crossings)
        self.crossings.append(dict(base=base, id=ident, restart_id=restart_id))
        for lane in lanes:
            cycle = base + offsets[lane] + self.rng.randint(-jitter, jitter)
            word = make_word(ident & 1, int(ident == restart_id),
                             self.rng.getrandbits(PAYLOAD_BITS))
            self.where[(serial, lane)] = self.put(cycle, lane, word)
        return serial

    def stream(self, base, count, first_id, restart_id, offsets, jitter=JITTER):
        return [self.crossing(base + XING * n, (first_id + n) % ID_MOD, restart_id, offsets,
                              jitter) for n in range(count)]

    def arrival(self, serial, lane):
        return self.where[(serial, lane)]

    def last_arrival(self, serial, lanes=range(LANES)):
        return max(self.where[(serial, lane)] for lane in lanes)

    def drop(self, serial, lane):
        del self.words[self.where.pop((serial, lane))][lane]

    def flip(self, serial, lane):
        cycle = self.where[(serial, lane)]
        self.words[cycle][lane] ^= 1 << PAYLOAD_BITS

    def burst(self, cycle, lane, count):
        for n in range(count):
            word = make_word(self.rng.randrange(2), 0, self.rng.getrandbits(PAYLOAD_BITS))
            self.put(cycle + n, lane, word)

    def junk(self, lanes, first, last, rate=0.3):
        for cycle in range(first, last):
            for lane in lanes:
                if self.rng.random() < rate and lane not in self.words.get(cycle, {}):
                    word = make_word(self.rng.randrange(2), self.rng.randrange(2),
                                     self.rng.getrandbits(PAYLOAD_BITS))
                    self.words.setdefault(cycle, {})[lane] = word


def skewed_offsets(rng, lead_lane=None, lag_lane=None, spread=SKEW_MAX - 2 * JITTER):
    offsets = [rng.randint(0, spread) for _ in range(LANES)]
    if lead_lane is not None:
        offsets[lead_lane] = 0
    if lag_lane is not None:
        offsets[lag_lane] = spread
    return offsets


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Drives the unit on falling edges and checks every cycle against the model."""

    def __init__(self, dut, seed, restart_id=None, latency=200):
        self.dut = dut
        self.rng = random.Random(seed)
        self.traffic = Traffic(self.rng)
        self.model = AlignModel()
        self.cycle = 0
        self.checks = 0
        self.errors = []
        self.actions = {}
        self.restart_id = self.rng.randrange(ID_MOD) if restart_id is None else restart_id
        bank = dict(opmode=OP_NORMAL, latency=latency, restart_id=self.restart_id)
        self.cfg = [self.filled(bank), self.filled(bank)]
        self.active = 0
        self.commit_ready = 0
        self.enable = 0
        self.lane_en = ALL_LANES
        self.stamp = self.rng.randrange(TS_MOD)
        self.lane_data = [0] * LANES
        self.seen = []
        self.commits = []
        self.driven_cfg = None

    def filled(self, bank):
        values = {name: self.rng.getrandbits(width) for name, width in CFG_FIELDS}
        values.update(bank)
        return values

    # ------------------------------------------------------------------
    # Register file stand-in
    # ------------------------------------------------------------------
    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def request_commit(self, **changes):
        standby = 1 - self.active
        values = dict(self.cfg[self.active])
        values.update(changes)
        self.cfg[standby] = self.filled(values)
        for name in ('opmode', 'latency', 'restart_id'):
            self.cfg[standby][name] = values[name]
        self.commit_ready = 1

    def apply_commit(self, out):
        popped = out['pop'] is not None
        stopped = out['status']['idle'] or out['status']['hunting']
        if self.commit_ready and (popped or stopped):
            self.commits.append((self.cycle, popped))
            self.active = 1 - self.active
            self.commit_ready = 0

    # ------------------------------------------------------------------
    # Running
    # ------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.lane_valid.value = 0
        dut.lane_data.value = 0
        self.drive_regs()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_regs(self):
        dut = self.dut
        dut.regs_align_enable.value = self.enable
        dut.regs_align_lane_en.value = self.lane_en
        cfg = pack(CFG_FIELDS, self.cfg[0]) | (pack(CFG_FIELDS, self.cfg[1]) << CFG_BITS)
        if cfg != self.driven_cfg:
            dut.regs_align_cfg.value = cfg
            self.driven_cfg = cfg
        dut.regs_align_active_bank.value = self.active
        dut.regs_align_commit_ready.value = self.commit_ready
        dut.stamp.value = self.stamp

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for action in self.actions.pop(self.cycle, []):
                action()
            words = self.traffic.words.get(self.cycle, {})
            valid = 0
            for lane, word in words.items():
                valid |= 1 << lane
                self.lane_data[lane] = word
            dut.lane_valid.value = valid
            if words:
                dut.lane_data.value = sum(word << (WORD_BITS * lane)
                                          for lane, word in enumerate(self.lane_data))
            self.drive_regs()
            inp = dict(enable=self.enable, lane_en=self.lane_en, cfg=[dict(c) for c in self.cfg],
                       active=self.active, commit_ready=self.commit_ready, stamp=self.stamp,
                       words=dict(words))
            await ReadOnly()
            out = self.model.step(self.cycle, inp)
            self.compare(out)
            self.apply_commit(out)
            self.cycle += 1
            self.stamp = (self.stamp + 1) % TS_MOD

    def read(self, name):
        return int(getattr(self.dut, name).value)

    def compare(self, out):
        valid = self.read('align_xing_valid')
        self.check('align_xing_valid', out['valid'], valid)
        if out['valid'] and valid:
            self.check('align_xing', out['xing'], unpack(XING_FIELDS, self.read('align_xing')))
        if out['pop'] is not None:
            lanes = self.read('align_lanes')
            seen = [(lanes >> (WORD_BITS * lane)) & ((1 << WORD_BITS) - 1)
                    for lane in range(LANES)]
            for lane in range(LANES):
                self.check(f'align_lanes[{lane}]', hex(out['lanes'][lane]), hex(seen[lane]))
        fetch = self.read('align_spy_fetch_valid')
        self.check('align_spy_fetch_valid', out['fetch_valid'], fetch)
        if out['fetch_valid'] and fetch:
            self.check('align_spy_fetch_row', out['fetch_row'], self.read('align_spy_fetch_row'))
        event = self.read('align_regs_event')
        self.check('align_regs_event', (out['recovery'], out['discard'], out['commit']),
                   ((event >> 2) & 1, (event >> 1) & 1, event & 1))
        status = unpack(STATUS_FIELDS, self.read('align_regs_status'))
        self.check('align_regs_status', out['status'], status)
        self.seen.append(dict(cycle=self.cycle, valid=valid, fetch=fetch, status=status,
                              row=self.read('align_spy_fetch_row'), event=event,
                              xing=unpack(XING_FIELDS, self.read('align_xing'))))

    def check(self, what, expected, seen):
        self.checks += 1
        if expected != seen:
            self.fail(what, f'expected {expected}, seen {seen}')

    def fail(self, what, detail=''):
        message = f'cycle {self.cycle}: {what}: {detail}'
        self.errors.append(message)
        if len(self.errors) <= MAX_REPORTED:
            self.dut._log.error(message)

    def expect(self, what, condition, detail=''):
        self.checks += 1
        if not condition:
            self.fail(what, detail)

    def finish(self):
        self.dut._log.info('%d checks, %d errors, %d pops, %d commits', self.checks,
                           len(self.errors), len(self.model.pops), len(self.commits))
        assert self.checks > 0, 'no check ran'
        assert not self.errors, '\n'.join(self.errors[:MAX_REPORTED])

    # ------------------------------------------------------------------
    # Views of the run
    # ------------------------------------------------------------------
    def kept(self):
        return [row for row in self.seen if row['valid']]

    def pops_after(self, cycle):
        return [pop for pop in self.model.pops if pop.cycle > cycle]

    def set_enable(self, value):
        self.enable = value


# =============================================================================
# Helpers for directed cases
# =============================================================================

def first_id_for(restart_id, lead):
    """Front end identifier that reaches RESTART_ID after lead crossings."""
    return (restart_id - lead) % ID_MOD


async def started(dut, seed, offsets=None, lead=3, count=40, base=20, enable_at=5, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    offsets = offsets or skewed_offsets(bench.rng)
    serials = bench.traffic.stream(base, count, first_id_for(bench.restart_id, lead),
                                   bench.restart_id, offsets)
    bench.offsets = offsets
    bench.serials = serials
    bench.marker = serials[lead]
    bench.at(enable_at, lambda: bench.set_enable(1))
    await bench.start()
    return bench


def resume(bench, marker_at, count, offsets, restart_id=None):
    """Front end restarts its counter, the slowest marker taken in cycle marker_at."""
    restart_id = bench.restart_id if restart_id is None else restart_id
    base = marker_at - max(offsets)
    marker = bench.traffic.crossing(base, restart_id, restart_id, offsets, jitter=0)
    rest = bench.traffic.stream(base + XING, count - 1, (restart_id + 1) % ID_MOD, restart_id,
                                offsets)
    return [marker] + rest


def first_pop(bench):
    return bench.traffic.last_arrival(bench.marker) + RESTART_DELAY + 1


def restart_pop(bench, after=-1):
    pops = [pop for pop in bench.pops_after(after) if pop.kind == 'restart']
    return pops[0] if pops else None


# =============================================================================
# Tests
# =============================================================================

def start_clock(dut):
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_NS, unit='ns').start()


@cocotb.test()
async def test_first_start_and_steady(dut):
    """First start at up to 70 cycles of skew with jitter, then a pop every ten cycles."""
    start_clock(dut)
    for seed in range(4):
        bench = await started(dut, 100 + seed, count=30)
        await bench.run(bench.traffic.last_arrival(bench.serials[-1]) + XING)
        marker_taken = bench.traffic.last_arrival(bench.marker)
        pops = bench.model.pops
        kept = bench.kept()
        bench.expect('a first pop', len(kept) > 0)
        if kept:
            bench.expect('first pop five cycles after the last marker',
                         kept[0]['cycle'] == marker_taken + RESTART_DELAY + 1,
                         f"{kept[0]['cycle']} vs {marker_taken}")
            bench.expect('first pop at RESTART_ID', kept[0]['xing']['id'] == bench.restart_id)
            bench.expect('first pop RESYNC', kept[0]['xing']['resync'] == 1)
        for before, after in zip(kept, kept[1:]):
            bench.expect('steady cadence', after['cycle'] - before['cycle'] == XING)
            bench.expect('steady identifiers',
                         after['xing']['id'] == (before['xing']['id'] + 1) % ID_MOD)
            bench.expect('no RESYNC in steady reading', after['xing']['resync'] == 0)
        bench.expect('no sync error', not any(row['xing']['sync'] for row in kept))
        bench.expect('every crossing from the marker popped',
                     len(pops) == len(bench.serials) - 3, f'{len(pops)} pops')
        bench.finish()


async def fault_case(dut, seed, fault, lane_role):
    """One fault on a leading or lagging lane, then recovery at RESTART_ID."""
    rng = random.Random(seed)
    lead_lane, lag_lane = rng.sample(range(LANES), 2)
    lane = lead_lane if lane_role == 'lead' else lag_lane
    bench = Bench(dut, seed)
    offsets = skewed_offsets(bench.rng, lead_lane, lag_lane)
    # A marker comes three crossings after the start and again 128 later.
    count = 150
    serials = bench.traffic.stream(20, count, first_id_for(bench.restart_id, 3),
                                   bench.restart_id, offsets)
    victim = serials[3 + 120]
    if fault == 'flag':
        bench.traffic.flip(victim, lane)
    elif fault == 'drop':
        bench.traffic.drop(victim, lane)
    else:
        # a leading lane is near full already, a lagging one takes a burst
        start = bench.traffic.arrival(victim, lane) + 1
        bench.traffic.burst(start, lane, 2 if lane_role == 'lead' else DEPTH + 1)
    bench.at(5, lambda: bench.set_enable(1))
    await bench.start()
    await bench.run(bench.traffic.last_arrival(serials[-1]) + XING)

    pops = bench.model.pops
    errors = [pop for pop in pops if pop.sync]
    bench.expect(f'{fault} on {lane_role} lane gives a sync error', len(errors) >= 1)
    if fault == 'overflow':
        bench.expect('overflow seen', any(entry[1] == lane for entry in bench.model.overflows))
    restart = restart_pop(bench, errors[0].cycle if errors else 0)
    bench.expect('recovery restarts', restart is not None)
    if restart is not None:
        bench.expect('restart at RESTART_ID', restart.id == bench.restart_id and not restart.sync)
        later = [pop for pop in pops if pop.cycle > restart.cycle]
        bench.expect('clean after recovery', later and not any(pop.sync for pop in later))
    recoveries = sum((row['event'] >> 2) & 1 for row in bench.seen)
    bench.expect('recovery counted once', recoveries == 1, f'{recoveries}')
    bench.finish()


@cocotb.test()
async def test_flag_error(dut):
    """A flag error on a leading and on a lagging lane."""
    start_clock(dut)
    for seed, role in ((200, 'lead'), (201, 'lag')):
        await fault_case(dut, seed, 'flag', role)


@cocotb.test()
async def test_dropped_word(dut):
    """A lost word on a leading and on a lagging lane."""
    start_clock(dut)
    for seed, role in ((210, 'lead'), (211, 'lag')):
        await fault_case(dut, seed, 'drop', role)


@cocotb.test()
async def test_overflow(dut):
    """An overflow on a leading and on a lagging lane."""
    start_clock(dut)
    for seed, role in ((220, 'lead'), (221, 'lag')):
        await fault_case(dut, seed, 'overflow', role)


@cocotb.test()
async def test_largest_skew(dut):
    """Restart with the marker sets seventy cycles apart, and a marker given up beyond it."""
    start_clock(dut)
    for seed, jitter in ((300, 0), (301, JITTER)):
        bench = Bench(dut, seed)
        lead_lane, lag_lane = bench.rng.sample(range(LANES), 2)
        spread = SKEW_MAX - 2 * jitter
        offsets = skewed_offsets(bench.rng, lead_lane, lag_lane, spread)
        serials = []
        ident = first_id_for(bench.restart_id, 2)
        for n in range(20):
            serial = bench.traffic.crossing(20 + XING * n, (ident + n) % ID_MOD,
                                            bench.restart_id, offsets, jitter)
            serials.append(serial)
        marker = serials[2]
        if jitter:
            # pull the ends of the marker crossing to exactly seventy cycles
            for lane, cycle in ((lead_lane, 20 + XING * 2 - jitter),
                                (lag_lane, 20 + XING * 2 + spread + jitter)):
                old = bench.traffic.where.pop((marker, lane))
                word = bench.traffic.words[old].pop(lane)
                bench.traffic.where[(marker, lane)] = bench.traffic.put(cycle, lane, word)
        bench.at(5, lambda: bench.set_enable(1))
        await bench.start()
        await bench.run(bench.traffic.last_arrival(serials[-1]) + XING)
        lead = bench.traffic.arrival(marker, lead_lane)
        lag = bench.traffic.arrival(marker, lag_lane)
        bench.expect('seventy cycles of skew', lag - lead == SKEW_MAX, f'{lag - lead}')
        kept = bench.kept()
        bench.expect('restart at the largest skew', kept and kept[0]['cycle'] == lag + 5)
        bench.expect('no marker given up', not bench.model.given_up)
        bench.expect('no sync error', not any(row['xing']['sync'] for row in kept))
        bench.finish()

    # one crossing more of skew costs the leading marker
    bench = Bench(dut, 302)
    lead_lane, lag_lane = bench.rng.sample(range(LANES), 2)
    offsets = skewed_offsets(bench.rng, lead_lane, lag_lane, SKEW_MAX + XING)
    serials = bench.traffic.stream(20, 16, first_id_for(bench.restart_id, 2),
                                   bench.restart_id, offsets, jitter=0)
    bench.at(5, lambda: bench.set_enable(1))
    await bench.start()
    await bench.run(bench.traffic.last_arrival(serials[-1]) + XING)
    bench.expect('leading marker given up',
                 any(lane == lead_lane for _, lane in bench.model.given_up))
    bench.expect('no pop without the marker set', not bench.model.pops)
    bench.finish()


@cocotb.test()
async def test_restart_spacing(dut):
    """Restarts with the slowest marker at every offset in the ten cycles after an error pop."""
    start_clock(dut)
    offsets_seen = []
    for delay in range(XING):
        bench = Bench(dut, 400 + delay)
        offsets = skewed_offsets(bench.rng)
        serials = bench.traffic.stream(20, 7, first_id_for(bench.restart_id, 2),
                                       bench.restart_id, offsets)
        bench.traffic.flip(serials[6], bench.rng.randrange(LANES))
        bench.at(5, lambda: bench.set_enable(1))
        await bench.start()
        # first start pops the marker, then every ten cycles up to the error
        first = bench.traffic.last_arrival(serials[2]) + RESTART_DELAY + 1
        error_pop = first + 4 * XING
        restart = resume(bench, error_pop + delay, 6, offsets)[0]
        await bench.run(error_pop + delay + 6 * XING + 12)
        pops = bench.model.pops
        bench.expect('error pop where planned',
                     any(pop.cycle == error_pop and pop.sync for pop in pops))
        marker_taken = bench.traffic.last_arrival(restart)
        expected = max(marker_taken + RESTART_DELAY + 1, error_pop + XING)
        second = restart_pop(bench, error_pop)
        bench.expect('restart pop timing', second is not None and second.cycle == expected,
                     f'{second.cycle if second else None} vs {expected}')
        if second is not None:
            offsets_seen.append(second.cycle - error_pop)
        bench.finish()
    dut._log.info('restart offsets after the error pop: %s', offsets_seen)
    assert XING in offsets_seen and max(offsets_seen) > XING, offsets_seen


@cocotb.test()
async def test_release_rule(dut):
    """Latency decreases with every last digit, and a restart inside a discard window."""
    start_clock(dut)
    cases = [(200, 200 - delta) for delta in range(1, 11)] + [(200, 64), (511, 64), (80, 64)]
    for index, (before, after) in enumerate(cases):
        bench = await started(dut, 500 + index, count=90, latency=before)
        # commit the decrease between two pops of steady reading
        bench.at(200, lambda: bench.request_commit(latency=after))
        await bench.run(bench.traffic.last_arrival(bench.serials[-1]) + XING)
        switch = [cycle for cycle, popped in bench.commits if popped]
        bench.expect('commit applied at a pop', len(switch) == 1)
        discards = [pop for pop in bench.model.pops if not pop.keep]
        expected = math.ceil((before - after + FRAME_GAP) / XING) - 1
        bench.expect(f'discards for {before} to {after}', len(discards) == expected,
                     f'{len(discards)} vs {expected}')
        seen_discards = sum((row['event'] >> 1) & 1 for row in bench.seen)
        bench.expect('discard events', seen_discards == expected)
        releases = [pop.cycle + pop.latency for pop in bench.model.pops if pop.keep]
        for first, second in zip(releases, releases[1:]):
            bench.expect('six cycles between releases', second - first >= FRAME_GAP)
        kept = bench.kept()
        if discards:
            after_gap = [row for row in kept if row['cycle'] > discards[-1].cycle]
            bench.expect('RESYNC after discards', after_gap and after_gap[0]['xing']['resync'])
        bench.finish()

    # a restart pop that falls inside the window is discarded too
    bench = await started(dut, 520, count=10, latency=300)
    switch = first_pop(bench) + 2 * XING
    error_pop = switch + 4 * XING
    bench.traffic.flip(bench.serials[3 + 6], 7)
    bench.at(switch - 5, lambda: bench.request_commit(latency=64))
    resume(bench, error_pop + RESTART_DELAY + 1, 40, bench.offsets)
    await bench.run(error_pop + 40 * XING)
    bench.expect('commit at the planned pop', bench.commits and bench.commits[0][0] == switch)
    bench.expect('error pop inside the window',
                 any(pop.cycle == error_pop and pop.sync and not pop.keep
                     for pop in bench.model.pops))
    restart = restart_pop(bench, error_pop)
    bench.expect('restart inside the window', restart is not None and not restart.keep and
                 restart.cycle == error_pop + XING)
    later = [row for row in bench.kept() if restart and row['cycle'] > restart.cycle]
    bench.expect('RESYNC after the discarded restart', later and later[0]['xing']['resync'])
    bench.expect('reading resumes after the window', len(later) > 10)
    bench.finish()


@cocotb.test()
async def test_lane_enable(dut):
    """Disabled lanes carry junk and are ignored, and LANE_OFF follows the core lanes."""
    start_clock(dut)
    rng = random.Random(600)
    halo = [lane for lane in range(LANES) if lane not in CORE_LANES]
    for disabled, lane_off in ((rng.sample(halo, 3), 0), (rng.sample(CORE_LANES, 2), 1),
                               (list(range(LANES)), 1)):
        bench = Bench(dut, 601 + len(disabled))
        bench.lane_en = ALL_LANES & ~sum(1 << lane for lane in disabled)
        enabled = [lane for lane in range(LANES) if lane not in disabled]
        offsets = skewed_offsets(bench.rng)
        ident = first_id_for(bench.restart_id, 2)
        for n in range(30):
            bench.traffic.crossing(20 + XING * n, (ident + n) % ID_MOD, bench.restart_id,
                                   offsets, lanes=enabled)
        bench.traffic.junk(disabled, 0, 400)
        bench.at(5, lambda: bench.set_enable(1))
        await bench.start()
        last = 20 + 29 * XING + max(offsets) + JITTER
        await bench.run(last + XING if enabled else 400)
        kept = bench.kept()
        bench.expect('reading with lanes disabled', len(kept) >= 20, f'{len(kept)}')
        bench.expect('LANE_OFF', all(row['xing']['lane_off'] == lane_off for row in kept))
        bench.expect('no sync error', not any(row['xing']['sync'] for row in kept))
        bench.finish()


@cocotb.test()
async def test_injection(dut):
    """Entry into and exit from injection, fetch timing and row order."""
    start_clock(dut)
    # from reading: the pop that takes the inject bank is the last from the links
    bench = await started(dut, 700, count=38)
    bench.at(first_pop(bench) + 25, lambda: bench.request_commit(opmode=OP_INJECT))
    bench.at(400, lambda: bench.request_commit(opmode=OP_NORMAL))
    serials = resume(bench, 520, 30, bench.offsets)
    await bench.run(bench.traffic.last_arrival(serials[-1]) + XING)
    check_injection(bench)
    injected = [pop for pop in bench.model.pops if pop.kind == 'inject']
    bench.expect('about thirty injected pops', len(injected) >= 25, f'{len(injected)}')
    bench.expect('back to the links', any(pop.kind == 'read' for pop in
                                          bench.pops_after(injected[-1].cycle if injected else 0)))
    bench.finish()

    # from a first start with the inject bank active
    bench = Bench(dut, 701)
    bench.cfg[0]['opmode'] = OP_INJECT
    bench.at(7, lambda: bench.set_enable(1))
    bench.at(120, lambda: bench.set_enable(0))
    await bench.start()
    await bench.run(160)
    fetches = [row['cycle'] for row in bench.seen if row['fetch']]
    bench.expect('entry fetch in the first enabled cycle', fetches and fetches[0] == 7)
    kept = bench.kept()
    bench.expect('first injected pop ten cycles later', kept and kept[0]['cycle'] == 17)
    bench.expect('injected pop at RESTART_ID', kept and kept[0]['xing']['id'] == bench.restart_id)
    bench.expect('no pop after ENABLE clears', all(row['cycle'] < 121 for row in kept))
    check_injection(bench)
    bench.finish()

    # ENABLE cleared just after the entry, and a first start from the links at once
    bench = Bench(dut, 703)
    bench.cfg[0]['opmode'] = OP_INJECT
    bench.at(7, lambda: bench.set_enable(1))
    bench.at(8, lambda: bench.set_enable(0))
    bench.at(8, lambda: bench.request_commit(opmode=OP_NORMAL))
    bench.at(10, lambda: bench.set_enable(1))
    resume(bench, 10, 6, [0] * LANES)
    await bench.start()
    await bench.run(80)
    bench.expect('commit while idle', bench.commits == [(9, False)])
    kept = bench.kept()
    bench.expect('first start not held by the entry', kept and kept[0]['cycle'] == 15
                 and not kept[0]['xing']['injected'])
    bench.finish()

    # entry from hunting, after a commit in a cycle without a pop
    bench = await started(dut, 702, count=40)
    error_pop = first_pop(bench) + 7 * XING
    bench.traffic.flip(bench.serials[10], 3)
    bench.at(error_pop + 3, lambda: bench.request_commit(opmode=OP_INJECT, restart_id=5))
    await bench.run(400)
    check_injection(bench)
    bench.expect('commit while hunting', bench.commits == [(error_pop + 3, False)])
    injected = [pop for pop in bench.model.pops if pop.kind == 'inject']
    bench.expect('entry ten cycles after the commit',
                 injected and injected[0].cycle == error_pop + 4 + XING and injected[0].id == 5)
    bench.expect('injected pops', any(pop.kind == 'inject' for pop in bench.model.pops))
    bench.finish()


def check_injection(bench):
    fetches = {row['cycle']: row['row'] for row in bench.seen if row['fetch']}
    previous = None
    for pop in bench.model.pops:
        if pop.kind != 'inject':
            previous = None
            continue
        row = fetches.get(pop.cycle - XING)
        bench.expect('fetch ten cycles ahead', row is not None, f'pop {pop.cycle}')
        expected = 0 if previous is None else (previous + 1) % ROWS
        bench.expect('rows in turn', row == expected, f'pop {pop.cycle} row {row}')
        previous = row


@cocotb.test()
async def test_enable(dut):
    """ENABLE cleared between pops and set again before ten cycles have passed."""
    start_clock(dut)
    bench = await started(dut, 800, count=12)
    last = first_pop(bench) + 8 * XING
    bench.at(last + 2, lambda: bench.set_enable(0))
    bench.at(last + 4, lambda: bench.set_enable(1))
    flat = [0] * LANES
    resume(bench, last + 4, 10, flat)
    await bench.run(last + 4 + 10 * XING)
    pops = bench.model.pops
    bench.expect('last pop before the clear', any(pop.cycle == last for pop in pops))
    restart = restart_pop(bench, last)
    bench.expect('first start ten cycles after the last pop',
                 restart is not None and restart.cycle == last + XING,
                 f'{restart.cycle if restart else None}')
    idle = [row['status']['idle'] for row in bench.seen
            if row['cycle'] in range(last + 2, last + 6)]
    bench.expect('IDLE while ENABLE is clear', idle == [0, 1, 1, 0], f'{idle}')
    bench.expect('no pop while ENABLE is clear',
                 not any(pop.cycle in range(last + 1, last + 4) for pop in pops))
    bench.finish()

    # clearing ENABLE for good stops every pop
    bench = await started(dut, 801, count=20)
    stop = first_pop(bench) + 5 * XING + 3
    bench.at(stop, lambda: bench.set_enable(0))
    await bench.run(bench.traffic.last_arrival(bench.serials[-1]) + XING)
    bench.expect('no pop after the clear', all(pop.cycle < stop for pop in bench.model.pops))
    bench.expect('pops before the clear', len(bench.model.pops) == 6)
    bench.finish()


@cocotb.test()
async def test_commit(dut):
    """Commits at an error pop, while hunting, at a discarded pop, and into spy mode."""
    start_clock(dut)

    # commit at the pop that starts recovery
    bench = await started(dut, 850, count=9)
    error_pop = first_pop(bench) + 5 * XING
    bench.traffic.flip(bench.serials[3 + 5], 11)
    bench.at(error_pop - 4, lambda: bench.request_commit(latency=230))
    resume(bench, error_pop + 20, 10, bench.offsets)
    await bench.run(error_pop + 20 + 10 * XING)
    bench.expect('commit at the error pop', bench.commits == [(error_pop, True)])
    events = [row['event'] for row in bench.seen if row['cycle'] == error_pop]
    bench.expect('commit and recovery events together', events == [0b101], f'{events}')
    restart = restart_pop(bench, error_pop)
    bench.expect('restart with the new bank', restart is not None and restart.latency == 230)
    bench.finish()

    # commit while hunting moves RESTART_ID to the other parity
    bench = await started(dut, 851, count=12)
    error_pop = first_pop(bench) + 5 * XING
    new_id = (bench.restart_id + 33) % ID_MOD
    bench.traffic.flip(bench.serials[3 + 5], 20)
    bench.at(error_pop + 6, lambda: bench.request_commit(restart_id=new_id))
    resume(bench, error_pop + 90, 10, bench.offsets, restart_id=new_id)
    await bench.run(error_pop + 90 + 10 * XING)
    bench.expect('commit while hunting', bench.commits == [(error_pop + 6, False)])
    restart = restart_pop(bench, error_pop)
    bench.expect('restart at the new RESTART_ID', restart is not None and restart.id == new_id
                 and not restart.sync)
    bench.finish()

    # commit at a discarded pop, and spy recording from the links
    bench = await started(dut, 852, count=40, latency=400)
    switch = first_pop(bench) + 2 * XING
    bench.at(switch - 5, lambda: bench.request_commit(latency=100))
    bench.at(switch + 45, lambda: bench.request_commit(latency=120, opmode=OP_SPY))
    await bench.run(bench.traffic.last_arrival(bench.serials[-1]) + XING)
    bench.expect('two commits at pops', [popped for _, popped in bench.commits] == [True, True])
    second = bench.commits[1][0] if len(bench.commits) > 1 else None
    bench.expect('second commit at a discarded pop',
                 any(pop.cycle == second and not pop.keep for pop in bench.model.pops))
    records = [row['xing']['record'] for row in bench.kept() if row['cycle'] > switch + 45]
    bench.expect('spy frames record', records and all(records))
    bench.finish()


# =============================================================================
# Random run
# =============================================================================

@cocotb.test()
async def test_random(dut):
    """A few hundred random faults, commits, enable changes and skews on a fixed seed."""
    start_clock(dut)
    bench = Bench(dut, 900)
    plan = random.Random(901)
    offsets = skewed_offsets(plan)
    restart_id = bench.restart_id
    injecting = False
    cycle = 20
    cases = []
    bench.at(5, lambda: bench.set_enable(1))
    await bench.start()

    def commit_action(changes):
        def action():
            if not bench.commit_ready:
                bench.request_commit(**changes)
        return action

    def enable_action(value, lane_en=None):
        def action():
            bench.set_enable(value)
            if lane_en is not None:
                bench.lane_en = lane_en
        return action

    while len(cases) < 300:
        kind = plan.choice(('clean', 'flag', 'drop', 'burst', 'burst', 'commit', 'commit',
                            'enable', 'skew', 'inject'))
        count = plan.randint(3, 12)
        marker_at = cycle + max(offsets) + plan.randint(0, 12)
        serials = resume(bench, marker_at, count, offsets, restart_id)
        end = marker_at + XING * count
        lane = plan.randrange(LANES)
        victim = plan.choice(serials)
        if kind == 'flag':
            bench.traffic.flip(victim, lane)
        elif kind == 'drop':
            bench.traffic.drop(victim, lane)
        elif kind == 'burst':
            bench.traffic.burst(bench.traffic.arrival(victim, lane) + 1, lane,
                                plan.randint(1, DEPTH + 1))
        elif kind == 'commit':
            changes = dict(latency=plan.randint(64, 511),
                           opmode=OP_SPY if plan.random() < 0.4 else OP_NORMAL)
            if plan.random() < 0.3:
                restart_id = plan.randrange(ID_MOD)
                changes['restart_id'] = restart_id
            bench.at(plan.randint(marker_at - 30, end), commit_action(changes))
        elif kind == 'enable':
            off = plan.randint(marker_at - 40, end)
            lane_en = None
            if plan.random() < 0.3:
                lane_en = ALL_LANES & ~sum(1 << plan.randrange(LANES)
                                           for _ in range(plan.randint(0, 3)))
            bench.at(off, enable_action(0, lane_en))
            bench.at(off + plan.randint(2, 30), enable_action(1))
        elif kind == 'skew':
            offsets = skewed_offsets(plan, spread=plan.randint(0, SKEW_MAX - 2 * JITTER))
            end += SKEW_MAX + XING
        elif kind == 'inject':
            mode = OP_NORMAL if injecting else OP_INJECT
            injecting = not injecting
            bench.at(plan.randint(marker_at - 30, end), commit_action(dict(opmode=mode)))
        cases.append(kind)
        cycle = end + plan.randint(0, 20)

    await bench.run(cycle + 2 * SKEW_MAX)
    pops = bench.model.pops
    tally = {name: sum(1 for case in cases if case == name) for name in set(cases)}
    dut._log.info('cases %s', tally)
    dut._log.info('pops %d, kept %d, injected %d, sync %d, restarts %d, overflows %d',
                  len(pops), sum(pop.keep for pop in pops),
                  sum(pop.kind == 'inject' for pop in pops), sum(pop.sync for pop in pops),
                  sum(pop.kind == 'restart' for pop in pops), len(bench.model.overflows))
    bench.expect('discards seen', any(not pop.keep for pop in pops))
    bench.expect('injected pops seen', any(pop.kind == 'inject' for pop in pops))
    bench.expect('overflows seen', bench.model.overflows)
    bench.expect('commits at pops and while stopped',
                 {popped for _, popped in bench.commits} == {True, False})
    bench.finish()


@cocotb.test()
async def test_overflow_at_error_pop(dut):
    """A lane that overflows beside its kept marker, gives the marker up, and restarts clean."""
    start_clock(dut)
    bench = Bench(dut, 950)
    lead_lane, lag_lane = bench.rng.sample(range(LANES), 2)
    offsets = [bench.rng.randint(10, 60) for _ in range(LANES)]
    offsets[lead_lane] = 0
    offsets[lag_lane] = SKEW_MAX
    serials = bench.traffic.stream(20, 2 + 2 * ID_MOD + 4, first_id_for(bench.restart_id, 2),
                                   bench.restart_id, offsets, jitter=0)
    first = bench.traffic.last_arrival(serials[2]) + RESTART_DELAY + 1

    # at RESTART_ID - 1 the leading lane lost its word and holds the marker in a full FIFO
    victim = 2 + ID_MOD - 1
    error_pop = first + (ID_MOD - 1) * XING
    bench.traffic.drop(serials[victim], lead_lane)
    bench.traffic.put(bench.traffic.crossings[victim]['base'] + SKEW_MAX + 2, lead_lane,
                      make_word(0, 0, 1))
    bench.traffic.put(error_pop, lead_lane, make_word(0, 0, 2))
    bench.at(5, lambda: bench.set_enable(1))
    await bench.start()
    await bench.run(bench.traffic.last_arrival(serials[-1]) + XING)

    pops = bench.model.pops
    bench.expect('error pop planned', any(pop.cycle == error_pop and pop.sync for pop in pops))
    bench.expect('overflow in the error pop', (error_pop, lead_lane) in bench.model.overflows)
    bench.expect('marker given up', any(lane == lead_lane for _, lane in bench.model.given_up))
    restart = restart_pop(bench, error_pop)
    bench.expect('clean restart', restart is not None and not restart.sync)
    bench.finish()


@cocotb.test()
async def test_restart_pop_in_error(dut):
    """A duplicate before the marker at full skew fails the restart pop, which hunts again."""
    start_clock(dut)
    bench = Bench(dut, 960)
    lead_lane, lag_lane = bench.rng.sample(range(LANES), 2)
    offsets = [bench.rng.randint(1, SKEW_MAX - 1) for _ in range(LANES)]
    offsets[lead_lane] = 0
    offsets[lag_lane] = SKEW_MAX
    serials = bench.traffic.stream(20, 2 + 2 * ID_MOD + 4, first_id_for(bench.restart_id, 2),
                                   bench.restart_id, offsets, jitter=0)
    first = bench.traffic.last_arrival(serials[2]) + RESTART_DELAY + 1

    # the lagging lane sends its word of RESTART_ID - 1 twice
    victim = serials[2 + ID_MOD - 1]
    taken = bench.traffic.arrival(victim, lag_lane)
    bench.traffic.put(taken + 1, lag_lane, bench.traffic.words[taken][lag_lane])
    error_pop = first + ID_MOD * XING
    bench.at(5, lambda: bench.set_enable(1))
    await bench.start()
    await bench.run(bench.traffic.last_arrival(serials[-1]) + XING)

    pops = bench.model.pops
    bench.expect('error pop at RESTART_ID',
                 any(pop.cycle == error_pop and pop.sync for pop in pops))
    failed = restart_pop(bench, error_pop)
    bench.expect('restart pop in error after the ten-cycle spacing',
                 failed is not None and failed.cycle == error_pop + XING and failed.sync)
    bench.expect('leading lane overflowed in the wait',
                 any(cycle == error_pop + 5 and lane == lead_lane
                     for cycle, lane in bench.model.overflows))
    clean = restart_pop(bench, error_pop + XING)
    bench.expect('clean restart on the next markers',
                 clean is not None and clean.cycle == first + 2 * ID_MOD * XING and not clean.sync,
                 f'{clean.cycle if clean else None}')
    if clean is not None:
        after = [pop for pop in pops if pop.cycle >= clean.cycle]
        bench.expect('no SYNC after the restart',
                     after and not any(pop.sync for pop in after))
        bench.expect('at most 128 crossings lost', (clean.cycle - error_pop) // XING <= ID_MOD)
    bench.finish()
