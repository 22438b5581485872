# =============================================================================
# test_counter.py
# Saturating event counter testbench
# =============================================================================

import random

import cocotb
from cocotb.triggers import ReadOnly

from vmt_bench import Bench

INCR_MAX = 15


# =============================================================================
# Reference
# =============================================================================

class CounterModel:
    """Count seen in each cycle for one reading of the add and clear timing.

    The datasheet says that a counter adds events one cycle late and that a
    clear wins over events in its own cycle. The increment is therefore
    either added at the next edge (delay 1) or held one cycle first
    (delay 2), and with a held increment the clear either drops the held
    value only or the incoming one as well.
    """

    def __init__(self, width, delay, clear_both=False):
        self.maximum = (1 << width) - 1
        self.delay = delay
        self.clear_both = clear_both
        self.count = 0
        self.held = 0

    def edge(self, clear, incr):
        if self.delay == 1:
            self.count = 0 if clear else min(self.count + incr, self.maximum)
            return
        self.count = 0 if clear else min(self.count + self.held, self.maximum)
        self.held = 0 if clear and self.clear_both else incr


READINGS = (('added at the next edge', 1, False), ('held one cycle', 2, False),
            ('held one cycle, clear drops both', 2, True))


class CounterBench(Bench):
    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.width = len(dut.count)
        self.trace = []

    @property
    def maximum(self):
        return (1 << self.width) - 1

    async def begin(self):
        await self.start({'clear': 0, 'incr': 0})

    async def drive(self, clear, incr):
        """One cycle: sample the count, then apply clear and incr up to the next edge."""
        self.dut.clear.value = clear
        self.dut.incr.value = incr
        await ReadOnly()
        seen = self.read('count')
        self.trace.append((self.cycle, clear, incr, seen))
        await self.cycles(1)

    def judge(self):
        """Replays the trace against every reading; one of them must hold in every cycle."""
        matching = []
        first_miss = {}
        for text, delay, both in READINGS:
            model = CounterModel(self.width, delay, both)
            for cycle, clear, incr, seen in self.trace:
                if seen != model.count:
                    first_miss[text] = (cycle, model.count, seen, clear, incr)
                    break
                model.edge(clear, incr)
            else:
                matching.append(text)
        self.checks += len(self.trace)
        if matching:
            self.dut._log.info('width %d, %d cycles, count follows: %s'
                               % (self.width, len(self.trace), ', '.join(matching)))
        else:
            for text, (cycle, expected, seen, clear, incr) in first_miss.items():
                self.fail('count, reading "%s"' % text,
                          'cycle %d: clear %d incr %d, expected %d, seen %d'
                          % (cycle, clear, incr, expected, seen))
        self.trace = []
        return matching

    def monotonic(self):
        """Without a clear the count never falls and never passes all ones."""
        previous = None
        for cycle, clear, _, seen in self.trace:
            self.checks += 1
            if previous is not None and seen < previous:
                self.fail('count fell without a clear', 'cycle %d: %d after %d'
                          % (cycle, seen, previous))
            previous = 0 if clear else seen


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_reset_value_and_single_events(dut):
    bench = CounterBench(dut, 'counter single events')
    await bench.begin()
    for _ in range(3):
        await bench.drive(0, 0)
    for incr in (1, 0, 0, 1, 1, 1, 0, 2, 0, INCR_MAX, 0, 0):
        await bench.drive(0, incr)
    for _ in range(4):
        await bench.drive(0, 0)
    bench.monotonic()
    bench.judge()
    bench.finish()


@cocotb.test()
async def test_random_events_and_clears(dut):
    bench = CounterBench(dut, 'counter random')
    rng = random.Random(611)
    await bench.begin()
    for _ in range(4000):
        clear = int(rng.random() < 0.02)
        incr = rng.choice((0, 0, 0, 1, 1, 2, rng.randrange(INCR_MAX + 1)))
        await bench.drive(clear, incr)
    bench.judge()
    bench.finish()


@cocotb.test()
async def test_carry_between_halves(dut):
    bench = CounterBench(dut, 'counter carry')
    await bench.begin()
    low_width = bench.width // 2

    # every step across the low half boundary, sampled in every cycle
    for start_gap in range(1, INCR_MAX + 1):
        await bench.drive(1, 0)
        await bench.drive(0, 0)
        target = (1 << low_width) - start_gap
        while target > 0:
            step = min(target, INCR_MAX)
            await bench.drive(0, step)
            target -= step
        for _ in range(2):
            await bench.drive(0, 0)
        await bench.drive(0, INCR_MAX)
        for _ in range(3):
            await bench.drive(0, 0)
    bench.monotonic()
    bench.judge()
    bench.finish()


@cocotb.test()
async def test_saturation(dut):
    bench = CounterBench(dut, 'counter saturation')
    rng = random.Random(612)

    # all ones must be reachable in simulation, so the file list narrows the counter
    assert bench.width <= 16, 'COUNT_W %d is too wide to saturate here' % bench.width
    await bench.begin()

    # fill to all ones with the largest increment, then keep counting
    for _ in range(bench.maximum // INCR_MAX + 8):
        await bench.drive(0, INCR_MAX)
    for _ in range(64):
        await bench.drive(0, rng.randrange(INCR_MAX + 1))
    for _ in range(3):
        await bench.drive(0, 0)
    saturated = bench.trace[-1][3]
    bench.check('count held at all ones', bench.maximum, saturated, 'increments past all ones')
    bench.monotonic()

    # every approach to all ones, from each distance with each increment
    for distance in range(1, INCR_MAX + 2):
        for incr in (1, distance - 1, distance, distance + 1, INCR_MAX):
            if not 1 <= incr <= INCR_MAX:
                continue
            await bench.drive(1, 0)
            remaining = bench.maximum - distance
            while remaining > 0:
                step = min(remaining, INCR_MAX)
                await bench.drive(0, step)
                remaining -= step
            await bench.drive(0, 0)
            await bench.drive(0, 0)
            for _ in range(3):
                await bench.drive(0, incr)
            await bench.drive(0, 0)
            await bench.drive(0, 0)

    # clear at all ones, with and without events in the same cycle
    for incr in (0, 1, INCR_MAX):
        await bench.drive(1, incr)
        await bench.drive(0, 0)
        await bench.drive(0, 0)
        for _ in range(bench.maximum // INCR_MAX + 4):
            await bench.drive(0, INCR_MAX)
    await bench.drive(1, 0)
    for _ in range(3):
        await bench.drive(0, 0)
    bench.check('count after the last clear', 0, bench.trace[-1][3], 'clear at all ones')
    bench.judge()
    bench.finish()


@cocotb.test()
async def test_reset_while_counting(dut):
    bench = CounterBench(dut, 'counter reset')
    await bench.begin()
    for _ in range(20):
        await bench.drive(0, 7)
    bench.judge()
    await bench.reset(3, ['count'])
    bench.trace = []
    for _ in range(3):
        await bench.drive(0, 0)
    bench.check('count after reset', 0, bench.trace[0][3], 'reset after 20 increments of 7')
    for _ in range(10):
        await bench.drive(0, 3)
    await bench.drive(0, 0)
    await bench.drive(0, 0)
    bench.judge()
    bench.finish()
