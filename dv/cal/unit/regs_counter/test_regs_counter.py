# =============================================================================
# test_regs_counter.py
# Saturating counter testbench at a reduced width
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 2.5
COUNT_W = 8


def read(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, 'to_unsigned') else int(value)


# =============================================================================
# Reference
# =============================================================================

class Counter:
    """Datasheet counter: saturates at all ones, a clear wins over an event."""

    def __init__(self, width):
        self.maximum = (1 << width) - 1
        self.count = 0

    def edge(self, clear, incr):
        if clear:
            self.count = 0
        elif incr:
            self.count = min(self.count + 1, self.maximum)


# =============================================================================
# Bench
# =============================================================================

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = Counter(COUNT_W)
        self.cycle = 0
        self.errors = 0
        self.saturated_cycles = 0
        self.clear_with_event = 0

    async def start(self):
        assert len(self.dut.count) == COUNT_W, \
            'count is %d bits, the bench expects %d' % (len(self.dut.count), COUNT_W)
        Clock(self.dut.clk, CLOCK_NS, unit='ns').start()
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.dut.clear.value = 0
        self.dut.incr.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.model.count = 0
        self.check('reset')
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        self.check('release')

    def check(self, where):
        seen = read(self.dut.count)
        if seen != self.model.count:
            self.errors += 1
            if self.errors <= 10:
                self.dut._log.error('%s cycle %d: count %d, expected %d'
                                    % (where, self.cycle, seen, self.model.count))

    async def step(self, clear, incr, where='step'):
        self.dut.clear.value = clear
        self.dut.incr.value = incr
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.model.edge(clear, incr)
        if clear and incr:
            self.clear_with_event += 1
        if self.model.count == self.model.maximum:
            self.saturated_cycles += 1
        self.check(where)

    async def fill(self, where='fill'):
        while self.model.count < self.model.maximum:
            await self.step(0, 1, where)

    def finish(self):
        assert self.errors == 0, '%d count mismatches' % self.errors


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_saturate_and_hold(dut):
    """Events up to all ones, then events held on for many cycles."""
    bench = Bench(dut)
    await bench.start()
    await bench.fill()
    for _ in range(3 * bench.model.maximum):
        await bench.step(0, 1, 'hold')
    for _ in range(200):
        await bench.step(0, random.random() < 0.5, 'hold')
    await bench.step(1, 0, 'clear')
    await bench.fill('refill')
    assert bench.saturated_cycles > 3 * bench.model.maximum
    bench.finish()


@cocotb.test()
async def test_clear_wins(dut):
    """A clear with an event in its cycle at every count, then counting on."""
    bench = Bench(dut)
    await bench.start()
    for target in range(bench.model.maximum + 1):
        while bench.model.count < target:
            await bench.step(0, 1, 'count to %d' % target)
        await bench.step(1, 1, 'clear with event at %d' % target)
        # count past the next carry of the low half to see it was cleared too
        for _ in range(20):
            await bench.step(0, 1, 'after clear at %d' % target)
        await bench.step(1, 0, 'clear')
    assert bench.clear_with_event == bench.model.maximum + 1
    bench.finish()


@cocotb.test()
async def test_random(dut):
    """Random events and clears, with runs to saturation and resets."""
    bench = Bench(dut)
    await bench.start()
    for block in range(40):
        clear_rate = random.choice((0.0, 0.005, 0.05, 0.3))
        incr_rate = random.choice((0.3, 0.8, 1.0))
        for _ in range(random.randint(50, 600)):
            await bench.step(random.random() < clear_rate, random.random() < incr_rate)
        if block % 10 == 9:
            await bench.reset(random.randint(1, 3))
    assert bench.saturated_cycles > 0 and bench.clear_with_event > 0
    bench.finish()
