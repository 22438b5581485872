# =============================================================================
# pix_model.py
# Transaction-level model of the pixel readout
# =============================================================================

from bisect import bisect_left
from collections import deque

# =============================================================================
# Constants
# =============================================================================
PIX_COLS       = 64
PIX_ROWS       = 64
PIX_PIXELS     = PIX_COLS * PIX_ROWS
REGION_COLS    = PIX_COLS // 2
REGION_ROWS    = PIX_ROWS // 2
CORE_SIDE      = 4
SLOTS          = 8
TOT_MAX        = 15
TICKS          = 512
BCIDS          = 4096
L1IDS          = 65536
TAGS           = 32
XING_CYCLES    = 10
LAT_MIN        = 16
LAT_MAX        = 511
LAT_RESET      = 100
MASK_WORDS     = PIX_PIXELS // 32
FIFO_DEPTH     = 16
COUNTER_MAX    = 0xFFFFFFFF
ID_VALUE       = 0x50580100
ALL_PIXELS     = (1 << PIX_PIXELS) - 1
NEVER          = -(1 << 40)

# A trigger is judged on the tags held in the cycle of its strobe, so a trailer
# taken in that cycle still holds its tag, and a model crossing can be worked
# out as soon as its strobe is sampled.
DECISION_DELAY = 0
DECISION_MAX   = DECISION_DELAY

# word types
HEADER  = 1
HITS    = 2
TRAILER = 3

# event flags
HIT_LOST   = 1 << 0
TRIG_LOST  = 1 << 1
INJECTED   = 1 << 2
STROBE_ERR = 1 << 3
FLAG_NAMES = ('HIT_LOST', 'TRIG_LOST', 'INJECTED', 'STROBE_ERR')

# ERR bits
ERR_STROBE       = 1 << 0
ERR_TRIG_REFUSED = 1 << 1
ERR_HIT_LOST     = 1 << 2

# register offsets
ID           = 0x00
CTRL         = 0x04
LATENCY      = 0x08
STATUS       = 0x0C
FIFO_LEVEL0  = 0x10
FIFO_LEVEL1  = 0x14
ERR          = 0x18
IRQ_EN       = 0x1C
INJ_CTRL     = 0x20
INJ_CMD      = 0x24
MASK_ADDR    = 0x28
MASK_DATA    = 0x2C
CNT_TRIG     = 0x30
CNT_REFUSED  = 0x34
CNT_EVENTS   = 0x38
CNT_HIT_LOST = 0x3C

CTRL_ENABLE   = 1 << 0
CTRL_TRIG_EN  = 1 << 1
STATUS_IDLE   = 1 << 8
INJ_TRIG_BIT  = 1 << 8
MASK_INJECT   = 1 << 8
COUNTERS      = {CNT_TRIG: 'trig', CNT_REFUSED: 'refused', CNT_EVENTS: 'events',
                 CNT_HIT_LOST: 'hit_lost'}
READ_ONLY     = (ID, STATUS, FIFO_LEVEL0, FIFO_LEVEL1)
MAPPED        = (ID, CTRL, LATENCY, STATUS, FIFO_LEVEL0, FIFO_LEVEL1, ERR, IRQ_EN, INJ_CTRL,
                 INJ_CMD, MASK_ADDR, MASK_DATA) + tuple(COUNTERS)

# A register read within this many cycles of a change it depends on has no
# single expected value, because the change crosses the pipeline meanwhile.
SETTLE_CYCLES = 40

# STATUS.IDLE reads clear for this many cycles after a strobe with ENABLE set
IDLE_HOLD     = 16


# =============================================================================
# Geometry
# =============================================================================

def pixel_bit(row, col):
    return PIX_COLS * row + col


