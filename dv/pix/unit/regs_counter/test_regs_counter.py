# =============================================================================
# test_regs_counter.py
# Pixel saturating counter testbench at a reduced width
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 2.5
COUNT_W  = 10
INCR_W   = 3
MAX_LAG  = 4


def read(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, 'to_unsigned') else int(value)


# =============================================================================
# Reference
# =============================================================================

class Counter:
    """Counter of the datasheet: adds incr, saturates at all ones, and a clear
    wins over an event in its cycle."""

    def __init__(self, width):
        self.maximum = (1 << width) - 1
        self.count = 0

    def edge(self, clear, incr):
        if clear:
            self.count = 0
        else:
            self.count = min(self.count + incr, self.maximum)


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Compares count with the reference of `lag` cycles before. The lag is
    measured once, at the first event after reset, and held from then on."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Counter(COUNT_W)
        self.history = []
        self.lag = None
        self.cycle = 0
        self.errors = 0
        self.checks = 0
        self.saturated_cycles = 0
        self.clear_with_event = 0
        self.overshoots = 0

    async def start(self):
        assert len(self.dut.count) == COUNT_W and len(self.dut.incr) == INCR_W, \
            'count %d and incr %d bits, the bench expects %d and %d' \
            % (len(self.dut.count), len(self.dut.incr), COUNT_W, INCR_W)
        Clock(self.dut.clk, CLOCK_NS, unit='ns').start()
        await self.reset()
        await self.measure_lag()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.dut.clear.value = 0
        self.dut.incr.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.model.count = 0
        self.history = [0] * (MAX_LAG + 1)
        if read(self.dut.count) != 0:
            self.fail('count %d in reset' % read(self.dut.count))
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    async def measure_lag(self):
        self.dut.incr.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.incr.value = 0
        for lag in range(1, MAX_LAG + 1):
            if read(self.dut.count) == 1:
                self.lag = lag
                break
            await FallingEdge(self.dut.clk)
        assert self.lag is not None, 'no count within %d cycles of an event' % MAX_LAG
        self.dut._log.info('count follows an event after %d cycle(s)' % self.lag)
        self.model.count = 1
        self.history = [1] * (MAX_LAG + 1)
        await self.step(1, 0, 'clear after the lag measurement')
        for _ in range(self.lag + 1):
            await self.step(0, 0, 'settle')

    def fail(self, text):
        self.errors += 1
        if self.errors <= 10:
            self.dut._log.error('cycle %d: %s' % (self.cycle, text))

    async def step(self, clear, incr, where='step'):
        self.dut.clear.value = clear
        self.dut.incr.value = incr
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if clear and incr:
            self.clear_with_event += 1
        if not clear and self.model.count + incr > self.model.maximum:
            self.overshoots += 1
        self.model.edge(clear, incr)
        self.history.append(self.model.count)
        self.history = self.history[-(MAX_LAG + 1):]
        if self.model.count == self.model.maximum:
            self.saturated_cycles += 1

        # the reference value `lag` - 1 edges back is the one on the output
        want = self.history[-self.lag]
        seen = read(self.dut.count)
        self.checks += 1
        if seen != want:
            self.fail('%s: count %d, expected %d' % (where, seen, want))

    async def fill(self, amounts, where='fill'):
        while self.model.count < self.model.maximum:
            await self.step(0, self.rng.choice(amounts), where)

    def finish(self):
        assert self.errors == 0, '%d count mismatches in %d checks' % (self.errors, self.checks)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_saturate_and_hold(dut):
    """Single and multiple events up to all ones, held there, cleared and
    filled again."""
    bench = Bench(dut, 1)
    await bench.start()
    maximum = bench.model.maximum
    await bench.fill((1,))
    for _ in range(3 * maximum // 2):
        await bench.step(0, bench.rng.randint(1, (1 << INCR_W) - 1), 'hold')
    for _ in range(100):
        await bench.step(0, bench.rng.randint(0, 1), 'hold')
    await bench.step(1, 0, 'clear')
    await bench.fill(tuple(range(1 << INCR_W)), 'refill')
    for near in range(1, 1 << INCR_W):
        await bench.step(1, 0, 'clear before overshoot')
        while bench.model.count < maximum - near:
            await bench.step(0, min(maximum - near - bench.model.count, (1 << INCR_W) - 1),
                             'approach')
        await bench.step(0, (1 << INCR_W) - 1, 'overshoot by %d' % ((1 << INCR_W) - 1 - near))
    dut._log.info('saturation: %d cycles held at %d, %d events past all ones, lag %d, '
                  '%d checks' % (bench.saturated_cycles, maximum, bench.overshoots, bench.lag,
                                 bench.checks))
    assert bench.saturated_cycles > maximum
    bench.finish()


@cocotb.test()
async def test_clear_against_event(dut):
    """A clear with an event in its cycle at counts across the carries and
    at all ones, then counting on from zero."""
    bench = Bench(dut, 2)
    await bench.start()
    maximum = bench.model.maximum
    targets = sorted({0, 1, 2, 3, 4, 7, 8, 15, 16, 31, 32, 63, 64, 127, 128, 255, 256, 511, 512,
                      maximum - 1, maximum} | {bench.rng.randrange(maximum) for _ in range(20)})
    for target in targets:
        while bench.model.count < target:
            await bench.step(0, min(target - bench.model.count, (1 << INCR_W) - 1),
                             'count to %d' % target)
        incr = bench.rng.randint(1, (1 << INCR_W) - 1)
        await bench.step(1, incr, 'clear with an event of %d at %d' % (incr, target))
        for _ in range(40):
            await bench.step(0, 1, 'after the clear at %d' % target)
        await bench.step(1, 0, 'clear')
    dut._log.info('clear against an event at %d counts, %d checks'
                  % (bench.clear_with_event, bench.checks))
    assert bench.clear_with_event == len(targets)
    bench.finish()


@cocotb.test()
async def test_random(dut):
    """Random events and clears, with runs to saturation and resets."""
    bench = Bench(dut, 3)
    await bench.start()
    rng = bench.rng
    for block in range(30):
        clear_rate = rng.choice((0.0, 0.002, 0.05, 0.3))
        high = rng.choice((1, 3, (1 << INCR_W) - 1))
        for _ in range(rng.randint(100, 500)):
            await bench.step(rng.random() < clear_rate, rng.randint(0, high))
        if block % 10 == 9:
            await bench.reset(rng.randint(1, 3))
    dut._log.info('random: %d checks, %d cycles at all ones, %d clears with an event'
                  % (bench.checks, bench.saturated_cycles, bench.clear_with_event))
    assert bench.saturated_cycles > 0 and bench.clear_with_event > 0
    bench.finish()
