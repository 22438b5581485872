# =============================================================================
# cal_model.py
# Cycle-level reference model of vmt_cal_top
# =============================================================================

from collections import deque

import cal_algo
from cal_algo import (SYNC, SATURATED, EG_LOST, JET_LOST, INJECTED, LANE_OFF, RESYNC,
                      NUM_LANES)

# =============================================================================
# Constants
# =============================================================================
CYCLES_PER_XING = 10
NUM_IDS         = 128
FIFO_DEPTH      = 8
RESTART_DELAY   = 4
FRAME_BEATS     = 6
COMMIT_GAP      = 2
ACCESS_DELAY    = 3
IN_SPY_ROWS     = 16
OUT_SPY_ROWS    = 128
BUFFER_WORDS    = 12
ROW_WRITE_LAST  = 4
INJECT_READ_LAST = 5
ALL_LANES       = (1 << NUM_LANES) - 1
WORD_MASK       = 0xFFFFFFFF
COUNTER_MAX     = 0xFFFFFFFF
NEVER           = -(1 << 40)
ID_VALUE        = 0x56434A54

OP_NORMAL, OP_SPY, OP_INJECT = 0, 1, 2

CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_FREEZE = 1 << 3

# register offsets
ID          = 0x000
CTRL        = 0x004
STATUS      = 0x008
ERR         = 0x00C
IRQ_EN      = 0x010
FREEZE_MASK = 0x018
LANE_ERR0   = 0x020
LANE_ERR1   = 0x024
NOT_READY0  = 0x028
NOT_READY1  = 0x02C
LANE_EN0    = 0x030
LANE_EN1    = 0x034
MODE        = 0x040
LATENCY     = 0x048
RESTART_ID  = 0x050
EG_SEED     = 0x060
EG_HOE      = 0x064
EG_ISO      = 0x068
JET_SEED    = 0x06C
HT_THR      = 0x070
COS_BASE    = 0x080
SIN_BASE    = 0x0C0
CNT_BASE    = 0x100
CNT_FRAMES    = 0x100
CNT_SYNC      = 0x104
CNT_RECOVERY  = 0x108
CNT_SATURATED = 0x10C
CNT_EG_LOST   = 0x110
CNT_JET_LOST  = 0x114
CNT_DISCARD   = 0x118
MASK_BASE   = 0x200
MASK_WORDS  = 18
SPY_BUF     = 0x8000
SPY_CMD     = 0x8040

STAT_NAMES = ('pops', 'kept', 'discarded', 'recoveries', 'frames', 'sync', 'sync_pops',
              'resync', 'injected', 'saturated', 'eg_lost', 'jet_lost', 'sum_ovf', 'lost',
              'first_starts', 'commits', 'overflows', 'hunt_drops', 'markers_given_up')

COUNTER_NAMES = ('frames', 'sync', 'recovery', 'saturated', 'eg_lost', 'jet_lost', 'discard')

# offset, field mask, reset value
SHADOW_FIELDS = {
    MODE:       (0x30, 0),
    LATENCY:    (0x1FF, 200),
    RESTART_ID: (0x7F, 0),
    EG_SEED:    (0x3FF, 8),
    EG_HOE:     (0x1F, 4),
    EG_ISO:     (0xFFF, 8),
    JET_SEED:   (0x7FF, 10),
    HT_THR:     (0x7FFF, 60),
}
for _k in range(16):
    SHADOW_FIELDS[COS_BASE + 4 * _k] = (0x7FF, 0)
    SHADOW_FIELDS[SIN_BASE + 4 * _k] = (0x7FF, 0)

READ_ONLY = (ID, STATUS, LANE_ERR0, LANE_ERR1, NOT_READY0, NOT_READY1)

CMD_FIELDS = 0x7F | 0x3F << 8 | 1 << 16 | 1 << 17


def _signed11(value):
    return value - 0x800 if value & 0x400 else value


def is_marker(word, restart_id):
    return (word >> 257) & 1 == 1 and (word >> 256) & 1 == restart_id & 1


