# =============================================================================
# test_core.py
# Core testbench with its regions against a region model
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 2.5
PIX_COLS = 64
COLUMN = 3                  # position ports of the core
CORE_ROW = 5
SIDE = 8                    # pixels a core side
SLOTS = 8
TAGS = 32
TOT_MAX = 15
TICKS = 512
COUNT_DELAY = 3             # strobe at the core to its counts
MASK_DELAY = 2              # mask read at the core to its word

# pix_bcast_t fields, lowest bit
DATA_LSB, WORD_LSB, SELECT_BIT, READ_BIT, WRITE_BIT = 0, 32, 39, 40, 41
INJECT_BIT, ENABLE_BIT, TAG_LSB, ACCEPT_BIT, EXPIRY_LSB, TICK_LSB, STROBE_BIT = (
    42, 43, 44, 49, 50, 59, 68)


def read(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, 'to_unsigned') else int(value)


def pixel_number(row, col):
    return PIX_COLS * (SIDE * CORE_ROW + row) + SIDE * COLUMN + col


# =============================================================================
# Region model
# =============================================================================

class Slot:
    def __init__(self, tick, hit_map):
        self.state = 'waiting'
        self.tick = tick
        self.hit_map = hit_map
        self.tot = [1 if hit_map >> p & 1 else 0 for p in range(4)]
        self.tag = None


