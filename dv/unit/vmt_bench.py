# =============================================================================
# vmt_bench.py
# Clock, reset and checking routines for unit testbenches
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_NS = 2.5
MAX_REPORTED = 8


class Bench:
    """Drives on falling edges and counts cycles from the end of reset."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.cycle = 0
        self.errors = []
        self.checks = 0

    async def start(self, inputs, reset_cycles=5):
        Clock(self.dut.clk, CLOCK_NS, unit='ns').start()
        self.dut.rst_n.value = 0
        for name, value in inputs.items():
            getattr(self.dut, name).value = value
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        self.cycle = 0
        cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def reset(self, cycles, quiet):
        """Reset in mid-traffic; the named outputs must stay low meanwhile."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            for name in quiet:
                self.check(f'{name} during reset', 0, self.read(name))
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def settle(self):
        """Wait for this cycle's outputs after the falling-edge drive."""
        await ReadOnly()

    async def cycles(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def read(self, name):
        value = getattr(self.dut, name).value
        if str(value).strip('01'):
            self.fail(f'{name} not 0/1', str(value))
            return 0
        return int(str(value), 2)

    def check(self, what, expected, seen, stimulus=''):
        self.checks += 1
        if expected != seen:
            self.fail(what, f'stimulus: {stimulus}\n    expected: {expected}\n    seen:     {seen}')

    def fail(self, what, detail=''):
        self.errors.append(f'cycle {self.cycle}: {what}\n    {detail}')
        self.dut._log.error('%s: %s', what, detail)

    def finish(self):
        self.dut._log.info('%s: %d checks, %d errors', self.name, self.checks, len(self.errors))
        assert self.checks > 0, 'no check ran'
        assert not self.errors, '\n'.join(self.errors[:MAX_REPORTED])