# =============================================================================
# Register bank
# =============================================================================

class Bank:
    def __init__(self, shadow):
        self.opmode = (shadow[MODE] >> 4) & 3
        self.latency = shadow[LATENCY]
        self.restart_id = shadow[RESTART_ID]
        self.cfg = {
            'eg_seed': shadow[EG_SEED], 'eg_hoe': shadow[EG_HOE], 'eg_iso': shadow[EG_ISO],
            'jet_seed': shadow[JET_SEED], 'ht_thr': shadow[HT_THR],
            'cos': [_signed11(shadow[COS_BASE + 4 * k]) for k in range(16)],
            'sin': [_signed11(shadow[SIN_BASE + 4 * k]) for k in range(16)],
            'latency': self.latency, 'restart_id': self.restart_id, 'opmode': self.opmode,
        }


def shadow_reset():
    return {offset: reset for offset, (_, reset) in SHADOW_FIELDS.items()}


# =============================================================================
# Crossing record
# =============================================================================

class Frame:
    __slots__ = ('t', 'release', 'ident', 'bank', 'beats', 'flags', 'injected', 'recorded')

    def __init__(self, t, release, ident, bank, beats, flags, injected, recorded):
        self.t = t
        self.release = release
        self.ident = ident
        self.bank = bank
        self.beats = beats
        self.flags = flags
        self.injected = injected
        self.recorded = recorded

    @property
    def last_beat(self):
        return self.release + FRAME_BEATS - 1


# =============================================================================
# Model
# =============================================================================

