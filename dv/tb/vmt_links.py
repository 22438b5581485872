# =============================================================================
# vmt_links.py
# Section-link drivers and front-end responder
# =============================================================================

import random
from collections import deque

NUM_LANES = 56
NUM_REQ_LANES = 8
LANE_STATION = ('M1', 'M1', 'M1', 'M1', 'M2', 'M3', 'M4', 'M5')


# =============================================================================
# Section links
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


class LaneDriver:
    """56 section lanes with phase skew, jitter and injectable faults.

    Faults are keyed by (lane, serial): 'flip0', 'flip1', 'drop', 'dup',
    'extra' and ('early', k) for a word k cycles ahead of its phase.
    silent[lane] = (first, last) serials that a lane does not send.
    lane_jitter[lane] = (low, high) replaces the jitter range of one lane, or is
    a function of the serial returning that range.
    """

    def __init__(self, traffic, front_end, seed, base, skew=140, jitter=2, phases=None):
        rng = random.Random(seed)
        self.traffic = traffic
        self.front_end = front_end
        self.base = base
        self.jitter = jitter
        self.rng = rng
        self.phases = phases or [rng.randint(0, skew) for _ in range(NUM_LANES)]
        self.faults = {}
        self.lane_shift = {}
        self.silent = {}
        self.lane_jitter = {}
        self.schedule = {}
        self.next_serial = 0
        self.enabled = True

    def serial_time(self, serial):
        return self.base + 10 * serial

    def _generate(self, serial):
        event = self.traffic.event(serial)
        hits = event.hits896()
        start = self.serial_time(serial)
        common_ident = self.front_end.fe_id(serial)
        restart_id = self.front_end.restart_id
        steady = (-self.jitter, self.jitter)
        randint = self.rng.randint
        for lane in range(NUM_LANES):
            span = self.silent.get(lane)
            if span and span[0] <= serial <= span[1]:
                continue
            fault = self.faults.get((lane, serial))
            cycle = start + self.phases[lane]
            span = self.lane_jitter.get(lane, steady)
            low, high = span(serial) if callable(span) else span
            cycle += randint(low, high)
            if isinstance(fault, tuple) and fault[0] == 'early':
                cycle -= fault[1]
            ident = common_ident
            for at, shift in self.lane_shift.get(lane, ()):
                if serial >= at:
                    ident = (ident + shift) % 128
            word = ((hits >> (16 * lane)) & 0xFFFF) | ((ident & 1) << 16)
            word |= int(ident == restart_id) << 17
            if fault == 'flip0':
                word ^= 1 << 16
            elif fault == 'flip1':
                word ^= 1 << 17
            if fault == 'drop':
                continue
            self._put(cycle, lane, word)
            if fault == 'dup':
                self._put(cycle + 5, lane, word)
            elif fault == 'extra':
                self._put(cycle + 5, lane, self.rng.getrandbits(16) | (((ident + 1) & 1) << 16))

    def _put(self, cycle, lane, word):
        slot = self.schedule.setdefault(cycle, {})
        if lane in slot:
            self.schedule.setdefault(cycle + 1, {})[lane] = word
        else:
            slot[lane] = word

    def words(self, cycle):
        while self.serial_time(self.next_serial) <= cycle + 200:
            self._generate(self.next_serial)
            self.next_serial += 1
        slot = self.schedule.pop(cycle, None)
        if not self.enabled or not slot:
            return {}
        return slot

    def serial_at(self, cycle):
        return (cycle - self.base) // 10


# =============================================================================
# Front-end responder
# =============================================================================

