# =============================================================================
# vmt_model.py
# Transaction-level reference model of vmt_top
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import vmt_algo

# =============================================================================
# Constants
# =============================================================================
CYCLES_PER_XING = 10
NUM_IDS = 128
NUM_LANES = 56
FIFO_DEPTH = 16
START_WAIT = 5
RESTART_WINDOW = 52
DEADLINE_D = 4
NUM_REQ_LANES = 8
PAIRED_LANES = 5
MIN_ENGINE_CYCLES = 2
ROW_WRITE_CYCLES = 4
INJECT_READ_CYCLES = 10
SPY_HISTORY = 256

SYNC, OVERFLOW, BUSY, TIMEOUT, MISSING, MISMATCH, LATE, RESYNC = range(8)
FLAG_NAMES = ('SYNC', 'OVERFLOW', 'BUSY', 'TIMEOUT', 'MISSING', 'MISMATCH', 'LATE', 'RESYNC')
REJECTING = (1 << SYNC) | (1 << OVERFLOW) | (1 << BUSY) | (1 << TIMEOUT)

OP_NORMAL, OP_SPY, OP_INJECT = 0, 1, 2

REG = {
    'ID': 0x000, 'CTRL': 0x004, 'STATUS': 0x008, 'ERR': 0x00C, 'IRQ_EN': 0x010,
    'HALF': 0x014, 'FREEZE_MASK': 0x018, 'MODE': 0x040, 'CAP': 0x044,
    'LATENCY': 0x048, 'PT_THRESHOLD': 0x04C, 'RESTART_ID': 0x050,
    'FOI_X': 0x054, 'FOI_Y': 0x058, 'PT_BASE': 0x4000, 'SPY_BUF': 0x8000,
    'SPY_CMD': 0x8080, 'LANE_ERR0': 0x020, 'LANE_ERR1': 0x024, 'NOT_READY0': 0x028,
    'NOT_READY1': 0x02C, 'CNT_BASE': 0x100,
}
ID_VALUE = 0x564D5450

COUNTER_NAMES = ('words', 'lost', 'recovery', 'late') + tuple('flag%d' % i for i in range(8))
COUNTER_MAX = 0xFFFFFFFF
READ_WINDOW = 3
SNAPSHOT_HISTORY = 64
LOW_LANES = 32

SHADOW_RESET = {
    'MODE': 0, 'CAP': 12, 'LATENCY': 200, 'PT_THRESHOLD': 0, 'RESTART_ID': 0,
    'FOI_X': 16 | (5 << 8) | (3 << 16) | (5 << 24),
    'FOI_Y': 1 | (1 << 8) | (1 << 16) | (1 << 24),
}
SHADOW_MASK = {
    'MODE': 0x31, 'CAP': 0xF, 'LATENCY': 0x1FF, 'PT_THRESHOLD': 0xFF,
    'RESTART_ID': 0x7F, 'FOI_X': 0x1F1F1F1F, 'FOI_Y': 0x07070707,
}


def pack_decision(ident, pt1, pt2, decision, flags):
    return (ident & 0x7F) | (pt1 << 7) | (pt2 << 15) | (int(decision) << 23) | (flags << 24)


def unpack_decision(word):
    return {'id': word & 0x7F, 'pt1': (word >> 7) & 0xFF, 'pt2': (word >> 15) & 0xFF,
            'decision': (word >> 23) & 1, 'flags': (word >> 24) & 0xFF}


def flag_text(flags):
    return '|'.join(FLAG_NAMES[i] for i in range(8) if (flags >> i) & 1) or '-'


def word_text(word):
    f = unpack_decision(word)
    return 'id=%d pt1=%d pt2=%d dec=%d flags=%s' % (
        f['id'], f['pt1'], f['pt2'], f['decision'], flag_text(f['flags']))


def pack_count(ident, n, sync, overflow, busy):
    return (ident & 0x7F) | (n << 7) | (int(sync) << 11) | (int(overflow) << 12) | (int(busy) << 13)


def is_marker(word, restart_id):
    return (word >> 17) & 1 == 1 and (word >> 16) & 1 == restart_id & 1


# =============================================================================
# Configuration bank
# =============================================================================

@dataclass
class Bank:
    mode: int = 0
    cap: int = 12
    latency: int = 200
    threshold: int = 0
    restart_id: int = 0
    foi_x: tuple = (16, 5, 3, 5)
    foi_y: tuple = (1, 1, 1, 1)

    @property
    def coinc(self):
        return self.mode & 1

    @property
    def opmode(self):
        return (self.mode >> 4) & 3

    @staticmethod
    def from_shadow(shadow):
        fx = shadow['FOI_X']
        fy = shadow['FOI_Y']
        return Bank(mode=shadow['MODE'], cap=shadow['CAP'], latency=shadow['LATENCY'],
                    threshold=shadow['PT_THRESHOLD'], restart_id=shadow['RESTART_ID'],
                    foi_x=tuple((fx >> (8 * k)) & 0x1F for k in range(4)),
                    foi_y=tuple((fy >> (8 * k)) & 0x7 for k in range(4)))


# =============================================================================
# Crossing record
# =============================================================================