class CalModel:
    def __init__(self, log=None):
        self.log = log or (lambda text: None)
        self.errors = []
        self.pops = []
        self.frames = []
        self.stats = dict.fromkeys(STAT_NAMES, 0)

        # spy RAMs survive reset and start unknown
        self.spy_in = [[None] * NUM_LANES for _ in range(IN_SPY_ROWS)]
        self.spy_in_status = [None] * IN_SPY_ROWS
        self.spy_out = [None] * OUT_SPY_ROWS
        self._reset_state(0)
        self.in_reset = True
        self.released_at = None

    # =========================================================================
    # Reset
    # =========================================================================
    def _reset_state(self, cycle):
        self.cycle = cycle

        # registers
        self.enable = False
        self.freeze = False
        self.err = 0
        self.irq_en = 0
        self.freeze_mask = 0
        self.lane_en = ALL_LANES
        self.tower_mask = 0
        self.lane_err = 0
        self.last_id = 0
        self.counters = dict.fromkeys(COUNTER_NAMES, 0)
        self.shadow = shadow_reset()
        self.banks = [Bank(self.shadow), Bank(self.shadow)]
        self.active = 0
        self.commit_pending = False
        self.commit_cycle = None
        self.buffer = [None] * BUFFER_WORDS
        self.command = None

        # alignment
        self.fifos = [deque() for _ in range(NUM_LANES)]
        self.overflow = [False] * NUM_LANES
        self.state = 'idle'
        self.next_pop = None
        self.restart_pop = None
        self.counter = 0
        self.inject_row = 0
        self.last_pop = None
        self.last_release = None
        self.resync_pending = True
        self.recovery_at = None
        self.to_inject = False

        # frames and recording
        self.queue = deque()
        self.current = None
        self.bank_last_beat = [NEVER, NEVER]
        self.recorded_last_beat = NEVER
        self.last_row_write = None
        self.row_write = None
        self.read_request = None
        self.read_window = None
        self.injection_words = None

        # per-cycle inputs and scheduled register events
        self.arrivals = []
        self.writes = []
        self.events = {}
        self.irq_at = {}
        self.idle_commit = False

    def reset(self, cycle):
        self._reset_state(cycle)
        self.in_reset = True
        self.released_at = None
        self.log('reset at cycle %d' % cycle)

    def release(self, cycle):
        self.in_reset = False
        self.released_at = cycle
        self.irq_at = {cycle: 0}

    def error(self, text):
        self.errors.append('cycle %d: %s' % (self.cycle, text))

    def _count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    # =========================================================================
    # Inputs
    # =========================================================================
    def lane_word(self, cycle, lane, word):
        if self.in_reset:
            return
        self.arrivals.append((lane, word))

    def lane_words(self, cycle, words):
        """Every lane word of one cycle, from a dict of lane and word."""
        if not self.in_reset:
            self.arrivals.extend(words.items())

    @property
    def bank(self):
        return self.banks[self.active]

    # =========================================================================
    # One cycle
    # =========================================================================
    def step(self, cycle):
        self.cycle = cycle
        if self.in_reset:
            self.arrivals = []
            self.writes = []
            return None

        arrivals = self.arrivals
        self.arrivals = []
        mode = self.state
        self.idle_commit = False
        self.to_inject = False
        popped = False

        # pops
        if mode in ('read', 'inject') and cycle == self.next_pop:
            popped = True
            self._commit_at_pop(cycle)
            if mode == 'inject':
                self._pop_injected(cycle)
            else:
                self._pop_links(cycle, (self.counter + 1) % NUM_IDS, restart=False)
        elif mode == 'hunt' and self.bank.opmode == OP_INJECT:
            self._enter_injection(cycle)
        elif mode == 'hunt' and cycle == self.restart_pop:
            popped = True
            self._commit_at_pop(cycle)
            self._pop_links(cycle, self.bank.restart_id, restart=True)

        if not popped and mode in ('idle', 'hunt'):
            self.idle_commit = self._commit_ready(cycle, COMMIT_GAP - 1)

        # lane words
        if mode == 'read' or (mode == 'hunt' and popped):
            self._store(arrivals)
        elif mode == 'hunt' and not self.to_inject:
            self._hunt(cycle, arrivals)

        beat = self._frame_port(cycle)
        self._end_of_cycle(cycle)
        return beat

    def _store(self, arrivals):
        for lane, word in arrivals:
            if not (self.lane_en >> lane) & 1:
                continue
            fifo = self.fifos[lane]
            if len(fifo) >= FIFO_DEPTH:
                self.overflow[lane] = True
                self._count('overflows')
                continue
            fifo.append(word)

    def _hunt(self, cycle, arrivals):
        restart_id = self.bank.restart_id
        enabled = [lane for lane in range(NUM_LANES) if (self.lane_en >> lane) & 1]
        if self.restart_pop is None:
            if all(self.fifos[lane] and is_marker(self.fifos[lane][0], restart_id)
                   for lane in enabled):
                # every head is a marker from this cycle c on
                self.restart_pop = cycle + RESTART_DELAY
                if self.last_pop is not None:
                    self.restart_pop = max(self.restart_pop, self.last_pop + CYCLES_PER_XING)
                self.log('markers complete at %d, restart pop at %d' % (cycle, self.restart_pop))
        if self.restart_pop is not None:
            self._store(arrivals)
            return

        words = dict(arrivals)
        for lane in enabled:
            fifo = self.fifos[lane]
            word = words.get(lane)
            if not fifo:
                if word is not None and is_marker(word, restart_id):
                    fifo.append(word)
                elif word is not None:
                    self._count('hunt_drops')
                continue
            # a lane that pops while hunting restarts after any word it lost
            if not is_marker(fifo[0], restart_id):
                fifo.popleft()
                self.overflow[lane] = False
            elif word is not None and len(fifo) == FIFO_DEPTH:
                # a full lane gives up its marker only to take the next word
                fifo.popleft()
                self.overflow[lane] = False
                self._count('markers_given_up')
            if word is not None:
                fifo.append(word)

    # =========================================================================
    # Pops
    # =========================================================================
    def _pop_links(self, cycle, ident, restart):
        bank = self.bank
        restart_id = bank.restart_id
        lanes = []
        error_lanes = 0
        flag1_expected = int(ident == restart_id)
        for lane in range(NUM_LANES):
            if not (self.lane_en >> lane) & 1:
                lanes.append(None)
                continue
            fifo = self.fifos[lane]
            if not fifo:
                lanes.append(None)
                error_lanes |= 1 << lane
                continue
            word = fifo[0]
            lanes.append(word)
            if ((word >> 256) & 1 != ident & 1 or (word >> 257) & 1 != flag1_expected
                    or self.overflow[lane]):
                error_lanes |= 1 << lane
        self.overflow = [False] * NUM_LANES

        if error_lanes:
            # A failed restart pop keeps no marker. Kept markers would make the next
            # restart pop wait out a full lane's overflow and fail again.
            keep = not restart and ident in ((restart_id - 1) % NUM_IDS, restart_id)
            for fifo in self.fifos:
                if fifo and not (keep and (fifo[0] >> 257) & 1):
                    fifo.popleft()
            self.lane_err = error_lanes
        else:
            for fifo in self.fifos:
                if fifo:
                    fifo.popleft()

        lost = 0 if self.last_pop is None else (ident - self.counter - 1) % NUM_IDS
        resync = restart or self.resync_pending
        kept = self._release_rule(cycle, bank)
        sync = bool(error_lanes)
        self._crossing(cycle, ident, lanes, sync, resync, kept, injected=False,
                       restart=restart, lost=lost, error_lanes=error_lanes, row=None)

        # what follows the pop
        if bank.opmode == OP_INJECT:
            self.state = 'inject'
            self.next_pop = cycle + CYCLES_PER_XING
            self.inject_row = 0
            self.resync_pending = True
            self.to_inject = True
            self._request_row(cycle)
        elif sync:
            self.state = 'hunt'
            self.next_pop = None
            self.restart_pop = None
            self.recovery_at = cycle
        else:
            self.state = 'read'
            self.next_pop = cycle + CYCLES_PER_XING
            self.restart_pop = None

    def _pop_injected(self, cycle):
        bank = self.bank
        ident = (self.counter + 1) % NUM_IDS
        row = self.inject_row
        self.inject_row = (row + 1) % IN_SPY_ROWS
        if self.injection_words is None or self.injection_words[0] != row:
            self.error('injected pop of row %d without a read of that row' % row)
            lanes = [None] * NUM_LANES
        else:
            lanes = self.injection_words[1]
        self.injection_words = None
        unknown = [lane for lane in range(NUM_LANES)
                   if lanes[lane] is None and (self.lane_en >> lane) & 1]
        if unknown:
            self.error('injected row %d holds unwritten lanes %s' % (row, unknown[:6]))
        kept = self._release_rule(cycle, bank)
        self._crossing(cycle, ident, lanes, False, self.resync_pending, kept, injected=True,
                       restart=False, lost=0, error_lanes=0, row=row)
        if bank.opmode == OP_INJECT:
            self.next_pop = cycle + CYCLES_PER_XING
            self._request_row(cycle)
        else:
            self._start_hunt()
            self._count('first_starts')

    def _enter_injection(self, cycle):
        # the first hunting cycle under an inject bank; no pop and no lane word stored
        self.state = 'inject'
        self.counter = (self.bank.restart_id - 1) % NUM_IDS
        self.next_pop = cycle + CYCLES_PER_XING
        if self.last_pop is not None:
            self.next_pop = max(self.next_pop, self.last_pop + CYCLES_PER_XING)
        self.restart_pop = None
        self.inject_row = 0
        self.resync_pending = True
        self.to_inject = True
        self._request_row(cycle)
        self.log('injection from hunting at %d, first pop at %d' % (cycle, self.next_pop))

    def _request_row(self, cycle):
        # a read that meets a row write under way ends five cycles after it
        last = cycle + INJECT_READ_LAST
        if self.last_row_write is not None and cycle <= self.last_row_write + ROW_WRITE_LAST:
            last = self.last_row_write + ROW_WRITE_LAST + INJECT_READ_LAST
        self.read_request = self.inject_row
        self.read_window = (cycle + 1, last)

    def _start_hunt(self):
        self.state = 'hunt'
        self.next_pop = None
        self.restart_pop = None
        self._flush()

    def _flush(self):
        for fifo in self.fifos:
            fifo.clear()
        self.overflow = [False] * NUM_LANES

    def _release_rule(self, cycle, bank):
        release = cycle + bank.latency
        return self.last_release is None or release >= self.last_release + FRAME_BEATS

    def _crossing(self, cycle, ident, lanes, sync, resync, kept, injected, restart, lost,
                  error_lanes, row):
        bank_index = self.active
        bank = self.bank
        self.last_pop = cycle
        self.counter = ident
        self._count('pops')
        if lost:
            self._count('lost', lost)
        record = {'cycle': cycle, 'ident': ident, 'bank': bank_index, 'kept': kept,
                  'sync': sync, 'resync': resync and kept, 'injected': injected, 'lost': lost,
                  'restart': restart, 'row': row, 'error_lanes': error_lanes}
        self.pops.append(record)
        if sync:
            self._count('sync_pops')

        if not kept:
            self.resync_pending = True
            self._count('discarded')
            self._schedule(cycle + 2, 'discard')
            self.log('pop %d id %d discarded' % (cycle, ident))
            return

        self.resync_pending = False
        self.last_id = ident
        release = cycle + bank.latency
        self.last_release = release
        self._count('kept')

        flags = 0
        if injected:
            flags |= 1 << INJECTED
        if cal_algo.core_lane_off(self.lane_en):
            flags |= 1 << LANE_OFF
        if resync:
            flags |= 1 << RESYNC
            self._count('resync')
        if sync:
            beats = cal_algo.sync_frame(ident, bank_index, flags)
        else:
            towers = cal_algo.grid_from_lanes(lanes, self.lane_en, self.tower_mask)
            results = cal_algo.process(towers, bank.cfg)
            beats = cal_algo.pack_frame(ident, bank_index, flags, results)
        flags = (beats[0] >> 8) & 0xFF

        # spy admission at the pop
        recorded = False
        if not self.freeze:
            if injected:
                recorded = True
            elif bank.opmode == OP_SPY:
                recorded = True
                status = ident | int(sync) << 7 | int(resync) << 8 | bank_index << 9
                self.row_write = (ident % IN_SPY_ROWS, lanes, status)
                self.last_row_write = cycle

        frame = Frame(cycle, release, ident, bank_index, beats, flags, injected, recorded)
        self.queue.append(frame)
        self.frames.append({'release': release, 'ident': ident, 'beats': beats,
                            'flags': flags, 't': cycle, 'bank': bank_index,
                            'injected': injected})
        self.bank_last_beat[bank_index] = frame.last_beat
        if recorded:
            self.recorded_last_beat = frame.last_beat

    # =========================================================================
    # Commit
    # =========================================================================
    def _commit_ready(self, cycle, gap):
        if not self.commit_pending or cycle < self.commit_cycle + gap:
            return False
        return self.bank_last_beat[1 - self.active] <= cycle - COMMIT_GAP

    def _commit_at_pop(self, cycle):
        if self._commit_ready(cycle, COMMIT_GAP):
            self._apply_commit(cycle)

    def _apply_commit(self, cycle):
        standby = 1 - self.active
        self.banks[standby] = Bank(self.shadow)
        self.active = standby
        self.commit_pending = False
        self._count('commits')
        self.log('commit at %d, bank %d active' % (cycle, standby))

    # =========================================================================
    # Frame port
    # =========================================================================
    def _frame_port(self, cycle):
        if self.current is None and self.queue and self.queue[0].release <= cycle:
            self.current = self.queue.popleft()
            if self.current.release < cycle:
                self.error('frame of id %d missed its release %d'
                           % (self.current.ident, self.current.release))
        frame = self.current
        if frame is None:
            return None
        index = cycle - frame.release
        beat = (index == 0, frame.beats[index])
        if index == FRAME_BEATS - 1:
            self.current = None
            self._frame_sent(cycle, frame)
        return beat

    def _frame_sent(self, cycle, frame):
        flags = frame.flags
        self._count('frames')
        if flags & 1 << SYNC:
            self._count('sync')
        for bit, name in ((SATURATED, 'saturated'), (EG_LOST, 'eg_lost'),
                          (JET_LOST, 'jet_lost'), (INJECTED, 'injected')):
            if flags & 1 << bit:
                self._count(name)
        if flags & 1 << cal_algo.SUM_OVF:
            self._count('sum_ovf')

        # counted and added to ERR in the cycle after the last beat
        names = ['frames']
        if flags & 1 << SYNC:
            names.append('sync')
        if flags & 1 << SATURATED:
            names.append('saturated')
        if flags & 1 << EG_LOST:
            names.append('eg_lost')
        if flags & 1 << JET_LOST:
            names.append('jet_lost')
        for name in names:
            self._schedule(cycle + 2, name)
        self._schedule(cycle + 2, ('err', flags))
        if frame.recorded:
            self.spy_out[frame.ident] = list(frame.beats)

    def _schedule(self, visible, event):
        self.events.setdefault(visible, []).append(event)

    # =========================================================================
    # End of cycle
    # =========================================================================
    def _end_of_cycle(self, cycle):
        if self.idle_commit:
            self._apply_commit(cycle)

        # frame events that land in the next cycle, with the mask of this one
        events = self.events.pop(cycle + 1, ())
        err_add = 0
        for event in events:
            if isinstance(event, tuple):
                err_add |= event[1]
        freeze_now = bool(err_add & self.freeze_mask)

        old_enable = self.enable
        cleared = set()
        err_clear = 0
        for action in self.writes:
            kind = action[0]
            if kind == 'ctrl':
                data = action[1]
                self.enable = bool(data & CTRL_ENABLE)
                self.freeze = bool(data & CTRL_FREEZE)
                if data & CTRL_COMMIT:
                    self.commit_pending = True
                    self.commit_cycle = cycle
            elif kind == 'err':
                err_clear |= action[1]
            elif kind == 'counter':
                cleared.add(action[1])
            else:
                action[1]()
        self.writes = []

        # row moves of the datapath start after a command of the same cycle
        if self.row_write is not None:
            slot, lanes, status = self.row_write
            self.spy_in[slot] = lanes
            self.spy_in_status[slot] = status
            self.row_write = None
        if self.read_request is not None:
            self.injection_words = (self.read_request, list(self.spy_in[self.read_request]))
            self.read_request = None

        self.err = (self.err & ~err_clear) | err_add
        if freeze_now:
            self.freeze = True
            self.log('spy frozen by flags %s' % cal_algo.flag_text(err_add & self.freeze_mask))
        for event in events:
            if isinstance(event, str) and event not in cleared:
                self.counters[event] = min(self.counters[event] + 1, COUNTER_MAX)
        for name in cleared:
            self.counters[name] = 0

        # state for the next cycle
        if self.to_inject:
            self._flush()
        if self.enable and not old_enable:
            self._start_hunt()
            self.resync_pending = True
            self._count('first_starts')
        elif old_enable and not self.enable:
            self.state = 'idle'
            self.next_pop = None
            self.restart_pop = None
            self._flush()
            self.recovery_at = None
        if self.recovery_at == cycle and self.state == 'hunt':
            self._count('recoveries')
            self._schedule(cycle + 2, 'recovery')
        self.recovery_at = None

        self.irq_at[cycle + 1] = int(bool(self.err & self.irq_en))
        self.irq_at.pop(cycle - 32, None)

    # =========================================================================
    # Outputs and queries
    # =========================================================================
    def irq(self, cycle):
        if self.in_reset:
            return 0
        if cycle in self.irq_at:
            return self.irq_at[cycle]
        if cycle == self.cycle + 1 or not self.irq_at:
            return int(bool(self.err & self.irq_en))
        return None

    def idle(self, cycle):
        return not self.enable and max(self.bank_last_beat) < cycle

    def not_ready(self):
        hunting = self.state == 'hunt'
        restart_id = self.bank.restart_id
        bits = 0
        for lane in range(NUM_LANES):
            if not (self.lane_en >> lane) & 1:
                continue
            fifo = self.fifos[lane]
            if not fifo or (hunting and not is_marker(fifo[0], restart_id)):
                bits |= 1 << lane
        return bits

    def status(self, cycle):
        frozen = self.freeze and self.recorded_last_beat < cycle
        return (int(self.state == 'read') | int(self.state == 'hunt') << 1
                | int(self.commit_pending) << 2 | int(self.idle(cycle)) << 4
                | self.active << 5 | int(self.state == 'inject') << 6 | int(frozen) << 7
                | self.last_id << 8)

    def spy_busy(self, cycle, output):
        """Whether a command write with its access cycle in this cycle is refused."""
        mode = self.bank.opmode
        if output:
            return ((mode in (OP_SPY, OP_INJECT) and not self.freeze)
                    or self.recorded_last_beat >= cycle)
        if mode == OP_INJECT or (mode == OP_SPY and not self.freeze):
            return True
        if (self.last_row_write is not None
                and self.last_row_write < cycle <= self.last_row_write + ROW_WRITE_LAST):
            return True
        return (self.read_window is not None
                and self.read_window[0] <= cycle <= self.read_window[1])

    # =========================================================================
    # Register file
    # =========================================================================
    def apb_access(self, cycle, write, addr, data=0, strb=0xF):
        if self.in_reset:
            self.error('APB access completed while rst_n is low')
            return None, None
        if self.released_at is not None and cycle < self.released_at + ACCESS_DELAY:
            self.error('APB access completed %d cycles after reset release'
                       % (cycle - self.released_at))
        self.cycle = cycle
        mapped = self._mapped(addr)
        if addr & 3 or not mapped:
            return True, None if write else 0
        if not write:
            return False, self._read(cycle, addr)
        if strb != 0xF or addr in READ_ONLY:
            return True, None
        return self._write(cycle, addr, data & WORD_MASK), None

    def _mapped(self, addr):
        return (addr in (ID, CTRL, STATUS, ERR, IRQ_EN, FREEZE_MASK, LANE_ERR0, LANE_ERR1,
                         NOT_READY0, NOT_READY1, LANE_EN0, LANE_EN1, SPY_CMD)
                or addr in SHADOW_FIELDS
                or CNT_BASE <= addr < CNT_BASE + 4 * len(COUNTER_NAMES)
                or MASK_BASE <= addr < MASK_BASE + 4 * MASK_WORDS
                or SPY_BUF <= addr < SPY_BUF + 4 * BUFFER_WORDS)

    def _read(self, cycle, addr):
        if addr == ID:
            return ID_VALUE
        if addr == CTRL:
            return int(self.enable) | int(self.freeze) << 3
        if addr == STATUS:
            return self.status(cycle)
        if addr == ERR:
            return self.err
        if addr == IRQ_EN:
            return self.irq_en
        if addr == FREEZE_MASK:
            return self.freeze_mask
        if addr == LANE_ERR0:
            return self.lane_err & WORD_MASK
        if addr == LANE_ERR1:
            return self.lane_err >> 32
        if addr == NOT_READY0:
            return self.not_ready() & WORD_MASK
        if addr == NOT_READY1:
            return self.not_ready() >> 32
        if addr == LANE_EN0:
            return self.lane_en & WORD_MASK
        if addr == LANE_EN1:
            return self.lane_en >> 32
        if addr in SHADOW_FIELDS:
            return self.shadow[addr]
        if CNT_BASE <= addr < CNT_BASE + 4 * len(COUNTER_NAMES):
            return self.counters[COUNTER_NAMES[(addr - CNT_BASE) // 4]]
        if MASK_BASE <= addr < MASK_BASE + 4 * MASK_WORDS:
            return (self.tower_mask >> (32 * ((addr - MASK_BASE) // 4))) & WORD_MASK
        if SPY_BUF <= addr < SPY_BUF + 4 * BUFFER_WORDS:
            return self.buffer[(addr - SPY_BUF) // 4]
        return self.command

    def _write(self, cycle, addr, data):
        if addr == CTRL:
            if data & CTRL_COMMIT and self.commit_pending:
                return True
            self.writes.append(('ctrl', data))
            return False
        if addr in SHADOW_FIELDS:
            if self.commit_pending:
                return True
            if addr == LATENCY and not 64 <= data <= 511:
                return True
            if addr == MODE and (data >> 4) & 3 == 3:
                return True
            value = data & SHADOW_FIELDS[addr][0]
            self.writes.append(('call', lambda: self.shadow.__setitem__(addr, value)))
            return False
        if addr == ERR:
            self.writes.append(('err', data & 0xFF))
            return False
        if addr == IRQ_EN:
            self.writes.append(('call', lambda: setattr(self, 'irq_en', data & 0xFF)))
            return False
        if addr == FREEZE_MASK:
            self.writes.append(('call', lambda: setattr(self, 'freeze_mask', data & 0xFF)))
            return False
        if CNT_BASE <= addr < CNT_BASE + 4 * len(COUNTER_NAMES):
            self.writes.append(('counter', COUNTER_NAMES[(addr - CNT_BASE) // 4]))
            return False
        if addr in (LANE_EN0, LANE_EN1) or MASK_BASE <= addr < MASK_BASE + 4 * MASK_WORDS:
            if not self.idle(cycle):
                return True
            self.writes.append(('call', lambda: self._static_write(addr, data)))
            return False
        if SPY_BUF <= addr < SPY_BUF + 4 * BUFFER_WORDS:
            self.writes.append(('call', lambda: self.buffer.__setitem__((addr - SPY_BUF) // 4,
                                                                        data)))
            return False
        return self._spy_command(cycle, data)

    def _static_write(self, addr, data):
        if addr == LANE_EN0:
            self.lane_en = (self.lane_en & ~WORD_MASK) | data
        elif addr == LANE_EN1:
            self.lane_en = (self.lane_en & WORD_MASK) | (data & 0xF) << 32
        else:
            shift = 32 * ((addr - MASK_BASE) // 4)
            self.tower_mask = (self.tower_mask & ~(WORD_MASK << shift)) | data << shift

    # =========================================================================
    # Spy window
    # =========================================================================
    def _spy_command(self, cycle, data):
        row = data & 0x7F
        lane = (data >> 8) & 0x3F
        output = (data >> 16) & 1
        if (not output and row >= IN_SPY_ROWS) or lane >= NUM_LANES or (output and lane):
            return True
        if self.spy_busy(cycle, output):
            return True
        self.writes.append(('call', lambda: self._move_row(data)))
        return False

    def _move_row(self, data):
        row = data & 0x7F
        lane = (data >> 8) & 0x3F
        output = (data >> 16) & 1
        to_row = (data >> 17) & 1
        self.command = data & CMD_FIELDS
        if output and to_row:
            words = self.buffer
            beats = None
            if None not in words:
                beats = [words[2 * k] | words[2 * k + 1] << 32 for k in range(FRAME_BEATS)]
            self.spy_out[row] = beats
        elif output:
            beats = self.spy_out[row]
            for k in range(FRAME_BEATS):
                self.buffer[2 * k] = None if beats is None else beats[k] & WORD_MASK
                self.buffer[2 * k + 1] = None if beats is None else beats[k] >> 32
        elif to_row:
            words = self.buffer[:9]
            value = None
            if None not in words:
                value = (words[8] & 3) << 256
                for w in range(8):
                    value |= words[w] << (32 * w)
            self.spy_in[row][lane] = value
        else:
            word = self.spy_in[row][lane]
            for w in range(8):
                self.buffer[w] = None if word is None else (word >> (32 * w)) & WORD_MASK
            self.buffer[8] = None if word is None else word >> 256
            self.buffer[9] = self.spy_in_status[row]
            self.buffer[10] = None
            self.buffer[11] = None
