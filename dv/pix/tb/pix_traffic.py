# =============================================================================
# pix_traffic.py
# Hit, trigger and ready patterns for the pixel readout
# =============================================================================

import math
import random

from pix_model import PIX_COLS, PIX_ROWS, pixel_bit

DESIGN_CLUSTERS = 2.0
TRIGGER_MEAN    = 1 / 40

# cluster shapes as (row, col) offsets
SHAPES = (
    ((0, 0),),
    ((0, 0), (0, 1)),
    ((0, 0), (1, 0)),
    ((0, 0), (1, 1)),
    ((0, 0), (0, 1), (1, 0)),
    ((0, 0), (0, 1), (1, 1)),
    ((0, 0), (0, 1), (0, 2)),
    ((0, 0), (1, 0), (2, 0)),
    ((0, 0), (0, 1), (1, 0), (1, 1)),
    ((0, 0), (0, 1), (0, 2), (0, 3)),
    ((0, 0), (1, 0), (1, 1), (2, 1)),
)
SHAPE_WEIGHTS = (30, 12, 12, 4, 8, 6, 4, 4, 12, 4, 4)


def poisson(rng, mean):
    limit = math.exp(-mean)
    count, product = 0, rng.random()
    while product > limit:
        count += 1
        product *= rng.random()
    return count


# =============================================================================
# Hits
# =============================================================================

class HitTraffic:
    """Clusters of one to four adjacent pixels, each pixel high for its own
    number of crossings. Edge clusters straddle region, core and column reader
    boundaries, and dense regions take a new hit on most crossings."""

    def __init__(self, seed, clusters=DESIGN_CLUSTERS, long_share=0.05, edge_share=0.3,
                 dense_regions=(), dense_rate=0.6):
        self.rng = random.Random(seed)
        self.clusters = clusters
        self.long_share = long_share
        self.edge_share = edge_share
        self.dense_regions = list(dense_regions)
        self.dense_rate = dense_rate
        self.active = {}
        self.crossing = 0
        self.counts = {'clusters': 0, 'long': 0, 'edge': 0, 'dense': 0}

    def duration(self):
        rng = self.rng
        if rng.random() < self.long_share:
            self.counts['long'] += 1
            return rng.randint(16, 40)
        return rng.choice((1, 1, 2, 2, 3, 3, 4, 5, 6, 8, 10, 12))

    def seed_pixel(self):
        rng = self.rng
        if rng.random() >= self.edge_share:
            return rng.randrange(PIX_ROWS), rng.randrange(PIX_COLS)
        self.counts['edge'] += 1
        kind = rng.randrange(5)
        row, col = rng.randrange(PIX_ROWS), rng.randrange(PIX_COLS)
        if kind == 0:
            col = 2 * rng.randrange(PIX_COLS // 2) + 1
        elif kind == 1:
            row = 2 * rng.randrange(PIX_ROWS // 2) + 1
        elif kind == 2:
            col = 8 * rng.randrange(PIX_COLS // 8) + 7
        elif kind == 3:
            row = 8 * rng.randrange(PIX_ROWS // 8) + 7
        elif rng.random() < 0.5:
            row = rng.choice((0, PIX_ROWS - 1))
        else:
            col = rng.choice((0, PIX_COLS - 1))
        return row, col

    def add_cluster(self, start):
        rng = self.rng
        shape = rng.choices(SHAPES, SHAPE_WEIGHTS)[0]
        row, col = self.seed_pixel()
        base = self.duration()
        for d_row, d_col in shape:
            r, c = row + d_row, col + d_col
            if r >= PIX_ROWS or c >= PIX_COLS:
                continue
            length = max(1, base + rng.choice((0, 0, 0, -1, 1, 2)))
            self.light(pixel_bit(r, c), start, length)
        self.counts['clusters'] += 1

    def light(self, bit, start, length):
        self.active[bit] = max(self.active.get(bit, 0), start + length)

    def add_dense(self, start):
        rng = self.rng
        for col, row in self.dense_regions:
            if rng.random() < self.dense_rate:
                p = rng.randrange(4)
                bit = pixel_bit(2 * row + p // 2, 2 * col + p % 2)
                # a start needs the pixel low at the strobe before
                if self.active.get(bit, 0) < start:
                    self.light(bit, start, 1)
                    self.counts['dense'] += 1

    def next(self):
        """Pixels high at the next crossing."""
        start = self.crossing
        self.crossing += 1
        for _ in range(poisson(self.rng, self.clusters)):
            self.add_cluster(start)
        if self.dense_regions:
            self.add_dense(start)
        active = self.active
        ended = [bit for bit, end in active.items() if end <= start]
        for bit in ended:
            del active[bit]
        return list(active)


# =============================================================================
# Triggers
# =============================================================================

class TriggerTraffic:
    """Random triggers at a mean rate, a share of them in bursts on consecutive
    crossings."""

    def __init__(self, seed, mean=TRIGGER_MEAN, burst_share=0.3, longest=6):
        self.rng = random.Random(seed)
        self.longest = longest
        self.burst_share = burst_share
        # mean burst length, single triggers included
        length = (1 - burst_share) + burst_share * (2 + longest) / 2
        self.start_rate = mean / length
        self.left = 0
        self.count = 0
        self.bursts = 0

    def next(self):
        if self.left == 0 and self.rng.random() < self.start_rate:
            self.left = 1
            if self.rng.random() < self.burst_share:
                self.left = self.rng.randint(2, self.longest)
                self.bursts += 1
        if self.left:
            self.left -= 1
            self.count += 1
            return 1
        return 0


# =============================================================================
# out_ready
# =============================================================================

class Ready:
    """out_ready by duty (share of cycles high), by a repeating pattern, or
    held at one level."""

    def __init__(self, seed=0, duty=1.0, pattern=None, runs=False):
        self.rng = random.Random(seed)
        self.gate = None
        self.duty = duty
        self.pattern = pattern
        self.runs = runs
        self.level = 1
        self.left = 0
        self.index = 0

    def set(self, level=None, duty=None, pattern=None, gate=None):
        self.pattern = pattern
        self.gate = gate
        if level is not None:
            self.duty = float(level)
        if duty is not None:
            self.duty = duty

    def next(self):
        if self.gate is not None:
            return int(bool(self.gate()))
        if self.pattern:
            value = self.pattern[self.index % len(self.pattern)]
            self.index += 1
            return value
        if self.duty >= 1.0:
            return 1
        if self.duty <= 0.0:
            return 0
        if not self.runs:
            return int(self.rng.random() < self.duty)
        # runs of random length with the same share of high cycles
        if self.left == 0:
            self.level = int(self.rng.random() < self.duty)
            self.left = self.rng.randint(1, 24)
        self.left -= 1
        return self.level