class Responder:
    """Answers requests from a 128-crossing pad-map ring.

    fault(lane, ident, sector, cycle) may return None or one of:
    'drop', ('delay', cycles), 'dup', ('sector', s), ('id', i), 'split',
    ('at', cycle) for a reply whose last beat lands at that cycle.
    """

    def __init__(self, traffic, lanes, seed, round_trip=24, spread=8, backpressure=0.0,
                 gap=0.0):
        self.traffic = traffic
        self.lanes = lanes
        self.rng = random.Random(seed)
        self.round_trip = round_trip
        self.spread = spread
        self.backpressure = backpressure
        self.gap = gap
        self.ring = {}
        self.ring_key = None
        self.queues = [[] for _ in range(NUM_REQ_LANES)]
        self.outgoing = [deque() for _ in range(NUM_REQ_LANES)]
        self.hold = {}
        self.fault = None
        self.ready_value = 0xFF
        self.replies_sent = 0
        self.faults_applied = []

    def flush(self):
        self.queues = [[] for _ in range(NUM_REQ_LANES)]
        self.outgoing = [deque() for _ in range(NUM_REQ_LANES)]

    def update_ring(self, cycle):
        # the ring changes once a crossing, or when the front end restarts
        serial = self.lanes.serial_at(cycle)
        key = (serial, len(self.lanes.front_end.restarts))
        if serial >= 0 and key != self.ring_key:
            self.ring_key = key
            self.ring[self.lanes.front_end.fe_id(serial)] = serial

    def ready(self, cycle):
        if not self.hold and not self.backpressure:
            self.ready_value = 0xFF
            return 0xFF
        value = 0
        for lane in range(NUM_REQ_LANES):
            span = self.hold.get(lane)
            if span and span[0] <= cycle <= span[1]:
                continue
            if self.backpressure and self.rng.random() < self.backpressure:
                continue
            value |= 1 << lane
        self.ready_value = value
        return value

    def pads(self, lane, ident, sector):
        serial = self.ring.get(ident)
        if serial is None:
            return 0
        return self.traffic.event(serial).get(LANE_STATION[lane], sector & 0xFF)

    def taken(self, lane, word, cycle):
        ident = (word >> 9) & 0x7F
        sector = word & 0x1FF
        pads = self.pads(lane, ident, sector)
        action = self.fault(lane, ident, sector, cycle) if self.fault else None
        if action is not None:
            self.faults_applied.append((cycle, lane, ident, sector, action))
        delay = self.round_trip + self.rng.randint(0, self.spread)
        beats = self._beats(lane, ident, sector, pads)
        if action == 'drop':
            return
        if isinstance(action, tuple) and action[0] == 'delay':
            delay += action[1]
        if isinstance(action, tuple) and action[0] == 'sector':
            beats = self._beats(lane, ident, action[1], pads)
        if isinstance(action, tuple) and action[0] == 'id':
            beats = self._beats(lane, action[1], sector, pads)
        if action == 'split':
            other = (sector + 1) & 0x1FF
            beats = [beats[0], self._beats(lane, ident, other, pads)[-1]] if len(beats) == 2 else beats
        when = cycle + delay
        if isinstance(action, tuple) and action[0] == 'at':
            when = action[1] - (len(beats) - 1)
            self.queues[lane].append((when, beats, True))
            return
        self.queues[lane].append((when, beats, False))
        if action == 'dup':
            self.queues[lane].append((when + 1, list(beats), False))

    def _beats(self, lane, ident, sector, pads):
        head = (ident << 25) | (sector << 16)
        if lane <= 4:
            return [head | (pads & 0xFFFF), head | ((pads >> 16) & 0xFFFF)]
        return [head | (pads & 0xFFFF)]

    def drive(self, cycle):
        """Beats to drive in this cycle, per lane; replies keep request order per lane."""
        valid = 0
        data = 0
        for lane in range(NUM_REQ_LANES):
            out = self.outgoing[lane]
            queue = self.queues[lane]
            if not out and queue:
                queue.sort(key=lambda item: item[0])
                if queue[0][0] <= cycle:
                    when, beats, exact = queue.pop(0)
                    for k, beat in enumerate(beats):
                        out.append((when + k if exact else cycle, beat, exact))
            if out:
                when, beat, exact = out[0]
                if when > cycle:
                    continue
                if not exact and self.gap and self.rng.random() < self.gap:
                    continue
                out.popleft()
                valid |= 1 << lane
                data |= beat << (32 * lane)
                self.replies_sent += 1
        return valid, data


# =============================================================================
# Skew at the limit of the port contract
# =============================================================================

LEAD_LANE = 3
LAG_LANE = 50
JITTER = 2


def outer_phases(seed, skew):
    """Lead and lag lanes skew cycles apart, every other lane between them."""
    rng = random.Random(seed)
    phases = [rng.randint(3 * JITTER, skew - JITTER) for _ in range(NUM_LANES)]
    phases[LEAD_LANE] = JITTER
    phases[LAG_LANE] = skew + JITTER
    return phases


def marker_jitter(front_end):
    """Late on a marker crossing and early on the 15 after, on both outer lanes.

    The lead lane then holds 16 words a few cycles before the lag lane's marker
    arrives, while every crossing still spans exactly the skew.
    """
    def span(serial):
        after = (front_end.fe_id(serial) - front_end.restart_id) % 128
        if after == 0:
            return (JITTER, JITTER)
        if after <= 15:
            return (-JITTER, -JITTER)
        return (0, 0)
    return span


def hold_skew(lanes, at_markers=True):
    span = marker_jitter(lanes.front_end) if at_markers else (0, 0)
    lanes.lane_jitter[LEAD_LANE] = span
    lanes.lane_jitter[LAG_LANE] = span