@dataclass
class Crossing:
    ident: int
    t: int
    bank: int
    lut_bank: int
    cfg: Bank
    sync: bool
    resync: bool
    hits: int = 0
    injected: bool = False
    cands: list = field(default_factory=list)
    count: int = 0
    overflow: bool = False
    cand_sectors: list = field(default_factory=list)
    requests: list = field(default_factory=list)
    pads: list = field(default_factory=list)
    waiting: dict = field(default_factory=dict)
    last_reply: int = -1
    mismatch: bool = False
    late: bool = False
    word: int = None
    alternatives: tuple = ()
    count_word: int = None
    results_received: int = None
    loose: bool = False
    spy: bool = False
    ntracks: int = 0
    timed_out: bool = False

    @property
    def release(self):
        return self.t + self.cfg.latency

    @property
    def deadline(self):
        return self.t + self.cfg.latency - DEADLINE_D

    @property
    def n(self):
        return len(self.cands)

    def open_at(self, cycle):
        return self.t + 2 <= cycle < self.deadline


# =============================================================================
# Model
# =============================================================================

class VmtModel:
    """Cycle-stepped predictor fed with the stimulus as it is applied.

    Every cycle the testbench reports the lane words, request handshakes,
    reply beats and APB accesses of that cycle and then calls step().
    """

    def __init__(self, geometry, algo=vmt_algo, log=None):
        self.geom = geometry
        self.algo = algo
        self.log = log or (lambda text: None)
        self.errors = []
        self.loose = False
        self.loose_rule = None
        self.margin = 0
        self.reset(0)

    # =========================================================================
    # Reset
    # =========================================================================
    def reset(self, cycle):
        self.cycle = cycle
        self.shadow = dict(SHADOW_RESET)
        self.banks = [Bank(), Bank()]
        self.active = 0
        self.lut_active = 0
        self.pt_tables = [[0] * 4096, [0] * 4096]
        self.commit_at = None
        self.lut_swap_at = None
        self.enable = False
        self.enable_at = None
        self.disable_at = None
        self.half = 0
        self.freeze = False
        self.freeze_mask = 0
        self.irq_en = 0
        self.err = 0
        self.err_maybe = 0
        self.err_written = cycle
        self.last_error_lanes = []
        self.event_totals = dict.fromkeys(COUNTER_NAMES, 0)
        self.event_maybe = dict.fromkeys(COUNTER_NAMES, 0)
        self.counter_base = dict.fromkeys(COUNTER_NAMES, 0)
        self.counter_cleared = dict.fromkeys(COUNTER_NAMES, cycle)
        self.clear_slack = dict.fromkeys(COUNTER_NAMES, 0)
        self.unresolved = []
        self.snapshots = {}
        self.snapshot_key = None
        self.snapshot_last = None

        self.fifos = [deque() for _ in range(NUM_LANES)]
        self.lane_overflow = [False] * NUM_LANES
        self.state = 'idle'
        self.next_pop = None
        self.counter = 0
        self.resync_pending = True
        self.last_release = -1
        self.restart_pop = None
        self.wait_from = None
        self.inject_entry = None
        self.last_pop = -100
        self.links_from = 0

        self.crossings = []
        self.by_id = [None] * NUM_IDS
        self.in_flight = deque()
        self.to_finalize = deque()
        self.to_release = deque()
        self.pending_late = []
        self.pairing = [None] * PAIRED_LANES
        self.req_expected = [deque() for _ in range(NUM_REQ_LANES)]
        self.req_held = [None] * NUM_REQ_LANES

        self.spy_in = {}
        self.spy_out = {}
        self.spy_in_rows = {}
        self.spy_buffer = [0] * 29
        self.input_recording = True
        self.frozen_at = None
        self.spy_busy = {}
        self.spy_release_last = -1
        self.input_windows = deque()
        self.setup = cycle

        self.counters = {'recovery': 0, 'lost': 0, 'late': 0, 'discarded': 0,
                         'restart_blocked': 0}
        self.recovery_from = None
        self.pops = []
        self.lane_words = []
        self.replies = []
        self.requests = []
        self.apb = []
        self._snapshot_registers(cycle)

    # =========================================================================
    # Inputs of one cycle
    # =========================================================================
    def lane_word(self, lane, word):
        self.lane_words.append((lane, word))

    def reply_beat(self, lane, beat):
        self.replies.append((lane, beat))

    def request_taken(self, lane, word):
        self.requests.append((lane, word, True))

    def request_presented(self, lane, word):
        self.requests.append((lane, word, False))

    def apb_access(self, write, addr, data, setup=None):
        """Access cycle of one APB transfer; returns the predicted (pslverr, rdata)."""
        self.setup = self.cycle - 1 if setup is None else setup
        result = self._apb_predict(write, addr, data)
        self.apb.append((write, addr, data, result[0]))
        return result

    def error(self, text):
        self.errors.append('cycle %d: %s' % (self.cycle, text))
        self.log('MODEL ERROR cycle %d: %s' % (self.cycle, text))

    # =========================================================================
    # One cycle
    # =========================================================================
    def step(self, cycle):
        """Advance through cycle; returns the crossings whose word leaves in it."""
        self.cycle = cycle

        self._finalize(cycle)
        self._requests(cycle)
        self._replies(cycle)

        self._alignment(cycle)
        self._count_lost(cycle)
        self._write_lanes(cycle)
        self._spy_snapshot(cycle)
        self._stopped_commit(cycle)

        released = []
        while self.to_release and self.to_release[0].release == cycle:
            crossing = self.to_release.popleft()
            released.append(crossing)
            self._record_output(crossing)
        while self.in_flight and self.in_flight[0].release < cycle:
            self.in_flight.popleft()

        self._apply_apb(cycle)
        self._snapshot_registers(cycle)
        self.lane_words = []
        self.replies = []
        self.requests = []
        self.apb = []
        return released

    # =========================================================================
    # Queries
    # =========================================================================
    def reading(self):
        return self.state in ('read', 'inject')

    def idle(self, cycle):
        return (not self.enable and self.state == 'idle'
                and all(c.release < cycle for c in self.in_flight))

    def open_crossing(self, ident, cycle):
        crossing = self.by_id[ident]
        if crossing is not None and crossing.open_at(cycle):
            return crossing
        return None

    def crossing_of(self, ident):
        return self.by_id[ident]

    def outstanding(self):
        return len(self.to_release)

    # =========================================================================
    # Register file
    # =========================================================================
    def _standby_busy(self, tag_name, bank, before):
        return any(getattr(c, tag_name) == bank and c.release > before for c in self.in_flight)

    def _apb_predict(self, write, addr, data):
        err = addr & 3 != 0
        rdata = 0
        commit_pending = self.commit_at is not None
        lut_pending = self.lut_swap_at is not None
        shadow = {REG[k]: k for k in SHADOW_RESET}
        if err:
            return True, 0
        if addr == REG['ID']:
            return write, ID_VALUE if not write else 0
        if addr == REG['CTRL']:
            if not write:
                return False, int(self.enable) | (int(self.freeze) << 3)
            if data & 2 and commit_pending:
                return True, 0
            if data & 4 and lut_pending:
                return True, 0
            return False, 0
        if addr == REG['STATUS']:
            return write, None
        if addr in (REG['LANE_ERR0'], REG['LANE_ERR1'], REG['NOT_READY0'], REG['NOT_READY1']):
            return write, None if write else self._lane_read(addr)
        if addr == REG['ERR'] and not write:
            return False, self._err_read()
        if addr == REG['IRQ_EN'] and not write:
            return False, self.irq_en
        if addr == REG['FREEZE_MASK'] and not write:
            return False, self.freeze_mask
        if addr == REG['HALF']:
            if not write:
                return False, self.half
            return not self.idle(self.cycle), 0
        if addr in (REG['ERR'], REG['IRQ_EN'], REG['FREEZE_MASK']):
            return False, None if not write else 0
        if addr in shadow:
            name = shadow[addr]
            if not write:
                return False, self.shadow[name]
            if commit_pending:
                return True, 0
            value = data & SHADOW_MASK[name]
            if name == 'CAP' and not 1 <= data <= 12:
                return True, 0
            if name == 'LATENCY' and not 64 <= data <= 511:
                return True, 0
            if name == 'MODE' and (value >> 4) & 3 == 3:
                return True, 0
            return False, 0
        if REG['CNT_BASE'] <= addr < REG['CNT_BASE'] + 4 * len(COUNTER_NAMES):
            if write:
                return False, 0
            return False, self._counter_read(COUNTER_NAMES[(addr - REG['CNT_BASE']) // 4])
        static = (0x400 <= addr < 0x400 + 4 * 224 or 0x1000 <= addr < 0x1000 + 16 * 224
                  or (0x2000 <= addr <= 0x2BFC and ((addr - 0x2000) // 4) % 256 < 224))
        if static:
            if not write:
                return True, 0
            return not self.idle(self.cycle), 0
        if 0x4000 <= addr <= 0x4FFC:
            if not write:
                return True, 0
            standby = 1 - self.lut_active
            return lut_pending or self._standby_busy('lut_bank', standby, self.cycle - 1), 0
        if 0x8000 <= addr <= 0x8070:
            return False, None
        if addr == 0x8080:
            if not write:
                return False, None
            return self.spy_busy.get(self.setup, (None, None))[(data >> 8) & 1], None
        return True, 0

    def _apply_apb(self, cycle):
        for write, addr, data, err in self.apb:
            if err or not write:
                continue
            if addr == REG['CTRL']:
                if data & 1 and not self.enable:
                    self.enable = True
                    self.enable_at = cycle
                    self.disable_at = None
                elif not data & 1 and self.enable:
                    self.enable = False
                    self.disable_at = cycle
                if data & 2:
                    self.commit_at = cycle
                if data & 4:
                    self.lut_swap_at = cycle
                if data & 8 and not self.freeze:
                    self._freeze(cycle)
                elif not data & 8 and self.freeze:
                    self.freeze = False
                    self.input_recording = True
                continue
            if addr == REG['HALF']:
                self.half = data & 1
            elif addr == REG['FREEZE_MASK']:
                self.freeze_mask = data & 0xFF
            elif addr == REG['IRQ_EN']:
                self.irq_en = data & 0xFF
            elif addr == REG['ERR']:
                self.err &= ~data
                self.err_maybe &= ~data
                self.err_written = cycle
            elif REG['CNT_BASE'] <= addr < REG['CNT_BASE'] + 4 * len(COUNTER_NAMES):
                # events of the access cycle and the one before may or may not survive
                # the clear, as the datasheet only says the clear wins in its own cycle
                name = COUNTER_NAMES[(addr - REG['CNT_BASE']) // 4]
                total = self._event_total(name)
                earlier = self.snapshots.get(cycle - 2, {}).get('totals', {}).get(name, total)
                self.counter_base[name] = total
                self.event_maybe[name] = 0
                self.clear_slack[name] = total - earlier
                self.counter_cleared[name] = cycle
            elif 0x4000 <= addr <= 0x4FFC:
                table = self.pt_tables[1 - self.lut_active]
                base = 4 * ((addr - 0x4000) // 4)
                for k in range(4):
                    table[base + k] = (data >> (8 * k)) & 0xFF
            elif 0x8000 <= addr <= 0x8070:
                self.spy_buffer[(addr - 0x8000) // 4] = data
            elif addr == 0x8080:
                self._spy_command(data)
            else:
                for name, offset in REG.items():
                    if offset == addr and name in SHADOW_RESET:
                        self.shadow[name] = data & SHADOW_MASK[name]

    def _spy_command(self, data):
        row = data & 0x7F
        if data & (1 << 12) and not data & (1 << 8):
            value = 0
            for k, word in enumerate(self.spy_buffer):
                value |= word << (32 * k)
            self.spy_in[row] = value & ((1 << 896) - 1)

    def _commit_ready(self, at, tag_name, standby, cycle, reading_pop):
        if at is None:
            return False
        if reading_pop:
            return cycle >= at + 2 and not self._standby_busy(tag_name, standby, cycle - 2)
        return cycle >= at + 1 and not self._standby_busy(tag_name, standby, cycle - 1)

    def _commit_at_pop(self, cycle):
        if self._commit_ready(self.commit_at, 'bank', 1 - self.active, cycle, True):
            self._apply_commit()
        if self._commit_ready(self.lut_swap_at, 'lut_bank', 1 - self.lut_active, cycle, True):
            self.lut_active = 1 - self.lut_active
            self.lut_swap_at = None

    def _apply_commit(self):
        standby = 1 - self.active
        self.banks[standby] = Bank.from_shadow(self.shadow)
        self.active = standby
        self.commit_at = None
        self.log('commit applied at cycle %d: %s' % (self.cycle, self.banks[standby]))

    def _stopped_commit(self, cycle):
        if self.reading() and cycle != self.inject_entry:
            return
        # none applies in the restart wait, after the cycle with every head a marker
        # up to and including the restart pop
        if (self.state == 'wait' and cycle > self.wait_from) or cycle == self.restart_pop:
            return
        if self._commit_ready(self.commit_at, 'bank', 1 - self.active, cycle, False):
            self._apply_commit()
        if self._commit_ready(self.lut_swap_at, 'lut_bank', 1 - self.lut_active, cycle, False):
            self.lut_active = 1 - self.lut_active
            self.lut_swap_at = None

    @property
    def cfg(self):
        return self.banks[self.active]

    # =========================================================================
    # Alignment
    # =========================================================================
    def _alignment(self, cycle):
        if (self.state in ('hunt', 'wait') and self.disable_at is not None
                and cycle > self.disable_at):
            self._stop()
        if self.state == 'idle':
            if self.enable and self.enable_at is not None and cycle > self.enable_at:
                if self.cfg.opmode == OP_INJECT:
                    self._inject_from_stop(cycle)
                else:
                    self._start_hunt(cycle, first=True)
            return

        if self.state in ('hunt', 'wait') and self.cfg.opmode == OP_INJECT:
            self._inject_from_stop(cycle)
            return
        if self.state == 'hunt':
            self._hunt(cycle)
            return

        if self.state == 'wait':
            if cycle == self.restart_pop:
                self._restart(cycle)
            return

        if cycle != self.next_pop:
            return

        self._commit_at_pop(cycle)
        if self.state == 'inject':
            self._pop_injected(cycle)
            if self.cfg.opmode != OP_INJECT:
                # the pop that the commit applies to is still injected, and the links
                # are taken from the next cycle on
                self._start_hunt(cycle, first=True)
                self.links_from = cycle + 1
        else:
            self._pop(cycle, (self.counter + 1) % NUM_IDS)
            if self.cfg.opmode == OP_INJECT:
                # the pop that the commit applies to still reads the links, and the
                # next pop is the first injected one
                self._clear_fifos()
                self.state = 'inject'
                self.next_pop = cycle + CYCLES_PER_XING

        if self.disable_at is not None and cycle > self.disable_at and self.state in ('read', 'inject', 'hunt'):
            self._stop()

    def _inject_from_stop(self, cycle):
        # first cycle with ENABLE and OPMODE inject both in force; the pop is ten later
        # Reading is still stopped in this cycle, so a commit may apply in it, but not
        # on an entry from the restart wait, where no commit applies.
        self.inject_entry = cycle if self.state != 'wait' else None
        self._clear_fifos()
        self.state = 'inject'
        self.counter = (self.cfg.restart_id - 1) % NUM_IDS
        self.next_pop = cycle + CYCLES_PER_XING
        self.resync_pending = True

    def _clear_fifos(self):
        for fifo in self.fifos:
            fifo.clear()
        self.lane_overflow = [False] * NUM_LANES

    def _stop(self):
        self.state = 'idle'
        self.next_pop = None
        self.restart_pop = None
        self.enable_at = None
        self.disable_at = None
        self._clear_fifos()
        self.resync_pending = True

    def _start_hunt(self, cycle, first):
        self.state = 'hunt'
        self.next_pop = None
        self.lane_overflow = [False] * NUM_LANES
        self.resync_pending = True
        if first:
            self._clear_fifos()
        self.log('hunt from cycle %d' % cycle)

    def _hunt(self, cycle):
        restart_id = self.cfg.restart_id
        if all(f and is_marker(f[0], restart_id) for f in self.fifos):
            self.state = 'wait'
            self.wait_from = cycle
            # pops stay at least one crossing apart
            self.restart_pop = max(cycle + START_WAIT - 1, self.last_pop + 10)
            return
        # a full lane keeps its marker until a word would be lost, then gives it up
        arriving = {lane for lane, _ in self.lane_words}
        for lane, fifo in enumerate(self.fifos):
            if not fifo:
                continue
            if not is_marker(fifo[0], restart_id):
                fifo.popleft()
            elif len(fifo) == FIFO_DEPTH and lane in arriving:
                fifo.popleft()

    def _restart(self, cycle):
        restart_id = self.cfg.restart_id
        blocked = False
        for k in range(RESTART_WINDOW):
            if self.open_crossing((restart_id + k) % NUM_IDS, cycle - 1) is not None:
                blocked = True
                break
        if blocked:
            self.log('restart at cycle %d blocked by open identifiers' % cycle)
            self.counters['restart_blocked'] += 1
            for fifo in self.fifos:
                if fifo:
                    fifo.popleft()

            # words lost in the wait no longer matter once the lanes hunt again,
            # so they do not fail the next restart pop
            self.lane_overflow = [False] * NUM_LANES
            self.state = 'hunt'
            return
        self.state = 'read'
        self._pop(cycle, restart_id)
        if self.disable_at is not None and cycle > self.disable_at and self.state == 'read':
            self._stop()

    def _pop(self, cycle, ident):
        self.last_pop = cycle
        cfg = self.cfg
        restart_id = cfg.restart_id
        error_lanes = []
        hits = 0
        for lane, fifo in enumerate(self.fifos):
            if not fifo:
                error_lanes.append(lane)
                continue
            word = fifo[0]
            flag0 = (word >> 16) & 1
            flag1 = (word >> 17) & 1
            if flag0 != ident & 1 or flag1 != int(ident == restart_id) or self.lane_overflow[lane]:
                error_lanes.append(lane)
            hits |= (word & 0xFFFF) << (16 * lane)
        self.lane_overflow = [False] * NUM_LANES
        self.counter = ident
        sync = bool(error_lanes)

        if sync:
            keep = (ident in ((restart_id - 1) % NUM_IDS, restart_id))
            for fifo in self.fifos:
                if fifo and not (keep and (fifo[0] >> 17) & 1):
                    fifo.popleft()
            self.last_error_lanes = error_lanes
            self.log('sync error at pop %d id %d lanes %s' % (cycle, ident, error_lanes[:8]))
        else:
            for fifo in self.fifos:
                fifo.popleft()

        self.pops.append((cycle, ident, sync))
        self._open(cycle, ident, hits, sync, injected=False)

        ends_reading = ((self.disable_at is not None and cycle > self.disable_at)
                        or self.cfg.opmode == OP_INJECT)
        if sync and not ends_reading:
            self.counters['recovery'] += 1
            self.recovery_from = cycle
            self._start_hunt(cycle, first=False)
        else:
            self.next_pop = cycle + CYCLES_PER_XING

    def _count_lost(self, cycle):
        # one lost crossing per ten cycles after the error pop, up to the restart pop
        if self.recovery_from is None:
            return
        if self.state not in ('hunt', 'wait'):
            self.recovery_from = None
            return
        elapsed = cycle - self.recovery_from
        if elapsed > 0 and elapsed % CYCLES_PER_XING == 0:
            self.counters['lost'] += 1

    def _pop_injected(self, cycle):
        self.last_pop = cycle
        ident = (self.counter + 1) % NUM_IDS
        self.counter = ident
        hits = self.spy_in.get(ident, 0)
        self.pops.append((cycle, ident, False))
        self._open(cycle, ident, hits, False, injected=True)
        self.next_pop = cycle + CYCLES_PER_XING

    def _write_lanes(self, cycle):
        if self.state == 'idle' or self.state == 'inject' or cycle < self.links_from:
            return
        restart_id = self.cfg.restart_id
        for lane, word in self.lane_words:
            fifo = self.fifos[lane]
            if self.state == 'hunt' and not fifo and not is_marker(word, restart_id):
                continue
            if len(fifo) >= FIFO_DEPTH:
                self.lane_overflow[lane] = True
                continue
            fifo.append(word)

    # =========================================================================
    # Crossing life
    # =========================================================================
    def _open(self, cycle, ident, hits, sync, injected):
        cfg = self.cfg
        release = cycle + cfg.latency
        discarded = release <= self.last_release
        recorded = (cfg.opmode == OP_SPY or injected) and self.input_recording

        # input spy RAM windows, unknown where the datasheet gives no cycles
        if injected:
            self.input_windows.append((cycle, cycle + INJECT_READ_CYCLES - 1, None))
        elif recorded:
            self.input_windows.append((cycle + 1, cycle + ROW_WRITE_CYCLES,
                                       None if discarded else True))

        if discarded:
            self.counters['discarded'] += 1
            self.counters['lost'] += 1
            self.resync_pending = True
            self.log('crossing %d at %d discarded' % (ident, cycle))
            return None

        crossing = Crossing(ident=ident, t=cycle, bank=self.active, lut_bank=self.lut_active,
                            cfg=cfg, sync=sync, resync=self.resync_pending, hits=hits,
                            injected=injected, loose=self.loose)
        self.resync_pending = False
        self.last_release = release
        self.by_id[ident] = crossing
        self.crossings.append(crossing)
        self.in_flight.append(crossing)
        self.to_finalize.append(crossing)
        self.to_release.append(crossing)

        crossing.spy = recorded
        if recorded:
            self.spy_release_last = release
        if crossing.spy and not injected:
            self.spy_in_rows[ident] = crossing

        if not sync:
            self._identify(crossing, cfg, hits)
        if self.loose_rule is not None:
            crossing.loose = self.loose_rule(crossing)
        return crossing

    def _identify(self, crossing, cfg, hits):
        cands, count, overflow = self.algo.identify(hits, self.geom, cfg.coinc, cfg.cap)
        crossing.count = count
        crossing.overflow = overflow
        if overflow:
            return crossing
        crossing.cands = list(cands)
        if not cands:
            return crossing
        lanes, cand_sectors = self.algo.crossing_requests(self.geom, cands, self.half)
        crossing.cand_sectors = cand_sectors
        crossing.pads = [{'m1': [None] * 4} for _ in cands]
        for lane, sectors in enumerate(lanes):
            for sector in sectors:
                self.req_expected[lane].append([crossing, sector, False])
        for index, sectors in enumerate(cand_sectors):
            for j, entry in enumerate(sectors['m1']):
                if entry is not None:
                    key = (entry[1], (self.half << 8) | entry[0])
                    crossing.waiting.setdefault(key, []).append((index, 'm1', j))
            for lane, name in ((4, 'm2'), (5, 'm3'), (6, 'm4'), (7, 'm5')):
                key = (lane, (self.half << 8) | sectors[name])
                crossing.waiting.setdefault(key, []).append((index, name, None))
        return crossing

    def _finalize(self, cycle):
        while self.to_finalize and self.to_finalize[0].deadline == cycle:
            self._decide(self.to_finalize.popleft(), cycle)

    def _decide(self, crossing, cycle):
        flags = 0
        if crossing.sync:
            flags |= 1 << SYNC
        if crossing.overflow:
            flags |= 1 << OVERFLOW
        if crossing.resync:
            flags |= 1 << RESYNC
        if crossing.mismatch:
            flags |= 1 << MISMATCH
        if self.pending_late:
            flags |= 1 << LATE
            self.pending_late = []

        n = crossing.n
        timed_out = False
        missing = bool(crossing.waiting)
        certain = True
        if n and missing:
            timed_out = True
        elif n and crossing.last_reply + MIN_ENGINE_CYCLES >= crossing.deadline:
            timed_out = True
        elif n and (crossing.loose or crossing.last_reply + self.margin >= crossing.deadline):
            certain = False

        rejected_flags = flags
        if timed_out:
            flags |= 1 << TIMEOUT
            if missing:
                flags |= 1 << MISSING

        pt1 = pt2 = 0
        decision = 0
        ntracks = 0
        if not flags & REJECTING:
            values = []
            lut = self.pt_tables[crossing.lut_bank]
            for index, cand in enumerate(crossing.cands):
                r1, r2, tracks = self.algo.track(self.geom, cand, crossing.pads[index],
                                                 crossing.cfg.foi_x, crossing.cfg.foi_y, lut)
                values += [r1, r2]
                ntracks += tracks
            values.sort(reverse=True)
            values += [0, 0]
            pt1, pt2 = values[0], values[1]
            decision = int(ntracks > 0 and pt1 >= crossing.cfg.threshold)
        crossing.ntracks = ntracks
        crossing.word = pack_decision(crossing.ident, pt1, pt2, decision, flags)
        busy_or_sync = crossing.sync or crossing.overflow
        crossing.count_word = pack_count(crossing.ident, 0 if busy_or_sync else n,
                                         crossing.sync, crossing.overflow, False)
        crossing.results_received = 0 if timed_out else n
        crossing.timed_out = timed_out

        alternatives = []
        if crossing.loose and n:
            for extra in ((1 << TIMEOUT), (1 << TIMEOUT) | (1 << MISSING), (1 << BUSY)):
                alternatives.append(pack_decision(crossing.ident, 0, 0, 0, rejected_flags | extra))
        elif not certain:
            alternatives.append(pack_decision(crossing.ident, 0, 0, 0, rejected_flags | (1 << TIMEOUT)))
        crossing.alternatives = tuple(a for a in alternatives if a != crossing.word)

        for lane, queue in enumerate(self.req_expected):
            unpresented = [e for e in queue if e[0] is crossing and not e[2]]
            if unpresented and not crossing.loose and self.req_held[lane] is None:
                self.error('lane %d: %d requests of crossing %d never presented before its deadline'
                           % (lane, len(unpresented), crossing.ident))

    # =========================================================================
    # Requests
    # =========================================================================
    def _requests(self, cycle):
        seen = {lane for lane, _, _ in self.requests}
        for lane in range(NUM_REQ_LANES):
            if self.req_held[lane] is not None and lane not in seen:
                self.error('lane %d: request %s withdrawn before it was taken'
                           % (lane, hex(self.req_held[lane][0])))
                self.req_held[lane] = None
        for lane, word, taken in self.requests:
            ident = (word >> 9) & 0x7F
            sector = word & 0x1FF
            held = self.req_held[lane]
            if held is not None and held[0] != word:
                self.error('lane %d: request %s changed to %s before it was taken'
                           % (lane, hex(held[0]), hex(word)))
                held = None
            if held is None:
                self._match_request(lane, ident, sector, cycle)
                self.req_held[lane] = (word, cycle)
            if taken:
                self.req_held[lane] = None

    def _match_request(self, lane, ident, sector, cycle):
        queue = self.req_expected[lane]
        while queue:
            crossing, expected, _ = queue[0]
            if crossing.ident == ident and expected == sector:
                queue[0][2] = True
                queue.popleft()
                if cycle >= crossing.deadline + 2:
                    self.error('lane %d: request id %d sector %d presented at %d after abort (d=%d)'
                               % (lane, ident, sector, cycle, crossing.deadline))
                return
            if cycle >= crossing.deadline or crossing.loose:
                queue.popleft()
                continue
            break
        if queue:
            crossing, expected, _ = queue[0]
            self.error('lane %d: request id %d sector %d, expected id %d sector %d'
                       % (lane, ident, sector, crossing.ident, expected))
        else:
            self.error('lane %d: unexpected request id %d sector %d' % (lane, ident, sector))

    # =========================================================================
    # Replies
    # =========================================================================
    def _replies(self, cycle):
        for lane, beat in self.replies:
            ident = (beat >> 25) & 0x7F
            sector = (beat >> 16) & 0x1FF
            pads = beat & 0xFFFF
            if lane >= PAIRED_LANES:
                self._complete(lane, ident, sector, pads, cycle)
                continue
            low = self.pairing[lane]
            if low is None:
                self.pairing[lane] = (ident, sector, pads)
                continue
            if low[0] == ident and low[1] == sector:
                self.pairing[lane] = None
                self._complete(lane, ident, sector, low[2] | (pads << 16), cycle)
                continue
            owner = self.open_crossing(low[0], cycle)
            if owner is not None:
                owner.mismatch = True
            else:
                self._late(cycle)
            self.pairing[lane] = (ident, sector, pads)

    def _late(self, cycle):
        self.pending_late.append(cycle)
        self.counters['late'] += 1

    def _complete(self, lane, ident, sector, pads, cycle):
        crossing = self.open_crossing(ident, cycle)
        if crossing is None:
            self._late(cycle)
            return
        slots = crossing.waiting.pop((lane, sector), None)
        if slots is None:
            crossing.mismatch = True
            return
        for index, name, j in slots:
            if name == 'm1':
                crossing.pads[index]['m1'][j] = pads
            else:
                crossing.pads[index][name] = pads
        crossing.last_reply = cycle

    # =========================================================================
    # Spy
    # =========================================================================
    def _freeze(self, cycle):
        self.freeze = True
        self.input_recording = False
        self.frozen_at = cycle

    def _spy_snapshot(self, cycle):
        # spy RAMs in use in this cycle, for command writes whose setup cycle it is
        opmode = self.cfg.opmode
        while self.input_windows and self.input_windows[0][1] < cycle:
            self.input_windows.popleft()
        windows = [busy for first, last, busy in self.input_windows if first <= cycle <= last]
        if opmode == OP_INJECT or (opmode == OP_SPY and not self.freeze) or True in windows:
            input_busy = True
        elif windows:
            input_busy = None
        else:
            input_busy = False
        output_busy = ((opmode in (OP_SPY, OP_INJECT) and not self.freeze)
                       or self.spy_release_last >= cycle)
        self.spy_busy[cycle] = (input_busy, output_busy)
        self.spy_busy.pop(cycle - SPY_HISTORY, None)

    def _record_output(self, crossing):
        self._count_word(crossing)
        if crossing.spy:
            self.spy_out[crossing.ident] = crossing

        # any word with a masked flag freezes, recorded or not
        flags = (crossing.word >> 24) & 0xFF
        if flags & self.freeze_mask and not self.freeze:
            self._freeze(crossing.release)


    # =========================================================================
    # Error register, interrupt and event counters
    # =========================================================================
    def _count_word(self, crossing):
        self.event_totals['words'] += 1
        if crossing.alternatives:
            self.unresolved.append(crossing)
            self._unresolved_maybe()
        else:
            self._count_flags(crossing.word)

    def _count_flags(self, word):
        flags = (word >> 24) & 0xFF
        for bit in range(8):
            if (flags >> bit) & 1:
                self.event_totals['flag%d' % bit] += 1
        self.err |= flags

    def _unresolved_maybe(self):
        # flags that only some of the allowed words carry stay open until the word is seen
        self.err_maybe = 0
        for name in COUNTER_NAMES[4:]:
            self.event_maybe[name] = 0
        for crossing in self.unresolved:
            words = (crossing.word,) + tuple(crossing.alternatives)
            some = 0
            for word in words:
                some |= (word >> 24) & 0xFF
            self.err_maybe |= some
            for bit in range(8):
                if (some >> bit) & 1:
                    self.event_maybe['flag%d' % bit] += 1
        self.err_maybe &= ~self.err

    def resolve_word(self, crossing, word):
        """The word that left for a crossing with alternatives, as the testbench saw it."""
        if crossing not in self.unresolved:
            return
        self.unresolved.remove(crossing)
        self._count_flags(word)
        self._unresolved_maybe()

    def _event_total(self, name):
        if name in ('lost', 'recovery', 'late'):
            return self.counters[name]
        return self.event_totals[name]

    def not_ready_lanes(self):
        mask = 0
        if self.state in ('hunt', 'wait'):
            restart_id = self.cfg.restart_id
            for lane, fifo in enumerate(self.fifos):
                if not fifo or not is_marker(fifo[0], restart_id):
                    mask |= 1 << lane
        else:
            for lane, fifo in enumerate(self.fifos):
                if not fifo:
                    mask |= 1 << lane
        return mask

    def _snapshot_registers(self, cycle):
        # Most cycles change no register state, so the last snapshot is shared
        # until one of its inputs moves.
        key = (self.err, self.err_maybe, self.irq_en, tuple(self.event_totals.values()),
               self.counters['lost'], self.counters['recovery'], self.counters['late'],
               tuple(self.counter_base.values()), tuple(self.event_maybe.values()),
               tuple(self.clear_slack.values()), tuple(self.last_error_lanes),
               self.not_ready_lanes())
        if key != self.snapshot_key:
            self.snapshot_key = key
            counts = {}
            totals = {}
            for name in COUNTER_NAMES:
                totals[name] = self._event_total(name)
                low = max(totals[name] - self.counter_base[name], 0)
                high = low + self.event_maybe[name] + self.clear_slack[name]
                counts[name] = (min(low, COUNTER_MAX), min(high, COUNTER_MAX))
            lane_err = 0
            for lane in self.last_error_lanes:
                lane_err |= 1 << lane
            self.snapshot_last = {'err': self.err, 'err_maybe': self.err_maybe,
                                  'irq_en': self.irq_en, 'counts': counts, 'totals': totals,
                                  'lane_err': lane_err, 'not_ready': key[-1]}
        self.snapshots[cycle] = self.snapshot_last
        self.snapshots.pop(cycle - SNAPSHOT_HISTORY, None)

    def _window(self, setup, since=None):
        # a read decided in setup cycle s shows the state of one of the cycles s - 3 to s - 1
        first = setup - READ_WINDOW
        if since is not None:
            first = max(first, since)
        window = [self.snapshots[c] for c in range(first, setup) if c in self.snapshots]
        if not window:
            # the model does not step in reset, so the last state before it holds
            earlier = [c for c in self.snapshots if c < setup]
            if earlier:
                window = [self.snapshots[max(earlier)]]
        return window

    def _err_read(self):
        window = self._window(self.setup, self.err_written)
        if not window:
            return None
        values = set()
        for snap in window:
            maybe = snap['err_maybe']
            sub = maybe
            while True:
                values.add(snap['err'] | sub)
                if sub == 0:
                    break
                sub = (sub - 1) & maybe
        return frozenset(values)

    def _counter_read(self, name):
        window = self._window(self.setup, self.counter_cleared[name])
        if not window:
            return None
        values = set()
        for snap in window:
            low, high = snap['counts'][name]
            values.update(range(low, high + 1))
        return frozenset(values)

    def _lane_read(self, addr):
        window = self._window(self.setup)
        if not window:
            return None
        key = 'lane_err' if addr in (REG['LANE_ERR0'], REG['LANE_ERR1']) else 'not_ready'
        shift = LOW_LANES if addr in (REG['LANE_ERR1'], REG['NOT_READY1']) else 0
        return frozenset((snap[key] >> shift) & 0xFFFFFFFF for snap in window)

    def irq_choices(self, cycle):
        """Levels of irq allowed in cycle, from the register state of the three cycles before."""
        window = self._window(cycle)
        if not window:
            return None
        levels = set()
        for snap in window:
            if snap['err'] & snap['irq_en']:
                levels.add(1)
            elif snap['err_maybe'] & snap['irq_en']:
                levels.update((0, 1))
            else:
                levels.add(0)
        return levels