def pixel_place(bit):
    """Region id and pixel index in the region of a pix_hit bit."""
    row, col = divmod(bit, PIX_COLS)
    region = (row // 2) * REGION_COLS + col // 2
    return region, 2 * (row % 2) + (col % 2)


def region_coords(region):
    """Region column and region row of a region id."""
    row, col = divmod(region, REGION_COLS)
    return col, row


def readout_key(region):
    col, row = region_coords(region)
    return (col // CORE_SIDE, row // CORE_SIDE, CORE_SIDE * (row % CORE_SIDE) + col % CORE_SIDE)


PLACE = [pixel_place(bit) for bit in range(PIX_PIXELS)]
ORDER = [0] * (REGION_COLS * REGION_ROWS)
for _rank, _region in enumerate(sorted(range(REGION_COLS * REGION_ROWS), key=readout_key)):
    ORDER[_region] = _rank


def bits_of(value):
    """Set bit positions of an int, sparse ints being the common case."""
    bits = []
    while value:
        low = value & -value
        bits.append(low.bit_length() - 1)
        value ^= low
    return bits


def as_bits(hits):
    if isinstance(hits, int):
        return bits_of(hits)
    return [pixel_bit(*hit) if isinstance(hit, tuple) else hit for hit in hits]


# =============================================================================
# Words
# =============================================================================

def record_word(region, hit_map, tots):
    col, row = region_coords(region)
    tot = 0
    for p in range(4):
        if (hit_map >> p) & 1:
            tot |= tots[p] << (4 * p)
    return (col << 25) | (row << 20) | (hit_map << 16) | tot


def header_word(tag, l1id, bcid, count, flags):
    return (HEADER << 62) | (tag << 57) | (l1id << 41) | (bcid << 29) | (count << 18) | flags


def trailer_word(tag, l1id, count, flags):
    return (TRAILER << 62) | (tag << 57) | ((l1id & 0xFF) << 49) | (count << 38) | flags


def hits_word(first, second=None):
    word = (HITS << 62) | (((1 << 30) | first) << 31)
    if second is not None:
        word |= (1 << 30) | second
    return word


def event_words(tag, l1id, bcid, flags, records):
    count = len(records)
    words = [header_word(tag, l1id, bcid, count, flags)]
    for k in range(0, count, 2):
        words.append(hits_word(records[k], records[k + 1] if k + 1 < count else None))
    words.append(trailer_word(tag, l1id, count, flags))
    return words


def decode_record(record):
    return {'col': record >> 25, 'row': (record >> 20) & 0x1F, 'hit_map': (record >> 16) & 0xF,
            'tot': [(record >> (4 * p)) & 0xF for p in range(4)]}


def flag_text(flags):
    return '|'.join(name for bit, name in enumerate(FLAG_NAMES) if (flags >> bit) & 1) or '-'


def word_text(word):
    kind = word >> 62
    if kind == HEADER:
        return ('header tag %d l1id %d bcid %d count %d flags %s'
                % ((word >> 57) & 0x1F, (word >> 41) & 0xFFFF, (word >> 29) & 0xFFF,
                   (word >> 18) & 0x7FF, flag_text(word & 0xF)))
    if kind == TRAILER:
        return ('trailer tag %d l1id %d count %d flags %s'
                % ((word >> 57) & 0x1F, (word >> 49) & 0xFF, (word >> 38) & 0x7FF,
                   flag_text(word & 0xF)))
    if kind == HITS:
        halves = []
        for half in ((word >> 31) & 0x7FFFFFFF, word & 0x7FFFFFFF):
            if half >> 30:
                fields = decode_record(half & 0x3FFFFFFF)
                halves.append('(%d,%d) map %x tot %s' % (fields['col'], fields['row'],
                                                          fields['hit_map'], fields['tot']))
            else:
                halves.append('empty' if not half else 'invalid 0x%08x' % half)
        return 'hits ' + ' / '.join(halves)
    return 'bad type 0x%016x' % word


# =============================================================================
# Events
# =============================================================================

class Event:
    __slots__ = ('index', 'tag', 'l1id', 'bcid', 'flags', 'records', 'regions', 'crossing',
                 'cycle', 'trailer_cycle', 'lost_pixels', 'slots', 'words')

    def __init__(self, index, tag, l1id, bcid, flags, crossing, cycle):
        self.index = index
        self.tag = tag
        self.l1id = l1id
        self.bcid = bcid
        self.flags = flags
        self.crossing = crossing
        self.cycle = cycle
        self.records = []
        self.regions = []
        self.slots = []
        self.trailer_cycle = None
        self.lost_pixels = 0
        self.words = None

    def finish(self):
        pairs = sorted(zip(self.regions, self.records), key=lambda pair: ORDER[pair[0]])
        self.regions = [region for region, _ in pairs]
        self.records = [record for _, record in pairs]
        self.words = event_words(self.tag, self.l1id, self.bcid, self.flags, self.records)

    def text(self):
        return ('event %d tag %d l1id %d bcid %d flags %s records %d'
                % (self.index, self.tag, self.l1id, self.bcid, flag_text(self.flags),
                   len(self.records)))


class Slot:
    __slots__ = ('tick', 'hit_map', 'tots', 'state', 'tag')

    def __init__(self, tick, hit_map):
        self.tick = tick
        self.hit_map = hit_map
        self.tots = [0, 0, 0, 0]
        self.state = 'waiting'
        self.tag = None


class Pixel:
    __slots__ = ('slot', 'count', 'open')

    def __init__(self, slot):
        self.slot = slot
        self.count = 1
        self.open = True


# =============================================================================
# Model
# =============================================================================

class PixModel:
    """hold is 'early' when a triggered slot is free from the next strobe, 'late'
    when it stays taken until its event's trailer has been taken."""

    def __init__(self, hold='late'):
        self.hold = hold
        self.events = []
        self.trailers = []
        self.totals = {'crossings': 0, 'pixel_hits': 0, 'lost_pixels': 0, 'lost_regions': 0,
                       'triggers': 0, 'refused': 0, 'accepted': 0, 'ignored_strobes': 0,
                       'late_strobes': 0}
        self.reset()

    # =========================================================================
    # Reset
    # =========================================================================
    def reset(self, cycle=None):
        self.ctrl = 0
        self.latency = LAT_RESET
        self.irq_en = 0
        self.inj_width = 1
        self.inj_trig = 0
        self.mask_word = 0
        self.mask_select = 0
        self.enable_mask = ALL_PIXELS
        self.inject_mask = 0
        self.armed = False
        self.start_cycle = None
        self.err = 0
        self.counters = {'trig': 0, 'refused': 0, 'events': 0, 'hit_lost': 0}
        self.started = False
        self.last_applied = None
        self.enabled_strobes = deque(maxlen=3)
        self.queue = deque()
        self.last_count = cycle if cycle is not None else 0
        self.last_release = NEVER

        # crossing timing
        self.crossing = 0
        self.next_bcid = 0
        self.ring = [None] * TICKS
        self.inj_left = 0

        # trigger state
        self.l1_count = 0
        self.next_tag = 0
        self.trig_lost = False
        self.strobe_err = False

        # regions
        self.regions = {}
        self.waiting = {}
        self.pixels = {}
        self.held = deque()

        # events before this reset never leave
        for event in self.events[len(self.trailers):]:
            event.trailer_cycle = -1
        self.first_event = len(self.events)
        self.trailers = list(self.trailers) + [-1] * (len(self.events) - len(self.trailers))

    # =========================================================================
    # Inputs
    # =========================================================================
    def strobe(self, cycle, hits=(), trig=0, bcr=0, ecr=0):
        """A bx_strobe sampled in cycle, before any APB transfer completing then.
        Returns 'applied', 'late' or 'early'."""
        kind = 'applied'
        if self.started:
            gap = cycle - self.last_applied
            if gap < XING_CYCLES:
                kind = 'early'
            elif gap > XING_CYCLES:
                kind = 'late'
        self.started = True
        if self.ctrl & CTRL_ENABLE:
            self.enabled_strobes.append((cycle, kind))
        if kind != 'applied':
            self.err |= ERR_STROBE
            self.last_count = cycle
            self.queue.append(('strobe_err', cycle))
        if kind == 'early':
            self.totals['ignored_strobes'] += 1
            return kind
        if kind == 'late':
            self.totals['late_strobes'] += 1
        self.last_applied = cycle
        start = self.armed
        if start:
            self.start_cycle = cycle
        self.armed = False
        config = (self.ctrl, self.latency, self.inj_width, self.inj_trig, self.enable_mask,
                  self.inject_mask, start)
        self.queue.append(('crossing', cycle, as_bits(hits), bool(trig), bool(bcr), bool(ecr),
                           config))
        return kind

    def trailer_taken(self, cycle):
        """The trailer of the oldest event not yet out left in cycle."""
        index = len(self.trailers)
        self.trailers.append(cycle)
        self.counters['events'] = min(self.counters['events'] + 1, COUNTER_MAX)
        self.last_count = cycle
        self.last_release = cycle
        if index < len(self.events):
            self.events[index].trailer_cycle = cycle

    def advance(self, now):
        """Processes every crossing whose outcome the trailers up to now fix."""
        queue = self.queue
        while queue:
            item = queue[0]
            if item[0] == 'strobe_err':
                self.strobe_err = True
                queue.popleft()
                continue
            if item[1] + DECISION_DELAY - 1 > now:
                return
            queue.popleft()
            self._crossing(*item[1:])

    def flush(self):
        """Processes every queued crossing, for runs whose output has ended."""
        self.advance(1 << 60)

    # =========================================================================
    # Crossing
    # =========================================================================
    def _crossing(self, cycle, bits, trig, bcr, ecr, config):
        ctrl, latency, inj_width, inj_trig, enable_mask, inject_mask, start = config
        number = self.crossing
        tick = number % TICKS
        self.crossing += 1
        self.totals['crossings'] += 1

        bcid = 0 if bcr else self.next_bcid
        self.next_bcid = (bcid + 1) % BCIDS

        # injection pulse
        if start:
            self.inj_left = inj_width
        pulse = self.inj_left > 0
        if pulse:
            self.inj_left -= 1

        # trigger request and decision
        expiry = (tick - latency) % TICKS
        entry = self.ring[expiry]
        requested = (trig and bool(ctrl & CTRL_TRIG_EN)) or (entry is not None and entry[3])
        if ecr:
            self.l1_count = 0
        event = None
        if requested:
            self.last_count = cycle
            l1id = self.l1_count
            self.l1_count = (self.l1_count + 1) % L1IDS
            self._count('trig')
            self.totals['triggers'] += 1
            if self._held_at(cycle + DECISION_DELAY) < TAGS:
                flags = 0
                bcid_read = 0
                if entry is not None:
                    bcid_read = entry[0]
                    flags |= (HIT_LOST if entry[1] else 0) | (INJECTED if entry[2] else 0)
                if self.trig_lost:
                    flags |= TRIG_LOST
                if self.strobe_err:
                    flags |= STROBE_ERR
                self.trig_lost = False
                self.strobe_err = False
                event = Event(len(self.events), self.next_tag, l1id, bcid_read, flags,
                              number - latency if entry is not None else None, cycle)
                if entry is not None:
                    event.lost_pixels = entry[4]
                self.next_tag = (self.next_tag + 1) % TAGS
                self.events.append(event)
                self.totals['accepted'] += 1
            else:
                self._count('refused')
                self.totals['refused'] += 1
                self.err |= ERR_TRIG_REFUSED
                self.trig_lost = True

        # triggered slots read out
        self._release(cycle)

        # expiry
        expiring = self.waiting.pop(expiry, ())
        if expiring:
            self.last_release = cycle
        for region, index in expiring:
            slot = self.regions[region][index]
            if event is not None:
                slot.state = 'triggered'
                slot.tag = event.tag
                event.regions.append(region)
                event.records.append(record_word(region, slot.hit_map, slot.tots))
                event.slots.append((region, index))
            else:
                self.regions[region][index] = None
        if event is not None:
            event.finish()
            self.held.append(event)

        # samples
        if ctrl & CTRL_ENABLE:
            if pulse and inject_mask:
                sample = set(bits) | set(bits_of(inject_mask))
            else:
                sample = set(bits)
            if enable_mask != ALL_PIXELS:
                sample = {bit for bit in sample if (enable_mask >> bit) & 1}
        else:
            sample = set()

        # ToT of open hits
        pixels = self.pixels
        for bit, state in pixels.items():
            if not state.open:
                continue
            if bit in sample:
                state.count += 1
                if state.slot is not None:
                    state.slot.tots[PLACE[bit][1]] = state.count
                if state.count >= TOT_MAX:
                    state.open = False
            else:
                state.open = False

        # allocation
        starts = {}
        active = {}
        for bit in sample:
            state = pixels.get(bit)
            if state is None:
                starts.setdefault(PLACE[bit][0], []).append(bit)
            else:
                active[bit] = state
        lost_regions = 0
        lost_pixels = 0
        for region, started in starts.items():
            slots = self.regions.get(region)
            if slots is None:
                slots = self.regions[region] = [None] * SLOTS
            self.totals['pixel_hits'] += len(started)
            try:
                index = slots.index(None)
            except ValueError:
                index = None
            if index is None:
                lost_regions += 1
                lost_pixels += len(started)
                for bit in started:
                    active[bit] = Pixel(None)
                continue
            hit_map = 0
            for bit in started:
                hit_map |= 1 << PLACE[bit][1]
            slot = slots[index] = Slot(tick, hit_map)
            for bit in started:
                slot.tots[PLACE[bit][1]] = 1
                active[bit] = Pixel(slot)
            self.waiting.setdefault(tick, []).append((region, index))
        self.pixels = active
        if lost_regions:
            self.last_count = cycle
            self.totals['lost_regions'] += lost_regions
            self.totals['lost_pixels'] += lost_pixels
            self._count('hit_lost', lost_regions)
            self.err |= ERR_HIT_LOST

        # crossing ring
        self.ring[tick] = (bcid, lost_regions > 0, start, start and bool(inj_trig), lost_pixels)

    def _held_at(self, cycle):
        """Tags held for a decision in cycle."""
        trailers = self.trailers
        taken = bisect_left(trailers, cycle, self.first_event) - self.first_event
        return len(self.events) - self.first_event - taken

    def _release(self, cycle):
        held = self.held
        while held:
            event = held[0]
            if self.hold == 'late':
                done = event.trailer_cycle
                if done is None or done >= cycle:
                    return
            held.popleft()
            for region, index in event.slots:
                self.regions[region][index] = None

    def _count(self, name, amount=1):
        self.counters[name] = min(self.counters[name] + amount, COUNTER_MAX)

    # =========================================================================
    # Status
    # =========================================================================
    def pending(self):
        """Accepted events whose trailer has not been taken."""
        return len(self.events) - len(self.trailers)

    def held_tags(self):
        return len(self.events) - len(self.trailers)

    def _may_change(self, expiry_counts=True):
        """Whether a crossing still queued can count, allocate or, with
        expiry_counts, expire a slot."""
        number = self.crossing
        for item in self.queue:
            if item[0] != 'crossing':
                continue
            trig, config = item[3], item[6]
            ctrl, latency, start = config[0], config[1], config[6]
            if trig and ctrl & CTRL_TRIG_EN:
                return True
            if ctrl & CTRL_ENABLE and (item[2] or start or self.inj_left):
                return True
            expiry = (number - latency) % TICKS
            entry = self.ring[expiry]
            if entry is not None and entry[3]:
                return True
            if expiry_counts and expiry in self.waiting:
                return True
            number += 1
        return False

    def quiet(self, cycle):
        """Counters and ERR hold every event that the inputs so far give."""
        return cycle - self.last_count >= SETTLE_CYCLES and not self._may_change(False)

    def idle(self, cycle):
        """STATUS.IDLE, or None while it may still change."""
        if self.held_tags():
            return False

        # an access sees IDLE in its setup cycle, the one before cycle, and
        # whether an ignored early strobe holds IDLE clear is not stated
        ages = [(cycle - 1 - strobe, kind) for strobe, kind in self.enabled_strobes]
        if any(1 <= age <= IDLE_HOLD and kind != 'early' for age, kind in ages):
            return False
        if any(age <= IDLE_HOLD for age, kind in ages):
            return None
        if self._may_change():
            return None
        if self.waiting:
            return False
        if cycle - self.last_release < SETTLE_CYCLES:
            return None
        return True

    # =========================================================================
    # Registers
    # =========================================================================
    def apb_write(self, cycle, addr, data, strb=0xF, seen=None):
        """A write completing in cycle. Returns pslverr, or None where the
        outcome depends on internal timing; seen, the pslverr on the bus, then
        decides whether the write acted."""
        if addr not in MAPPED or strb != 0xF or addr in READ_ONLY:
            return True
        data &= 0xFFFFFFFF
        if addr in COUNTERS:
            self.counters[COUNTERS[addr]] = 0
        elif addr == CTRL:
            self.ctrl = data & 3
        elif addr == LATENCY:
            if self.ctrl & CTRL_ENABLE or not LAT_MIN <= data <= LAT_MAX:
                return True
            idle = self.idle(cycle)
            if idle is False:
                return True
            if idle is None and seen is not False and seen != 0:
                return None
            self.latency = data
            if idle is None:
                return None
        elif addr == ERR:
            self.err &= ~data & 7
        elif addr == IRQ_EN:
            self.irq_en = data & 7
        elif addr == INJ_CTRL:
            if data & 0xF == 0:
                return True
            self.inj_width = data & 0xF
            self.inj_trig = (data >> 8) & 1
        elif addr == INJ_CMD:
            if self.armed or self.start_cycle == cycle:
                return True
            if data & 1:
                self.armed = True
        elif addr == MASK_ADDR:
            self.mask_word = data & 0x7F
            self.mask_select = (data >> 8) & 1
        elif addr == MASK_DATA:
            shift = 32 * self.mask_word
            field = 0xFFFFFFFF << shift
            if self.mask_select:
                self.inject_mask = (self.inject_mask & ~field) | (data << shift)
            else:
                self.enable_mask = (self.enable_mask & ~field) | (data << shift)
            self.mask_word = (self.mask_word + 1) % MASK_WORDS
        return False

    def apb_read(self, cycle, addr):
        """(pslverr, data) of a read completing in cycle; data is None where the
        value depends on internal timing."""
        if addr not in MAPPED or addr == INJ_CMD:
            return True, None
        if addr == ID:
            return False, ID_VALUE
        if addr == CTRL:
            return False, self.ctrl
        if addr == LATENCY:
            return False, self.latency
        if addr == IRQ_EN:
            return False, self.irq_en
        if addr == INJ_CTRL:
            return False, self.inj_width | (self.inj_trig << 8)
        if addr == MASK_ADDR:
            return False, self.mask_word | (self.mask_select << 8)
        if addr == MASK_DATA:
            mask = self.inject_mask if self.mask_select else self.enable_mask
            value = (mask >> (32 * self.mask_word)) & 0xFFFFFFFF
            self.mask_word = (self.mask_word + 1) % MASK_WORDS
            return False, value
        quiet = self.quiet(cycle)
        if addr == ERR:
            return False, self.err if quiet else None
        if addr in COUNTERS:
            return False, self.counters[COUNTERS[addr]] if quiet else None
        if addr == STATUS:
            idle = self.idle(cycle)
            if idle is None or not quiet:
                return False, None
            return False, self.held_tags() | (STATUS_IDLE if idle else 0)
        if addr in (FIFO_LEVEL0, FIFO_LEVEL1):
            return False, 0 if quiet and not self.held_tags() else None
        return True, None


# =============================================================================
# Two bounds of the slot hold
# =============================================================================

class PixBounds:
    """The early and late slot-hold models side by side. Every input goes to
    both, and an event is judged against the two predictions."""

    def __init__(self):
        self.early = PixModel('early')
        self.late = PixModel('late')
        self.models = (self.late, self.early)
        self.split = 0

    def reset(self, cycle=None):
        for model in self.models:
            model.reset(cycle)

    def strobe(self, cycle, hits=(), trig=0, bcr=0, ecr=0):
        bits = as_bits(hits)
        kind = self.late.strobe(cycle, bits, trig, bcr, ecr)
        self.early.strobe(cycle, bits, trig, bcr, ecr)
        return kind

    def trailer_taken(self, cycle):
        for model in self.models:
            model.trailer_taken(cycle)

    def advance(self, now):
        for model in self.models:
            model.advance(now)

    def flush(self):
        for model in self.models:
            model.flush()

    def apb_write(self, cycle, addr, data, strb=0xF, seen=None):
        result = self.late.apb_write(cycle, addr, data, strb, seen)
        other = self.early.apb_write(cycle, addr, data, strb, seen)
        return result if result == other else None

    def apb_read(self, cycle, addr):
        result = self.late.apb_read(cycle, addr)
        other = self.early.apb_read(cycle, addr)
        if result[1] != other[1]:
            return result[0], None
        return result

    @property
    def events(self):
        return self.late.events

    def expected(self, index):
        """Word lists of event index under both bounds, late first."""
        late, early = self.late.events, self.early.events
        if index >= len(late):
            return None
        return late[index].words, early[index].words

    def judge(self, index, words):
        """'exact', 'bound' (one of two differing predictions) or 'mismatch'."""
        late, early = self.expected(index)
        if late == early:
            return 'exact' if words == late else 'mismatch'
        if words == late or words == early:
            self.split += 1
            return 'bound'
        return 'mismatch'

    def counter_range(self, name):
        values = sorted(model.counters[name] for model in self.models)
        return values[0], values[1]