class Region:
    def __init__(self, index):
        self.col = 4 * COLUMN + index % 4
        self.row = 4 * CORE_ROW + index // 4
        self.enable = [1] * 4
        self.inject = [0] * 4
        self.prev = [0] * 4
        self.open = [None] * 4
        self.slots = [None] * SLOTS

    def pixel(self, p):
        """Row and column in the core of pixel p."""
        index_row, index_col = self.row % 4, self.col % 4
        return 2 * index_row + p // 2, 2 * index_col + p % 2

    def sample(self, hits, strobe):
        sample = []
        for p in range(4):
            row, col = self.pixel(p)
            hit = hits[row][col] or (strobe['inject'] and self.inject[p])
            sample.append(int(bool(hit and self.enable[p] and strobe['enable'])))
        return sample

    def uncertain(self, hits, strobe):
        """Starting pixels whose slot depends on when a read slot is granted.

        A slot whose tag is open but whose record has not been popped may
        or may not be free in the core yet, which decides a loss only when
        no other slot is free.
        """
        sample = self.sample(hits, strobe)
        starts = [p for p in range(4) if sample[p] and not self.prev[p]]
        free = [j for j, slot in enumerate(self.slots) if slot is None or (
            slot.state == 'waiting' and slot.tick == strobe['expiry'] and not strobe['accept'])]
        reading = [slot for slot in self.slots if slot and slot.state == 'reading']
        return starts if starts and not free and reading else []

    def strobe(self, hits, strobe):
        triggered = lost = 0
        for j, slot in enumerate(self.slots):
            if slot and slot.state == 'waiting' and slot.tick == strobe['expiry']:
                if strobe['accept']:
                    slot.state, slot.tag, triggered = 'triggered', strobe['tag'], 1
                else:
                    self.slots[j] = None
        sample = self.sample(hits, strobe)
        for p in range(4):
            slot = self.open[p]
            if slot is None:
                continue
            if sample[p]:
                slot.tot[p] += 1
                if slot.tot[p] == TOT_MAX:
                    self.open[p] = None
            else:
                self.open[p] = None
        starts = [p for p in range(4) if sample[p] and not self.prev[p]]
        if starts:
            free = [j for j in range(SLOTS) if self.slots[j] is None]
            if free:
                slot = Slot(strobe['tick'], sum(1 << p for p in starts))
                self.slots[free[0]] = slot
                for p in starts:
                    self.open[p] = slot
            else:
                lost = 1
        self.prev = sample
        return triggered, lost

    def take(self, tag):
        """Record of the slot of a tag, which stays until it is popped."""
        for slot in self.slots:
            if slot and slot.state == 'triggered' and slot.tag == tag:
                slot.state = 'reading'
                value = (self.col << 25) | (self.row << 20) | (slot.hit_map << 16)
                for p in range(4):
                    value |= slot.tot[p] << (4 * p)
                return value, slot
        return None

    def release(self, slot):
        self.slots[self.slots.index(slot)] = None


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Stands in for the crossing timing unit, the trigger unit and the column.

    A tag opens a few cycles after its counts leave the core and is held
    until its records have been popped, so at most 32 are held.
    """

    def __init__(self, dut, rng, latency):
        self.dut = dut
        self.rng = rng
        self.latency = latency
        self.regions = [Region(k) for k in range(16)]
        self.hits = [[0] * SIDE for _ in range(SIDE)]
        self.tick = 0
        self.cycle = 0
        self.errors = 0
        self.counts = deque()       # (cycle due, accept, triggered, lost)
        self.masks = deque()        # (cycle due, word)
        self.alloc = 0
        self.open = 0
        self.open_due = deque()
        self.held = deque()         # tags from acceptance to the last pop
        self.expected = deque()     # last, record, tag number, region, slot
        self.records = 0
        self.lost = 0
        self.capped = 0
        self.pop_cycles = []
        self.pop_rate = 1.0

    def error(self, text):
        self.errors += 1
        if self.errors <= 10:
            self.dut._log.error('cycle %d: %s' % (self.cycle, text))

    async def start(self):
        self.dut.rst_n.value = 0
        self.dut.column_core_index.value = COLUMN
        self.dut.column_core_row.value = CORE_ROW
        self.dut.column_core_bcast.value = 0
        self.dut.column_core_sample.value = 0
        self.dut.column_core_open.value = 0
        self.dut.column_core_pop.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    # -------------------------------------------------------------------------
    # inputs
    # -------------------------------------------------------------------------
    def sample_value(self):
        value = 0
        for row in range(SIDE):
            for col in range(SIDE):
                value |= self.hits[row][col] << (SIDE * row + col)
        return value

    def strobe_value(self, strobe):
        return ((1 << STROBE_BIT) | (strobe['tick'] << TICK_LSB)
                | (strobe['expiry'] << EXPIRY_LSB) | (strobe['accept'] << ACCEPT_BIT)
                | ((strobe['tag'] & 31) << TAG_LSB) | (strobe['enable'] << ENABLE_BIT)
                | (strobe['inject'] << INJECT_BIT))

    def mask_write(self, select, word, data):
        """Applies a mask write to the model and returns its bits."""
        for region in self.regions:
            for p in range(4):
                row, col = region.pixel(p)
                number = pixel_number(row, col)
                if number // 32 == word:
                    target = region.inject if select else region.enable
                    target[p] = data >> (number % 32) & 1
        return ((1 << WRITE_BIT) | (select << SELECT_BIT) | (word << WORD_LSB)
                | (data << DATA_LSB))

    def mask_read(self, select, word):
        data = 0
        for region in self.regions:
            for p in range(4):
                row, col = region.pixel(p)
                number = pixel_number(row, col)
                if number // 32 == word:
                    source = region.inject if select else region.enable
                    data |= source[p] << (number % 32)
        self.masks.append((self.cycle + 1 + MASK_DELAY, data))
        return (1 << READ_BIT) | (select << SELECT_BIT) | (word << WORD_LSB)

    def strobe(self, accept_wanted, enable=1, inject=0, mask=0):
        """Applies a strobe to the model and returns the broadcast word."""
        accept = int(accept_wanted and len(self.held) < TAGS)
        strobe = {'tick': self.tick, 'expiry': (self.tick - self.latency) % TICKS,
                  'accept': accept, 'tag': self.alloc % TAGS, 'enable': enable,
                  'inject': inject}
        for region in self.regions:
            for p in region.uncertain(self.hits, strobe):
                row, col = region.pixel(p)
                self.hits[row][col] = 0
            if region.uncertain(self.hits, strobe):
                strobe['inject'] = 0
        self.dut.column_core_sample.value = self.sample_value()
        triggered = lost = 0
        for region in self.regions:
            region_triggered, region_lost = region.strobe(self.hits, strobe)
            triggered += region_triggered
            lost += region_lost
        self.lost += lost
        self.counts.append((self.cycle + 1 + COUNT_DELAY, accept, triggered, lost))
        if accept:
            self.held.append([self.alloc, triggered])
            self.open_due.append(self.cycle + 1 + COUNT_DELAY + self.rng.randint(0, 3))
            self.alloc += 1
        self.tick = (self.tick + 1) % TICKS
        return self.strobe_value(strobe) | mask

    # -------------------------------------------------------------------------
    # one cycle: check the outputs, then drive the inputs
    # -------------------------------------------------------------------------
    async def step(self, bcast=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        count = read(dut.core_column_count)
        if self.counts and self.counts[0][0] == self.cycle:
            _, accept, triggered, lost = self.counts.popleft()
            want = (1 << 11) | (accept << 10) | (triggered << 5) | lost
            if count != want:
                self.error('count %03x, expected %03x' % (count, want))
        elif count >> 11 & 1:
            self.error('count valid with no strobe')
        mask = read(dut.core_column_mask)
        if self.masks and self.masks[0][0] == self.cycle:
            _, data = self.masks.popleft()
            if mask != (1 << 32) | data:
                self.error('mask read %09x, expected %08x' % (mask, data))
        elif mask >> 32 & 1:
            self.error('mask read valid with no command')
        while self.open_due and self.open_due[0] <= self.cycle:
            self.open_due.popleft()
            self.open_tag(self.open)
            self.open += 1
        head = read(dut.core_column_head)
        pop = head >> 31 & 1 and self.rng.random() < self.pop_rate
        if pop:
            self.take(head)
        dut.column_core_pop.value = int(pop)
        dut.column_core_open.value = self.open % (2 * TAGS)
        dut.column_core_bcast.value = bcast

    def open_tag(self, number):
        tag = number % TAGS
        taken = []
        for region in self.regions:
            record = region.take(tag)
            if record is not None:
                taken.append((region, record[0], record[1]))
        for index, (region, record, slot) in enumerate(taken):
            self.expected.append((int(index == len(taken) - 1), record, number, region, slot))
        entry = next(item for item in self.held if item[0] == number)
        if entry[1] != len(taken):
            self.error('tag %d counted %d, holds %d' % (number, entry[1], len(taken)))
        if not taken:
            self.held.remove(entry)

    def take(self, head):
        self.records += 1
        self.pop_cycles.append(self.cycle)
        if not self.expected:
            self.error('record %08x with none expected' % (head & 0x7FFFFFFF))
            return
        last, record, number, region, slot = self.expected.popleft()
        region.release(slot)
        got_last, got_record = head >> 30 & 1, head & ((1 << 30) - 1)
        self.capped += any((record >> (4 * p) & 15) == TOT_MAX for p in range(4))
        if (got_last, got_record) != (last, record):
            self.error('record %08x last %d, expected %08x last %d'
                       % (got_record, got_last, record, last))
        if last:
            entry = next(item for item in self.held if item[0] == number)
            self.held.remove(entry)

    async def crossing(self, accept=0, enable=1, inject=0, mask=0, gap=10):
        await self.step(self.strobe(accept, enable, inject, mask))
        for _ in range(gap - 1):
            await self.step()

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.expected and not self.open_due and not self.counts:
                break
            await self.step()
        for _ in range(8):
            await self.step()

    def check_done(self):
        assert not self.expected, '%d records not read' % len(self.expected)
        assert self.errors == 0, '%d errors' % self.errors


def set_hits(bench, pixels):
    for row in range(SIDE):
        for col in range(SIDE):
            bench.hits[row][col] = int((row, col) in pixels)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_random_traffic(dut):
    """Random hits, ToT, triggers, masks, injection and backpressure."""
    rng = random.Random(11)
    Clock(dut.clk, CLOCK_NS, unit='ns').start()
    for latency in (16, 41):
        bench = Bench(dut, rng, latency)
        await bench.start()
        bench.pop_rate = 0.5
        long_hits = {}
        for xing in range(1500):
            for key in list(long_hits):
                long_hits[key] -= 1
                if long_hits[key] == 0:
                    del long_hits[key]
            for _ in range(rng.choice((0, 0, 1, 2, 4))):
                long_hits[(rng.randrange(SIDE), rng.randrange(SIDE))] = rng.choice(
                    (1, 1, 2, 3, 7, 14, 15, 16, 20))
            # short hits in one region, often enough to run out of slots
            for pixel in ((6, 2), (6, 3), (7, 2), (7, 3)):
                if pixel not in long_hits and rng.random() < 0.3:
                    long_hits[pixel] = 1
            set_hits(bench, long_hits)
            mask = 0
            if rng.random() < 0.03:
                mask = bench.mask_write(rng.randrange(2), 2 * (SIDE * CORE_ROW) + rng.randrange(
                    2 * SIDE), rng.getrandbits(32) | (0 if rng.random() < 0.5 else 0xFFFFFFFF))
            enable = int(rng.random() > 0.02)
            inject = int(rng.random() < 0.05)
            await bench.crossing(accept=rng.random() < 0.3, enable=enable, inject=inject,
                                 mask=mask, gap=rng.choice((10, 10, 10, 11, 13)))
            for key in list(long_hits):
                if not bench.hits[key[0]][key[1]]:
                    del long_hits[key]
            if rng.random() < 0.05:
                await bench.step(bench.mask_read(rng.randrange(2),
                                                 2 * (SIDE * CORE_ROW) + rng.randrange(2 * SIDE)))
        set_hits(bench, {})
        for _ in range(latency + 2):
            await bench.crossing()
        await bench.drain()
        bench.check_done()
        dut._log.info('L %d: %d records, %d with ToT 15, %d regions lost hits'
                      % (latency, bench.records, bench.capped, bench.lost))
        assert bench.records > 500 and bench.capped > 0 and bench.lost > 0


@cocotb.test()
async def test_full_core_rate(dut):
    """Every pixel hit: sixteen records a tag leave at one a cycle."""
    rng = random.Random(5)
    Clock(dut.clk, CLOCK_NS, unit='ns').start()
    latency = 16
    bench = Bench(dut, rng, latency)
    await bench.start()
    tags = 24
    for xing in range(tags + latency):
        set_hits(bench, {(row, col) for row in range(SIDE) for col in range(SIDE)}
                 if xing < tags and xing % 3 == 0 else {})
        await bench.crossing(accept=xing >= latency)
    await bench.drain()
    bench.check_done()
    assert bench.records == 16 * tags // 3


@cocotb.test()
async def test_backlog_rate(dut):
    """Full tags between empty ones leave with one idle cycle a full tag."""
    rng = random.Random(6)
    Clock(dut.clk, CLOCK_NS, unit='ns').start()
    latency = 16
    bench = Bench(dut, rng, latency)
    await bench.start()
    tags = 12
    bench.pop_rate = 0.0
    for xing in range(tags + latency):
        set_hits(bench, {(row, col) for row in range(SIDE) for col in range(SIDE)}
                 if xing < tags and xing % 2 == 0 else {})
        await bench.crossing(accept=xing >= latency)
    for xing in range(tags):
        await bench.crossing(accept=1)
    for _ in range(20):
        await bench.step()
    bench.pop_rate = 1.0
    await bench.drain()
    bench.check_done()
    records = 16 * tags // 2
    assert bench.records == records
    span = bench.pop_cycles[-1] - bench.pop_cycles[0] + 1
    dut._log.info('%d records of %d tags in %d cycles' % (records, tags, span))
    assert span <= records + tags // 2, 'backlog took %d cycles' % span


@cocotb.test()
async def test_slot_overflow(dut):
    """A region hit at every crossing runs out of slots and reports losses."""
    rng = random.Random(7)
    Clock(dut.clk, CLOCK_NS, unit='ns').start()
    bench = Bench(dut, rng, 30)
    await bench.start()
    for xing in range(60):
        set_hits(bench, {(0, 0)} if xing % 2 == 0 else {(0, 1)} if xing % 3 else {})
        await bench.crossing(accept=xing % 5 == 0)
    set_hits(bench, {})
    for _ in range(40):
        await bench.crossing()
    await bench.drain()
    bench.check_done()
    assert bench.lost > 0
