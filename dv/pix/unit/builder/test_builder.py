# =============================================================================
# test_builder.py
# Event builder testbench with column FIFO and trigger models
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 2.5
PIX_COLS = 64
PIX_ROWS = 64
COLUMNS = PIX_COLS // 8
TAGS = 32
FIFO_DEPTH = 16
OPEN_TO_RECORD = 4          # cycles from an open tag to its first record
XING_CYCLES = 10

HALF_W = 31
COUNT_W = 8
WORD_HEADER, WORD_HITS, WORD_TRAILER = 1, 2, 3


def read(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, 'to_unsigned') else int(value)


# =============================================================================
# Events
# =============================================================================

class Record:
    def __init__(self, col, row):
        self.col = col
        self.row = row
        self.hit_map = 0
        self.tot = [0, 0, 0, 0]

    @property
    def reader(self):
        return self.col // 4

    @property
    def key(self):
        return (self.col // 4, self.row // 4, 4 * (self.row % 4) + self.col % 4)

    @property
    def bits(self):
        value = (self.col << 25) | (self.row << 20) | (self.hit_map << 16)
        for p in range(4):
            value |= self.tot[p] << (4 * p)
        return value


class Event:
    def __init__(self, tag, l1id, bcid, flags, records):
        self.tag = tag
        self.l1id = l1id
        self.bcid = bcid
        self.flags = flags
        self.records = sorted(records, key=lambda r: r.key)
        self.counts = [0] * COLUMNS
        for record in self.records:
            self.counts[record.reader] += 1
        self.open_cycle = None

    def words(self):
        n = len(self.records)
        words = [(WORD_HEADER << 62) | (self.tag << 57) | (self.l1id << 41)
                 | (self.bcid << 29) | (n << 18) | self.flags]
        for i in range(0, n, 2):
            first = (1 << 30) | self.records[i].bits
            second = (1 << 30) | self.records[i + 1].bits if i + 1 < n else 0
            words.append((WORD_HITS << 62) | (first << 31) | second)
        words.append((WORD_TRAILER << 62) | (self.tag << 57) | ((self.l1id & 0xFF) << 49)
                     | (n << 38) | self.flags)
        return words

    def packed(self):
        value = 1
        value = (value << 5) | self.tag
        value = (value << 16) | self.l1id
        value = (value << 12) | self.bcid
        value = (value << 4) | self.flags
        value = (value << 11) | len(self.records)
        for column in reversed(range(COLUMNS)):
            value = (value << COUNT_W) | self.counts[column]
        return value


CLUSTER_SHAPES = {
    1: [[(0, 0)]],
    2: [[(0, 0), (0, 1)], [(0, 0), (1, 0)]],
    3: [[(0, 0), (0, 1), (1, 0)], [(0, 0), (1, 0), (1, 1)], [(0, 1), (1, 0), (1, 1)]],
    4: [[(0, 0), (0, 1), (1, 0), (1, 1)]],
}


def cluster_records(rng, clusters):
    """Records of a crossing with the given number of clusters of 1 to 4 pixels."""
    regions = {}
    for _ in range(clusters):
        shape = rng.choice(CLUSTER_SHAPES[rng.randint(1, 4)])
        row0 = rng.randrange(PIX_ROWS - 1)
        col0 = rng.randrange(PIX_COLS - 1)
        for d_row, d_col in shape:
            row, col = row0 + d_row, col0 + d_col
            record = regions.setdefault((col // 2, row // 2), Record(col // 2, row // 2))
            p = 2 * (row % 2) + (col % 2)
            record.hit_map |= 1 << p
            record.tot[p] = rng.randint(1, 15)
    return list(regions.values())


def dense_records(rng, regions):
    """A given number of distinct regions anywhere in the matrix."""
    cells = rng.sample([(c, r) for c in range(PIX_COLS // 2) for r in range(PIX_ROWS // 2)], regions)
    records = []
    for col, row in cells:
        record = Record(col, row)
        record.hit_map = rng.randint(1, 15)
        for p in range(4):
            if record.hit_map >> p & 1:
                record.tot[p] = rng.randint(1, 15)
        records.append(record)
    return records


def column_records(rng, column, count):
    """count distinct regions of one column reader."""
    cells = rng.sample([(4 * column + c, r) for c in range(4) for r in range(PIX_ROWS // 2)], count)
    records = []
    for col, row in cells:
        record = Record(col, row)
        record.hit_map = 1
        record.tot[0] = rng.randint(1, 15)
        records.append(record)
    return records


def make_events(rng, sizes):
    events = []
    for index, records in enumerate(sizes):
        events.append(Event(index % TAGS, index & 0xFFFF, rng.randrange(4096),
                            rng.randrange(16), records))
    return events


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Drives the builder from a trigger table and eight column FIFOs.

    A column takes at most one record a cycle into its FIFO on credits, as
    the column reader does. In the cooperative mode the trigger shows the
    next open event in the cycle of the release, as the trigger unit does.
    """

    def __init__(self, dut, events, cooperative=True):
        self.dut = dut
        self.events = events
        self.cooperative = cooperative
        self.cycle = 0
        self.released = 0
        self.shown_next = False
        self.fifo = [deque() for _ in range(COLUMNS)]
        self.flight = [None] * COLUMNS
        self.source = [deque() for _ in range(COLUMNS)]
        self.queued = 0
        self.expected = deque()
        for event in events:
            self.expected.extend(event.words())
        self.received = 0
        self.errors = 0
        self.ready = 1
        self.word_cycles = []
        self.last_trailer_cycle = None

    async def start(self):
        assert len(self.dut.out_data) == 64
        assert len(self.dut.column_builder_head) == COLUMNS * 2 * HALF_W
        Clock(self.dut.clk, CLOCK_NS, unit='ns').start()
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            if read(self.dut.out_valid):
                self.error('out_valid high in reset')
        self.dut.rst_n.value = 1

    def drive_idle(self):
        self.dut.trigger_builder_event.value = 0
        self.dut.column_builder_head.value = 0
        self.dut.out_ready.value = 0

    def error(self, text):
        self.errors += 1
        if self.errors <= 10:
            self.dut._log.error('cycle %d: %s' % (self.cycle, text))

    def open_event(self, index):
        event = self.events[index]
        if event.open_cycle is None:
            event.open_cycle = self.cycle
            for record in event.records:
                self.source[record.reader].append((self.cycle + OPEN_TO_RECORD, record))

    def shown(self, release):
        index = self.released + (1 if release and self.cooperative else 0)
        if index < len(self.events) and self.events[index].open_cycle is not None:
            return self.events[index]
        return None

    def drive(self, ready):
        dut = self.dut
        self.ready = ready
        release = read(dut.out_valid) and read(dut.out_last) and ready
        event = self.shown(release)
        dut.trigger_builder_event.value = event.packed() if event else 0
        heads = 0
        for column in range(COLUMNS):
            for place in range(2):
                if place < len(self.fifo[column]):
                    half = (1 << 30) | self.fifo[column][place].bits
                    heads |= half << ((2 * column + place) * HALF_W)
        dut.column_builder_head.value = heads
        dut.out_ready.value = ready
        self.take = [None] * COLUMNS
        for column in range(COLUMNS):
            credit = FIFO_DEPTH - len(self.fifo[column]) - (self.flight[column] is not None)
            source = self.source[column]
            if credit > 0 and source and source[0][0] <= self.cycle:
                self.take[column] = source.popleft()[1]

    def sample(self):
        dut = self.dut
        pops = read(dut.builder_column_pop)
        self.pops = [(pops >> (2 * column)) & 3 for column in range(COLUMNS)]
        valid = read(dut.out_valid)
        self.handshake = valid and self.ready
        self.word = read(dut.out_data)
        self.release = read(dut.builder_trigger_release)
        if self.release != (1 if self.handshake and read(dut.out_last) else 0):
            self.error('release %d with handshake %d' % (self.release, self.handshake))
        if read(dut.builder_regs_event_sent) != self.release:
            self.error('event_sent differs from release')

    def advance(self):
        for column in range(COLUMNS):
            pop = self.pops[column]
            if pop > len(self.fifo[column]):
                self.error('column %d popped %d of %d' % (column, pop, len(self.fifo[column])))
                pop = len(self.fifo[column])
            for _ in range(pop):
                self.fifo[column].popleft()
            if self.flight[column] is not None:
                self.fifo[column].append(self.flight[column])
            self.flight[column] = self.take[column]
            if len(self.fifo[column]) > FIFO_DEPTH:
                self.error('column %d FIFO overrun' % column)
        if self.handshake:
            self.word_cycles.append(self.cycle)
            if not self.expected:
                self.error('unexpected word %016x' % self.word)
            else:
                want = self.expected.popleft()
                if self.word != want:
                    self.error('word %d is %016x, expected %016x' % (self.received, self.word, want))
            self.received += 1
        if self.release:
            self.released += 1
            self.last_trailer_cycle = self.cycle
        self.cycle += 1

    async def step(self, ready):
        await FallingEdge(self.dut.clk)
        self.drive(ready)
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk)
        self.advance()

    def held(self):
        opened = sum(1 for event in self.events if event.open_cycle is not None)
        return opened - self.released

    def open_due(self, index, when):
        return index < len(self.events) and when <= self.cycle and self.held() < TAGS

    def done(self):
        return not self.expected


def rate(bench, start):
    cycles = bench.last_trailer_cycle - start + 1
    words = sum(1 for cycle in bench.word_cycles if cycle >= start)
    return words, cycles


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_backlog_rate(dut):
    """32 design-occupancy events on consecutive crossings behind out_ready low."""
    rng = random.Random(cocotb.RANDOM_SEED)
    ratios = []
    for trial in range(4):
        events = make_events(rng, [cluster_records(rng, 2) for _ in range(TAGS)])
        bench = Bench(dut, events)
        if trial == 0:
            await bench.start()
        else:
            await bench.reset()
        for index in range(TAGS):
            bench.open_event(index)
            for _ in range(XING_CYCLES):
                await bench.step(0)
        for _ in range(40):
            await bench.step(0)
        start = bench.cycle
        while not bench.done() and bench.cycle < start + 2000:
            await bench.step(1)
        assert bench.done(), 'backlog not drained'
        assert bench.errors == 0, '%d errors' % bench.errors
        words, cycles = rate(bench, start)
        ratios.append(words / cycles)
        dut._log.info('backlog %d: %d words in %d cycles, %.1f %%'
                      % (trial, words, cycles, 100.0 * words / cycles))
    assert min(ratios) >= 0.90, 'output busy on %.1f %% of the cycles' % (100 * min(ratios))


@cocotb.test()
async def test_one_word_per_cycle(dut):
    """With every record in the FIFOs and out_ready high, no cycle is idle."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    while True:
        sizes = [cluster_records(rng, rng.randint(0, 3)) for _ in range(TAGS // 2)]
        sizes[3] = []
        sizes[4] = column_records(rng, 7, 1)
        sizes[5] = column_records(rng, 0, 3) + column_records(rng, 1, 1) + column_records(rng, 6, 1)
        events = make_events(rng, sizes)
        pending = [sum(event.counts[c] for event in events) for c in range(COLUMNS)]
        if max(pending) <= FIFO_DEPTH:
            break
    bench = Bench(dut, events)
    await bench.start()
    for index in range(len(events)):
        bench.open_event(index)
    for _ in range(60):
        await bench.step(0)
    start = bench.cycle
    while not bench.done() and bench.cycle < start + 1000:
        await bench.step(1)
    assert bench.done() and bench.errors == 0, '%d errors' % bench.errors
    words, cycles = rate(bench, start)
    dut._log.info('%d words in %d cycles' % (words, cycles))
    assert words == cycles, 'idle cycles with every record waiting'


@cocotb.test()
async def test_random_traffic(dut):
    """Events of every size, random opening and random backpressure."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    sizes = []
    for _ in range(400):
        kind = rng.random()
        if kind < 0.15:
            sizes.append([])
        elif kind < 0.75:
            sizes.append(cluster_records(rng, rng.randint(1, 4)))
        elif kind < 0.95:
            sizes.append(dense_records(rng, rng.randint(1, 60)))
        else:
            column = rng.randrange(COLUMNS)
            sizes.append(column_records(rng, column, rng.randint(1, 40)))
    events = make_events(rng, sizes)
    bench = Bench(dut, events)
    await bench.start()
    index, when = 0, 0
    limit = 200000
    while not bench.done() and bench.cycle < limit:
        if bench.open_due(index, when):
            bench.open_event(index)
            index += 1
            when = bench.cycle + rng.choice([1, 2, 10, 10, 10, 30, 80])
        phase = (bench.cycle // 500) % 3
        ready = 1 if phase == 0 else rng.random() < (0.5 if phase == 1 else 0.1)
        await bench.step(int(ready))
    assert bench.done(), 'stopped after %d of %d words' % (bench.received, bench.received
                                                            + len(bench.expected))
    assert bench.errors == 0, '%d errors' % bench.errors
    dut._log.info('%d events, %d words in %d cycles' % (len(events), bench.received, bench.cycle))


@cocotb.test()
async def test_full_matrix_event(dut):
    """An event larger than the FIFOs runs at the columns' rate."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    sizes = [dense_records(rng, (PIX_COLS // 2) * (PIX_ROWS // 2)), cluster_records(rng, 2), []]
    events = make_events(rng, sizes)
    bench = Bench(dut, events)
    await bench.start()
    for index in range(len(events)):
        bench.open_event(index)
    start = bench.cycle
    while not bench.done() and bench.cycle < 20000:
        await bench.step(1)
    assert bench.done() and bench.errors == 0, '%d errors' % bench.errors
    first_end = bench.word_cycles[len(events[0].words()) - 1]
    dut._log.info('full-matrix event: %d words in %d cycles'
                  % (len(events[0].words()), first_end - start + 1))
    assert first_end - start + 1 <= len(events[0].records) + FIFO_DEPTH + OPEN_TO_RECORD + 4


@cocotb.test()
async def test_registered_trigger(dut):
    """A trigger table that shows the next event a cycle after the release."""
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    events = make_events(rng, [cluster_records(rng, 2) for _ in range(TAGS)])
    bench = Bench(dut, events, cooperative=False)
    await bench.start()
    for index in range(TAGS):
        bench.open_event(index)
        for _ in range(XING_CYCLES):
            await bench.step(0)
    for _ in range(40):
        await bench.step(0)
    start = bench.cycle
    while not bench.done() and bench.cycle < start + 2000:
        await bench.step(1)
    assert bench.done() and bench.errors == 0, '%d errors' % bench.errors
    words, cycles = rate(bench, start)
    dut._log.info('registered trigger: %d words in %d cycles, %.1f %%'
                  % (words, cycles, 100.0 * words / cycles))


@cocotb.test()
async def test_reset_mid_event(dut):
    """A reset cuts an event; the builder starts again at tag 0."""
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    events = make_events(rng, [dense_records(rng, 40) for _ in range(4)])
    bench = Bench(dut, events)
    await bench.start()
    for index in range(len(events)):
        bench.open_event(index)
    for _ in range(30):
        await bench.step(1)
    assert bench.received > 3 and bench.errors == 0
    events = make_events(rng, [cluster_records(rng, 2) for _ in range(6)])
    bench = Bench(dut, events)
    await bench.reset()
    for index in range(len(events)):
        bench.open_event(index)
    while not bench.done() and bench.cycle < 500:
        await bench.step(rng.randint(0, 1))
    assert bench.done() and bench.errors == 0, '%d errors' % bench.errors
