# =============================================================================
# vmt_traffic.py
# Front-end crossings: hit maps and pad maps
# =============================================================================

import random

from vmt_algo import pad_centre

NUM_SECTORS = 224
STATIONS = ('M1', 'M2', 'M3', 'M4', 'M5')
LARGE = {'M1': True, 'M2': True, 'M3': False, 'M4': False, 'M5': False}
FULL = {'M1': 0xFFFFFFFF, 'M2': 0xFFFFFFFF, 'M3': 0xFFFF, 'M4': 0xFFFF, 'M5': 0xFFFF}
LANE_STATIONS = ('M2', 'M3', 'M4', 'M5')


class Event:
    """Pad maps of one front-end crossing, keyed by (station, sector)."""

    def __init__(self):
        self.pads = {}

    def add(self, station, sector, bits):
        if sector is None or sector >= NUM_SECTORS or not bits:
            return
        key = (station, sector)
        self.pads[key] = self.pads.get(key, 0) | (bits & FULL[station])

    def get(self, station, sector):
        return self.pads.get((station, sector), 0)

    def hits896(self):
        hits = 0
        for (station, sector), bits in self.pads.items():
            if station != 'M1' and bits:
                hits |= 1 << (NUM_SECTORS * LANE_STATIONS.index(station) + sector)
        return hits

    def lane_hits(self, lane):
        return (self.hits896() >> (16 * lane)) & 0xFFFF


# =============================================================================
# Generators
# =============================================================================

class Traffic:
    """Builds crossing serial n on demand, reproducibly from (seed, n).

    plan(n) returns a dict of knobs for crossing n: 'muons', 'noise',
    'worst' (number of worst-case candidates), 'empty', or 'custom'
    (a callable filling the event).
    """

    def __init__(self, geom, seed, plan=None):
        self.geom = geom
        self.seed = seed
        self.plan = plan or (lambda n: {'muons': (0, 3), 'noise': 0.01})
        self.cache = {}
        self.centres = {}

    def event(self, serial):
        event = self.cache.get(serial)
        if event is None:
            event = self._build(serial)
            self.cache[serial] = event
            self.cache.pop(serial - 400, None)
        return event

    def _build(self, serial):
        rng = random.Random(self.seed * 1000003 + serial)
        knobs = self.plan(serial)
        event = Event()
        if knobs.get('empty'):
            return event
        if 'custom' in knobs:
            knobs['custom'](event, rng)
            return event
        worst = knobs.get('worst', 0)
        if worst:
            for seed in rng.sample(range(NUM_SECTORS), worst):
                self.worst_candidate(event, seed)
            return event
        low, high = knobs.get('muons', (0, 3))
        for _ in range(rng.randint(low, high)):
            self.muon(event, rng, rng.randrange(NUM_SECTORS))
        noise = knobs.get('noise', 0.0)
        if noise:
            draw = rng.random
            for station in STATIONS:
                width = 32 if LARGE[station] else 16
                for sector in range(NUM_SECTORS):
                    if draw() < noise:
                        event.add(station, sector, 1 << rng.randrange(width))
        return event

    # =========================================================================
    # Candidates
    # =========================================================================
    def worst_candidate(self, event, seed):
        for station in ('M2', 'M3', 'M4', 'M5'):
            event.add(station, seed, FULL[station])
        for sector in self.geom.m1win[seed]:
            if sector != 0xFF:
                event.add('M1', sector, FULL['M1'])

    def muon(self, event, rng, seed):
        geo = self.geom.geo[seed]
        bit3 = rng.randrange(16)
        x3, y3, row = pad_centre(geo, bit3, False)
        event.add('M3', seed, 1 << bit3)
        event.add('M4', seed, 1 << bit3)
        event.add('M5', seed, 1 << bit3)
        bit2 = 2 * (bit3 % 8) + rng.randrange(2) + 16 * row
        x2 = pad_centre(geo, bit2, True)[0]
        event.add('M2', seed, 1 << bit2)

        # M1 pad nearest the M2-M3 line, missing in one muon of ten
        target = 9 * x2 - 7 * x3
        choice = None
        for sector in self.geom.m1win[seed]:
            if sector == 0xFF:
                continue
            for bit, (x, y) in enumerate(self.m1_centres(sector)):
                key = (abs(2 * x - target) + 4 * abs(y - y3), sector, bit)
                if choice is None or key < choice:
                    choice = key
        if choice is not None and rng.random() < 0.9:
            event.add('M1', choice[1], 1 << choice[2])

    def m1_centres(self, sector):
        centres = self.centres.get(sector)
        if centres is None:
            centres = [pad_centre(self.geom.geo[sector], bit, True)[:2] for bit in range(32)]
            self.centres[sector] = centres
        return centres
