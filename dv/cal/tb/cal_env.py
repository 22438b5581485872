# =============================================================================
# cal_env.py
# Calorimeter trigger top-level testbench environment
# =============================================================================

import math
import os
import random
from bisect import insort
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

import cal_algo
import cal_model
from cal_towers import (NUM_LANES, LANE_BITS, Towers, lane_patch, lane_words, pack_patch,
                        random_plan)

PERIOD_NS = 2.5
CROSSING  = 10
NUM_BEATS = 6
MAX_SKEW  = 70
JITTER    = 2
ID_VALUE  = 0x56434A54

# A fault can stall a test for good, for example on an APB transfer that never
# completes, so every test fails once it runs past its own length. That length
# is an allowance for bring-up and directed steps plus three times the cycles of
# the crossings the test asks for through crossings_param.
WATCHDOG_BASE     = 100000
WATCHDOG_PER_XING = 3 * CROSSING
WATCHDOG_STEP     = 1000
_watch = {'env': None, 'crossings': 0}


def value_of(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


def crossings_param(default):
    crossings = int(os.environ.get('CAL_XINGS', default))
    if _watch['env'] is not None:
        _watch['env'].watch_crossings += crossings
    else:
        _watch['crossings'] += crossings
    return crossings


# =============================================================================
# Register map
# =============================================================================

class Regs:
    ID            = 0x000
    CTRL          = 0x004
    STATUS        = 0x008
    ERR           = 0x00C
    IRQ_EN        = 0x010
    FREEZE_MASK   = 0x018
    LANE_ERR0     = 0x020
    LANE_ERR1     = 0x024
    NOT_READY0    = 0x028
    NOT_READY1    = 0x02C
    LANE_EN0      = 0x030
    LANE_EN1      = 0x034
    MODE          = 0x040
    LATENCY       = 0x048
    RESTART_ID    = 0x050
    EG_SEED       = 0x060
    EG_HOE        = 0x064
    EG_ISO        = 0x068
    JET_SEED      = 0x06C
    HT_THR        = 0x070
    CNT_FRAMES    = 0x100
    CNT_SYNC      = 0x104
    CNT_RECOVERY  = 0x108
    CNT_SATURATED = 0x10C
    CNT_EG_LOST   = 0x110
    CNT_JET_LOST  = 0x114
    CNT_DISCARD   = 0x118
    SPY_CMD       = 0x8040

    # CTRL and STATUS bits
    CTRL_ENABLE           = 1 << 0
    CTRL_COMMIT           = 1 << 1
    CTRL_FREEZE           = 1 << 3
    STATUS_READING        = 1 << 0
    STATUS_HUNTING        = 1 << 1
    STATUS_COMMIT_PENDING = 1 << 2
    STATUS_IDLE           = 1 << 4
    STATUS_ACTIVE_BANK    = 1 << 5
    STATUS_INJECTING      = 1 << 6
    STATUS_SPY_FROZEN     = 1 << 7

    # OPMODE in MODE bits 5:4
    OP_NORMAL = 0 << 4
    OP_SPY    = 1 << 4
    OP_INJECT = 2 << 4

    # spy command fields
    SPY_OUTPUT = 1 << 16
    SPY_WRITE  = 1 << 17

    @staticmethod
    def COS(j):
        return 0x080 + 4 * (j - 4)

    @staticmethod
    def SIN(j):
        return 0x0C0 + 4 * (j - 4)

    @staticmethod
    def MASK(k):
        return 0x200 + 4 * k

    @staticmethod
    def SPY_BUF(k):
        return 0x8000 + 4 * k


# frame flags
SYNC      = 0
SATURATED = 1
EG_LOST   = 2
JET_LOST  = 3
SUM_OVF   = 4
INJECTED  = 5
LANE_OFF  = 6
RESYNC    = 7
FLAG_NAMES = ('SYNC', 'SATURATED', 'EG_LOST', 'JET_LOST', 'SUM_OVF', 'INJECTED', 'LANE_OFF',
              'RESYNC')


# =============================================================================
# Frame fields
# =============================================================================

def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def decode_frame(beats):
    head = beats[0]
    sums = beats[1] if len(beats) > 1 else 0
    slots = []
    for beat in beats[2:6]:
        slots += [beat & 0xFFFFFFFF, beat >> 32]
    eg = [{'et': s & 0x3FF, 'eta': (s >> 10) & 0xF, 'phi': (s >> 14) & 0xF,
           'iso': (s >> 18) & 1, 'valid': s >> 31} for s in slots[0:4]]
    jets = [{'et': s & 0x7FFF, 'eta': (s >> 15) & 0x7, 'phi': (s >> 18) & 0x7,
             'valid': s >> 31} for s in slots[4:8]]
    return {'id': head & 0x7F, 'bank': (head >> 7) & 1, 'flags': (head >> 8) & 0xFF,
            'eg_count': (head >> 16) & 0xFF, 'jet_cnt': (head >> 24) & 0xFF,
            'et': sums & 0xFFFF, 'ht': (sums >> 16) & 0xFFFF,
            'ex': signed16((sums >> 32) & 0xFFFF), 'ey': signed16((sums >> 48) & 0xFFFF),
            'eg': eg, 'jets': jets}


def flag_text(flags):
    names = [FLAG_NAMES[bit] for bit in range(8) if (flags >> bit) & 1]
    return '|'.join(names) or '-'


def frame_text(beats):
    if not beats:
        return 'none'
    fields = decode_frame(beats)
    return ('id %d bank %d flags %s eg %d jet %d et %d ht %d ex %d ey %d'
            % (fields['id'], fields['bank'], flag_text(fields['flags']), fields['eg_count'],
               fields['jet_cnt'], fields['et'], fields['ht'], fields['ex'], fields['ey']))


def frame_differences(seen, expected):
    """Names of the frame fields that differ, for the log."""
    if len(seen) != len(expected):
        return ['length']
    a, b = decode_frame(seen), decode_frame(expected)
    names = [name for name in ('id', 'bank', 'flags', 'eg_count', 'jet_cnt', 'et', 'ht', 'ex',
                               'ey') if a[name] != b[name]]
    names += ['eg%d' % k for k in range(4) if a['eg'][k] != b['eg'][k]]
    names += ['jet%d' % k for k in range(4) if a['jets'][k] != b['jets'][k]]
    if not names and seen[0] != expected[0]:
        names.append('beat 0 reserved bits')
    return names


# =============================================================================
# Front end and tower lanes
# =============================================================================

class FrontEnd:
    """Front-end crossing counter: serial n carries identifier fe_id(n)."""

    def __init__(self, first_id=0, restart_id=0):
        self.first_id = first_id
        self.restart_id = restart_id
        self.restarts = []

    def restart(self, serial, ident):
        self.restarts.append((serial, ident))
        self.restarts.sort()

    def fe_id(self, serial):
        ident = (self.first_id + serial) % 128
        for at, value in self.restarts:
            if serial >= at:
                ident = (value + serial - at) % 128
        return ident

    def serial_of(self, ident, after):
        """First serial at or after `after` that carries identifier ident."""
        for serial in range(after, after + 256):
            if self.fe_id(serial) == ident:
                return serial
        return None


class LaneDriver:
    """36 tower lanes with phase, jitter and faults per lane and crossing.

    faults[(lane, serial)] holds a list of 'flip0', 'flip1', 'drop', 'dup' and
    ('burst', n) for n extra copies of the word. silent[lane] = (first, last)
    serials that a lane does not send. lane_jitter[lane] = (low, high), or a
    function of the serial giving it, replaces the jitter of one lane.
    """

    LOOKAHEAD = 200

    def __init__(self, towers, front_end, seed, skew=MAX_SKEW, jitter=JITTER, phases=None,
                 base=0):
        rng = random.Random(seed)
        self.towers = towers
        self.front_end = front_end
        self.rng = rng
        self.jitter = jitter
        self.base = base
        self.phases = phases or [rng.randint(jitter, skew - jitter) for _ in range(NUM_LANES)]
        self.faults = {}
        self.silent = {}
        self.lane_jitter = {}
        self.schedule = {}
        self.queued = [[] for _ in range(NUM_LANES)]
        self.next_serial = 0
        self.sent = {}

    def serial_time(self, serial):
        return self.base + CROSSING * serial

    def add_fault(self, lane, serial, kind):
        self.faults.setdefault((lane, serial), []).append(kind)

    def _generate(self, serial):
        grid = self.towers.grid(serial)
        words = lane_words(grid)
        ident = self.front_end.fe_id(serial)
        flags = ((ident & 1) << 256) | (int(ident == self.front_end.restart_id) << 257)
        arrivals = {}
        for lane in range(NUM_LANES):
            span = self.silent.get(lane)
            if span and span[0] <= serial <= span[1]:
                continue
            jitter = self.lane_jitter.get(lane, (-self.jitter, self.jitter))
            low, high = jitter(serial) if callable(jitter) else jitter
            cycle = self.serial_time(serial) + self.phases[lane] + self.rng.randint(low, high)
            word = words[lane] | flags
            kinds = self.faults.get((lane, serial), [])
            for kind in kinds:
                if kind == 'flip0':
                    word ^= 1 << 256
                elif kind == 'flip1':
                    word ^= 1 << 257
            if 'drop' in kinds:
                continue
            arrivals[lane] = self._put(cycle, lane, word)
            if 'dup' in kinds:
                self._put(cycle + 3, lane, word)
            for kind in kinds:
                if isinstance(kind, tuple) and kind[0] == 'burst':
                    for copy in range(kind[1]):
                        self._put(cycle + 1 + copy, lane, word)
        self.sent[serial] = (ident, arrivals)
        self.sent.pop(serial - 400, None)

    def _put(self, cycle, lane, word):
        while lane in self.schedule.get(cycle, {}):
            cycle += 1
        self.schedule.setdefault(cycle, {})[lane] = word
        insort(self.queued[lane], (cycle, word))
        return cycle

    def words(self, cycle):
        while self.serial_time(self.next_serial) <= cycle + self.LOOKAHEAD:
            self._generate(self.next_serial)
            self.next_serial += 1
        return self.schedule.pop(cycle, None) or {}

    def next_words(self, cycle):
        """The next word of every lane that has one, taken in this cycle or later."""
        upcoming = {}
        for lane, queue in enumerate(self.queued):
            done = 0
            while done < len(queue) and queue[done][0] < cycle:
                done += 1
            del queue[:done]
            if queue:
                upcoming[lane] = queue[0][1]
        return upcoming

    def serial_at(self, cycle):
        return (cycle - self.base) // CROSSING

    def arrival(self, serial, lane):
        entry = self.sent.get(serial)
        return entry[1].get(lane) if entry else None


def spread_phases(seed, skew=MAX_SKEW, lead=None, lag=None, jitter=JITTER):
    """Random phases with one lane at each end of the allowed skew."""
    rng = random.Random(seed)
    phases = [rng.randint(2 * jitter, skew - 2 * jitter) for _ in range(NUM_LANES)]
    lead = rng.randrange(NUM_LANES) if lead is None else lead
    lag = rng.choice([lane for lane in range(NUM_LANES) if lane != lead]) if lag is None else lag
    phases[lead] = jitter
    phases[lag] = skew - jitter
    return phases, lead, lag


# =============================================================================
# APB4 master
# =============================================================================

class ApbDriver:
    def __init__(self):
        self.queue = deque()
        self.current = None
        self.phase = 'idle'
        self.selected = True

    def submit(self, write, addr, data=0, check=True, strb=0xF, prot=0):
        item = {'write': bool(write), 'addr': addr, 'data': data, 'check': check, 'strb': strb,
                'prot': prot, 'done': Event(), 'waits': 0}
        self.queue.append(item)
        return item

    def drive(self, dut, cycle):
        if self.phase == 'idle' and self.queue:
            item = self.current = self.queue.popleft()
            self.phase = 'setup'
            item['setup'] = cycle
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(item['write'])
            dut.paddr.value = item['addr']
            dut.pwdata.value = item['data'] if item['write'] else 0
            dut.pstrb.value = item['strb'] if item['write'] else 0
            dut.pprot.value = item['prot']
        elif self.phase == 'setup':
            self.phase = 'access'
            dut.penable.value = 1
        elif self.phase == 'idle' and self.selected:
            dut.psel.value = 0
            dut.penable.value = 0
        self.selected = self.phase != 'idle'

    def abort(self):
        self.current = None
        self.phase = 'idle'
        self.selected = True

    @staticmethod
    def waits(write, addr, strb=0xF):
        """Wait states of an access: one in the spy window, unless its strobes refuse it."""
        word = (addr - Regs.SPY_BUF(0)) // 4
        in_window = addr & 3 == 0 and (0 <= word < 12 or addr == Regs.SPY_CMD)
        return int(in_window and not (write and strb != 0xF))


# =============================================================================
# Environment
# =============================================================================

class Env:
    def __init__(self, dut, seed, plan=None, restart_id=0, marker_serial=40, skew=MAX_SKEW,
                 jitter=JITTER, phases=None):
        self.dut = dut
        self.seed = seed
        self.log = dut._log
        self.rng = random.Random(seed)
        self.towers = Towers(seed, plan or random_plan())
        self.front_end = FrontEnd(first_id=(restart_id - marker_serial) % 128,
                                  restart_id=restart_id)
        self.lanes = LaneDriver(self.towers, self.front_end, seed + 1, skew=skew, jitter=jitter,
                                phases=phases)
        self.apb = ApbDriver()
        self.model = cal_model.CalModel()
        self.cycle = 0
        self.errors = []
        self.max_errors = 20
        self.rst_value = 0
        self.pending_reset = None
        self.reset_cycles = 0
        self.first_reset = True
        self.release_cycle = None
        self.trace_apb = bool(os.environ.get('CAL_TRACE_APB'))
        self.lane_slots = [0] * NUM_LANES
        self.lane_driven = False
        self.ctrl = 0

        # port handles, looked up once
        self.rst_n = dut.rst_n
        self.lane_valid = dut.lane_valid
        self.lane_data = dut.lane_data
        self.frm_valid = dut.frm_valid
        self.frm_first = dut.frm_first
        self.frm_data = dut.frm_data
        self.irq = dut.irq
        self.pready = dut.pready
        self.falling = FallingEdge(dut.clk)
        self.read_only = ReadOnly()

        # frame sink
        self.frames = []
        self.current = None
        self.last_id = None
        self.pop_index = 0
        self.frame_hooks = []
        self.cycle_hooks = []
        self.stats = {'beats': 0, 'frames': 0, 'bad_frames': 0, 'missing_beats': 0,
                      'unexpected_beats': 0, 'irq_checks': 0, 'irq_high': 0,
                      'flags': [0] * 8}
        self.watch_crossings = _watch['crossings']
        _watch['crossings'] = 0
        _watch['env'] = self
        self.check_packing()

    def error(self, text):
        self.errors.append('cycle %d: %s' % (self.cycle, text))
        if len(self.errors) <= self.max_errors:
            self.log.error('cycle %d: %s' % (self.cycle, text))

    def check_packing(self):
        """The lane word layout of the towers module against the model's."""
        rng = random.Random(self.seed + 5)
        grid = [[(rng.randrange(256), rng.randrange(256)) for _ in range(24)] for _ in range(24)]
        patches = cal_algo.lanes_from_grid(grid)
        for lane in (0, 7, 14, 21, 35):
            flag0, flag1 = lane & 1, (lane >> 1) & 1
            ours = pack_patch(lane_patch(grid, lane), flag0, flag1)
            if [tuple(t) for t in patches[lane]] != lane_patch(grid, lane):
                self.error('lane %d patch differs between testbench and model' % lane)
            if cal_algo.lane_word(patches[lane], flag0, flag1) != ours:
                self.error('lane %d word layout differs between testbench and model' % lane)

    # =========================================================================
    # Start and reset
    # =========================================================================
    async def start(self, reset_cycles=8, settle=4):
        dut = self.dut
        dut.rst_n.value = 0
        for name, value in (('psel', 0), ('penable', 0), ('pwrite', 0), ('paddr', 0),
                            ('pwdata', 0), ('pstrb', 0), ('pprot', 0), ('lane_valid', 0),
                            ('lane_data', 0)):
            getattr(dut, name).value = value
        Clock(dut.clk, PERIOD_NS, unit='ns', impl='gpi').start()
        await FallingEdge(dut.clk)
        cocotb.start_soon(self._run())
        cocotb.start_soon(self._watchdog())
        await self.cycles(reset_cycles)
        self.release_reset()
        await self.cycles(settle)

    def assert_reset(self):
        self.pending_reset = 0

    def release_reset(self):
        self.pending_reset = 1

    async def cycles(self, count):
        falling = self.falling
        for _ in range(count):
            await falling

    async def until(self, cycle):
        falling = self.falling
        while self.cycle < cycle:
            await falling

    # =========================================================================
    # Cycle watchdog
    # =========================================================================
    def cycle_bound(self):
        return WATCHDOG_BASE + WATCHDOG_PER_XING * self.watch_crossings

    async def _watchdog(self):
        try:
            while self.cycle <= self.cycle_bound():
                await Timer(WATCHDOG_STEP * PERIOD_NS, unit='ns')
            raise AssertionError('cycle watchdog: test still running after %d cycles'
                                 % self.cycle_bound())
        finally:
            if _watch['env'] is self:
                _watch['env'] = None

    # =========================================================================
    # Cycle loop
    # =========================================================================
    async def _run(self):
        dut = self.dut
        while True:
            self.cycle += 1
            cycle = self.cycle
            if cycle == 1:
                self.model.reset(cycle)
            for hook in list(self.cycle_hooks):
                hook(cycle)

            # reset pin
            if self.pending_reset is not None:
                value = self.pending_reset
                self.pending_reset = None
                self.rst_n.value = value
                if value == 0 and self.rst_value == 1:
                    self.model.reset(cycle)
                    self.apb.abort()
                    self.current = None
                    self.last_id = None
                    self.pop_index = len(self.model.pops)
                    self.first_reset = False
                    self.reset_cycles = 0
                    self.ctrl = 0
                elif value == 1 and self.rst_value == 0:
                    self.model.release(cycle)
                    self.release_cycle = cycle
                self.rst_value = value
            in_reset = self.rst_value == 0

            # tower lanes keep running through reset
            words = self.lanes.words(cycle)
            if words:
                slots = self.lane_slots
                valid = 0
                stale = False
                for lane, word in words.items():
                    valid |= 1 << lane
                    stale = stale or slots[lane] != word
                if stale:
                    self._load_lanes(cycle)
                self.lane_valid.value = valid
                self.lane_driven = True
            elif self.lane_driven:
                self.lane_valid.value = 0
                self.lane_driven = False

            # APB
            if in_reset:
                self._probe_apb(cycle)
            else:
                self.apb.drive(dut, cycle)

            await self.read_only
            self._sample(cycle, words, in_reset)

            # A failed run gains nothing by going on, and a broken frame port would hold
            # it until the watchdog, so the run ends once the error log is full.
            if len(self.errors) > self.max_errors:
                raise AssertionError('%d errors by cycle %d, first: %s'
                                     % (len(self.errors), cycle, self.errors[0]))
            await self.falling

    def _load_lanes(self, cycle):
        """Puts the next word of every lane on lane_data.

        A write of the whole lane bus costs the simulator more than the rest of a cycle,
        and a lane's bits count only with its valid, so each write loads every lane at
        once and the bus is written about once a crossing.
        """
        slots = self.lane_slots
        for lane, word in self.lanes.next_words(cycle).items():
            slots[lane] = word
        bus = 0
        for word in reversed(slots):
            bus = (bus << LANE_BITS) | word
        self.lane_data.value = bus

    def _probe_apb(self, cycle):
        """In reset a read of ID is held in its access phase, which must not complete."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = int(cycle % 4 != 0)
        dut.pwrite.value = 0
        dut.paddr.value = Regs.ID
        self.apb.selected = True

    def _sample(self, cycle, words, in_reset):
        model = self.model
        valid = value_of(self.frm_valid)
        first = value_of(self.frm_first)
        irq = value_of(self.irq)

        # frm_data only with a beat, pready only where it is checked
        data = value_of(self.frm_data) if valid != 0 else 0
        ready = value_of(self.pready) if in_reset or self.apb.phase == 'access' else None

        if in_reset:
            self.reset_cycles += 1
            expected = model.step(cycle)
            if expected is not None:
                self.error('model expects a beat in reset')
            model.irq(cycle)
            self._drain_model_errors()

            # flops that start at random see no reset edge before the first clock edge
            if self.first_reset and self.reset_cycles <= 2:
                return
            if valid != 0 or first != 0 or irq != 0 or ready != 0:
                self.error('in reset: frm_valid %s frm_first %s irq %s pready %s'
                           % (valid, first, irq, ready))
            return

        if valid is None or first is None or data is None:
            self.error('unknown value on frm_valid, frm_first or frm_data')
        if irq is None:
            self.error('unknown value on irq')

        # lane words before APB, as both land in this cycle
        if words:
            model.lane_words(cycle, words)
        self._sample_apb(cycle, ready)

        expected = model.step(cycle)
        self._score(cycle, valid, first, data, expected)

        level = model.irq(cycle)
        if level is not None:
            self.stats['irq_checks'] += 1
            self.stats['irq_high'] += int(level == 1)
            if irq != level:
                self.error('irq %s, expected %d' % (irq, level))
        self._drain_model_errors()

    def _drain_model_errors(self):
        if self.model.errors:
            for text in self.model.errors:
                self.error('model: %s' % text)
            del self.model.errors[:]

    def _sample_apb(self, cycle, ready):
        apb = self.apb
        if apb.phase != 'access':
            return
        item = apb.current
        early = self.release_cycle is not None and cycle < self.release_cycle + 3
        if ready is None:
            self.error('unknown pready in an access phase')
            return
        # a transfer that waited out the reset release is not held to the count
        waits = apb.waits(item['write'], item['addr'], item['strb'])
        item['early'] = item.get('early', False) or early
        if ready != 1:
            item['waits'] += 1
            if not item['early'] and item['waits'] > waits:
                self.error('wait state %d on %s 0x%04x' % (item['waits'], 'write' if item['write']
                                                           else 'read', item['addr']))
            return
        if not item['early'] and item['waits'] != waits:
            self.error('%s 0x%04x completed after %d wait states, expected %d'
                       % ('write' if item['write'] else 'read', item['addr'], item['waits'],
                          waits))
        item['rdata'] = value_of(self.dut.prdata)
        item['slverr'] = value_of(self.dut.pslverr)
        item['cycle'] = cycle
        apb.phase = 'idle'
        apb.current = None
        slverr, rdata = self.model.apb_access(cycle, item['write'], item['addr'],
                                              item['data'] if item['write'] else 0,
                                              item['strb'] if item['write'] else 0)
        item['expected'] = (slverr, rdata)
        kind = 'write' if item['write'] else 'read'
        if self.trace_apb:
            self.log.info('%s 0x%04x data 0x%08x pslverr %s, setup %d, expected %s'
                          % (kind, item['addr'], item['data'] if item['write'] else
                             (item['rdata'] or 0), item['slverr'], item['setup'], (slverr, rdata)))
        if item['slverr'] is None:
            self.error('unknown pslverr on %s 0x%04x' % (kind, item['addr']))
        if item['check']:
            if slverr is not None and bool(item['slverr']) != bool(slverr):
                self.error('%s 0x%04x: pslverr %s, expected %d'
                           % (kind, item['addr'], item['slverr'], int(slverr)))
            if not item['write'] and rdata is not None and not slverr:
                if item['rdata'] is None:
                    self.error('read 0x%04x: unknown prdata' % item['addr'])
                elif item['rdata'] != rdata:
                    self.error('read 0x%04x: 0x%08x, expected 0x%08x'
                               % (item['addr'], item['rdata'], rdata))
        item['done'].set()

    # =========================================================================
    # Frame sink
    # =========================================================================
    def _score(self, cycle, valid, first, data, expected):
        if expected is None:
            if valid:
                self.stats['unexpected_beats'] += 1
                self.error('unexpected beat%s 0x%016x' % (' (first)' if first else '', data or 0))
            elif first:
                self.error('frm_first without frm_valid')
            return
        exp_first, exp_data = expected
        if not valid:
            self.stats['missing_beats'] += 1
            self.error('missing beat, expected%s 0x%016x' % (' first' if exp_first else '',
                                                             exp_data))
            if self.current is not None:
                self.current['good'] = False
            return
        self.stats['beats'] += 1
        good = bool(first) == bool(exp_first) and data == exp_data
        if first:
            if self.current is not None:
                self.error('frame id %d cut short after %d beats'
                           % (self.current['beats'][0] & 0x7F, len(self.current['beats'])))
            self.current = {'cycle': cycle, 'beats': [], 'times': [], 'expected': [],
                            'good': True, 'pop': self._match_pop(data)}
        elif self.current is None:
            self.error('beat 0x%016x without a first beat' % data)
            return
        frame = self.current
        frame['beats'].append(data)
        frame['times'].append(cycle)
        frame['expected'].append(exp_data)
        frame['good'] = frame['good'] and good
        if bool(first) != bool(exp_first):
            self.error('frm_first %d on beat %d, expected %d'
                       % (first, len(frame['beats']) - 1, exp_first))
        if len(frame['beats']) == NUM_BEATS:
            self.current = None
            self._close(frame)

    def _match_pop(self, head):
        pops = self.model.pops
        while self.pop_index < len(pops):
            pop = pops[self.pop_index]
            self.pop_index += 1
            if pop['kept']:
                if pop['ident'] != head & 0x7F:
                    self.error('frame id %d where the next kept pop has id %d'
                               % (head & 0x7F, pop['ident']))
                return pop['cycle']
        self.error('frame id %d without a kept pop in the model' % (head & 0x7F))
        return None

    def _close(self, frame):
        beats = frame['beats']
        fields = decode_frame(beats)
        self.frames.append(frame)
        self.stats['frames'] += 1
        for bit in range(8):
            self.stats['flags'][bit] += (fields['flags'] >> bit) & 1
        if not frame['good']:
            self.stats['bad_frames'] += 1
            beat_pairs = ['beat %d 0x%016x/0x%016x' % (k, seen, want) for k, (seen, want)
                          in enumerate(zip(beats, frame['expected'])) if seen != want]
            self.error('frame at %d differs in %s: seen %s, expected %s (%s seen/expected)'
                       % (frame['cycle'], ', '.join(frame_differences(beats, frame['expected'])),
                          frame_text(beats), frame_text(frame['expected']),
                          ', '.join(beat_pairs)))
        if (self.last_id is not None and fields['id'] != (self.last_id + 1) % 128
                and not (fields['flags'] >> RESYNC) & 1):
            self.error('frame id %d follows %d without RESYNC' % (fields['id'], self.last_id))
        self.last_id = fields['id']
        for hook in self.frame_hooks:
            hook(frame, fields)

    # =========================================================================
    # APB access
    # =========================================================================
    async def access(self, write, addr, data=0, check=True, strb=0xF, prot=0):
        item = self.apb.submit(write, addr, data, check, strb, prot)
        await item['done'].wait()
        return item

    async def access_at(self, cycle, write, addr, data=0, check=True):
        """An access whose access cycle is the given cycle, the APB being idle then."""
        holder = {}

        def hook(now):
            if now == cycle - 1 - self.apb.waits(write, addr):
                holder['item'] = self.apb.submit(write, addr, data, check)
                self.cycle_hooks.remove(hook)
        self.cycle_hooks.append(hook)
        await self.until(cycle + 1)
        item = holder['item']
        await item['done'].wait()
        if item['cycle'] != cycle:
            self.error('access at %d instead of %d' % (item['cycle'], cycle))
        return item

    async def write(self, addr, data, check=True, strb=0xF):
        return await self.access(True, addr, data, check, strb)

    async def read(self, addr, check=True):
        return (await self.access(False, addr, 0, check))['rdata']

    async def write_expect(self, addr, data, slverr, strb=0xF):
        item = await self.write(addr, data, check=False, strb=strb)
        if bool(item['slverr']) != bool(slverr):
            self.error('write 0x%04x <- 0x%x: pslverr %s, expected %d'
                       % (addr, data, item['slverr'], slverr))
        if item['expected'][0] is not None and bool(item['expected'][0]) != bool(slverr):
            self.error('model gives pslverr %s for write 0x%04x, the datasheet %d'
                       % (item['expected'][0], addr, slverr))
        return item

    async def program(self, config):
        """Shadow registers from a dict of names, COS and SIN as lists for j = 4 to 19."""
        for name, value in config.items():
            if name in ('COS', 'SIN'):
                address = Regs.COS if name == 'COS' else Regs.SIN
                for k, coefficient in enumerate(value):
                    await self.write(address(k + 4), coefficient & 0x7FF)
            else:
                await self.write(getattr(Regs, name), value)

    async def write_ctrl(self, enable=None, freeze=None, commit=False, check=True):
        if enable is not None:
            self.ctrl = (self.ctrl & ~Regs.CTRL_ENABLE) | (Regs.CTRL_ENABLE if enable else 0)
        if freeze is not None:
            self.ctrl = (self.ctrl & ~Regs.CTRL_FREEZE) | (Regs.CTRL_FREEZE if freeze else 0)
        return await self.write(Regs.CTRL, self.ctrl | (Regs.CTRL_COMMIT if commit else 0),
                                check=check)

    async def commit(self, config=None):
        if config:
            await self.program(config)
        return await self.write_ctrl(commit=True)

    async def wait_commit(self, limit=4000, first=1):
        await self.cycles(first)
        for _ in range(limit):
            status = await self.read(Regs.STATUS)
            if status is not None and not status & Regs.STATUS_COMMIT_PENDING:
                return
            await self.cycles(4)
        self.error('COMMIT_PENDING never cleared')

    async def enable(self, on=True):
        return await self.write_ctrl(enable=on)

    async def wait_idle(self, limit=20000):
        for _ in range(limit // 8):
            status = await self.read(Regs.STATUS)
            if status is not None and status & Regs.STATUS_IDLE:
                return
            await self.cycles(8)
        self.error('IDLE never set')

    async def wait_frames(self, count, limit=None):
        target = self.stats['frames'] + count
        limit = limit or CROSSING * count + 3000
        for _ in range(limit):
            if self.stats['frames'] >= target:
                return True
            await self.cycles(1)
        self.error('only %d of %d frames arrived' % (self.stats['frames'] - target + count, count))
        return False

    async def set_lane_enable(self, mask):
        await self.write(Regs.LANE_EN0, mask & 0xFFFFFFFF)
        await self.write(Regs.LANE_EN1, mask >> 32)

    async def set_tower_mask(self, bits):
        for k in range(18):
            await self.write(Regs.MASK(k), (bits >> (32 * k)) & 0xFFFFFFFF)

    # =========================================================================
    # Results
    # =========================================================================
    def latencies(self, frames=None):
        """First-beat cycle less the model's pop cycle, per frame."""
        frames = self.frames if frames is None else frames
        return [frame['cycle'] - frame['pop'] for frame in frames if frame['pop'] is not None]

    def frame_serial(self, frame):
        """Front-end serial of the crossing behind a frame, found by its identifier."""
        ident = frame['beats'][0] & 0x7F
        newest = self.lanes.serial_at(frame['pop'] if frame['pop'] is not None
                                      else frame['cycle'])
        for serial in range(newest, newest - 12, -1):
            if self.front_end.fe_id(serial) == ident:
                return serial
        return None

    def report(self):
        stats = dict(self.stats)
        stats['flags'] = ' '.join('%s %d' % (FLAG_NAMES[bit], count)
                                  for bit, count in enumerate(self.stats['flags']))
        self.log.info('cycles %d, towers %s, %s' % (self.cycle, self.towers.counts, stats))

    def assert_clean(self):
        self.report()
        assert not self.errors, '%d errors, first: %s' % (len(self.errors), self.errors[0])


# =============================================================================
# Configurations and bring-up
# =============================================================================

def phi_coefficients(offset):
    """COS and SIN of the 16 core columns, 5 degrees apart from offset."""
    cos = [round(512 * math.cos(math.radians(offset + 5 * k + 2.5))) for k in range(16)]
    sin = [round(512 * math.sin(math.radians(offset + 5 * k + 2.5))) for k in range(16)]
    return cos, sin


def random_config(rng, latency=200, restart_id=0, wide=False):
    cos, sin = phi_coefficients(rng.uniform(0, 360))
    if wide:
        cos = [rng.randint(-1024, 1023) for _ in range(16)]
        sin = [rng.randint(-1024, 1023) for _ in range(16)]
    return {'LATENCY': latency, 'RESTART_ID': restart_id,
            'EG_SEED': rng.randint(4, 40), 'EG_HOE': rng.randint(2, 12),
            'EG_ISO': rng.randint(4, 120), 'JET_SEED': rng.randint(0, 40),
            'HT_THR': rng.randint(20, 400), 'COS': cos, 'SIN': sin}


async def bring_up(dut, seed, latency=200, plan=None, config=None, restart_id=None,
                   lane_enable=None, tower_mask=None, wait_first=True, prepare=None, **options):
    """Reset, shadow bank, commit and enable, then the first frame."""
    rng = random.Random(seed)
    restart_id = rng.randrange(128) if restart_id is None else restart_id
    env = Env(dut, seed, plan=plan, restart_id=restart_id, **options)
    if prepare:
        prepare(env)
    await env.start()
    if lane_enable is not None:
        await env.set_lane_enable(lane_enable)
    if tower_mask is not None:
        await env.set_tower_mask(tower_mask)
    settings = random_config(rng, latency, restart_id)
    settings.update(config or {})
    await env.commit(settings)
    await env.wait_commit()
    await env.enable()
    if wait_first:
        await env.wait_frames(1, limit=CROSSING * 128 + 1000 + latency)
    return env
