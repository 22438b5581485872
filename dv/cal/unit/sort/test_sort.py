# =============================================================================
# test_sort.py
# Top-four sorter testbench against a datasheet model
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 2.5
MAX_REPORTED = 8

PHASES = 8
TOP = 4
COUNT_MAX = 255
CROSSING_CYCLES = 10

# e/gamma set 7 cycles, jet set 5 cycles from the phase-7 step
LATENCY = {32: 7, 8: 5}


# =============================================================================
# Reference
# =============================================================================

def expected_result(candidates):
    """Section 8.1: largest key first, equal keys to the lower position."""
    ranked = sorted(candidates, key=lambda c: (-c[0], c[1]))
    slots = [(1, key, pos, data) for key, pos, data in ranked[:TOP]]
    slots += [(0, 0, 0, 0)] * (TOP - len(slots))
    return {'slots': slots, 'count': min(len(candidates), COUNT_MAX)}


def read(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, 'to_unsigned') else int(value)


# =============================================================================
# Stimulus
# =============================================================================

class Crossing:
    """Eight phases of candidates, each entry (valid, key, pos, data)."""

    def __init__(self, phases):
        self.phases = phases

    def candidates(self):
        return [(key, pos, data) for phase in self.phases
                for valid, key, pos, data in phase if valid]


class SortBench:

    def __init__(self, dut):
        self.dut = dut
        self.inputs = len(dut.in_valid)
        self.key_w = len(dut.out_key) // TOP
        self.pos_w = len(dut.out_pos) // TOP
        self.data_w = len(dut.out_data) // TOP
        self.latency = LATENCY[self.inputs]
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        self.errors = []
        self.checks = 0
        self.results = 0
        dut._log.info('%d inputs, key %d bits, pos %d bits, data %d bits', self.inputs,
                      self.key_w, self.pos_w, self.data_w)

    # -------------------------------------------------------------------------
    # Crossing builders
    # -------------------------------------------------------------------------
    def positions(self):
        """Unique raster positions of the crossing, in no particular order."""
        return self.rng.sample(range(1 << self.pos_w), PHASES * self.inputs)

    def crossing(self, density, keys, garbage=True, positions=None):
        positions = positions or self.positions()
        phases = []
        for phase in range(PHASES):
            entries = []
            for k in range(self.inputs):
                pos = positions[phase * self.inputs + k]
                if self.rng.random() < density:
                    entries.append((1, self.rng.choice(keys), pos,
                                    self.rng.getrandbits(self.data_w)))
                elif garbage:
                    entries.append((0, self.rng.getrandbits(self.key_w), pos,
                                    self.rng.getrandbits(self.data_w)))
                else:
                    entries.append((0, 0, 0, 0))
            phases.append(entries)
        return Crossing(phases)

    def from_entries(self, placed):
        """Crossing with candidates only at the given (phase, k) entries."""
        phases = [[(0, 0, 0, 0)] * self.inputs for _ in range(PHASES)]
        for (phase, k), (key, pos, data) in placed.items():
            phases[phase][k] = (1, key, pos, data)
        return Crossing(phases)

    # -------------------------------------------------------------------------
    # Drive and check
    # -------------------------------------------------------------------------
    async def reset(self):
        Clock(self.dut.clk, CLOCK_NS, unit='ns').start()
        self.dut.rst_n.value = 0
        self.idle()
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def idle(self):
        self.dut.in_step.value = 0
        self.dut.in_valid.value = 0
        self.dut.in_key.value = 0
        self.dut.in_pos.value = 0
        self.dut.in_data.value = 0

    def drive(self, phase, bank, entries):
        valid = key = pos = data = 0
        for k, (v, kk, pp, dd) in enumerate(entries):
            valid |= v << k
            key |= kk << (k * self.key_w)
            pos |= pp << (k * self.pos_w)
            data |= dd << (k * self.data_w)
        self.dut.in_step.value = (1 << 4) | (phase << 1) | bank
        self.dut.in_valid.value = valid
        self.dut.in_key.value = key
        self.dut.in_pos.value = pos
        self.dut.in_data.value = data

    def read_result(self):
        dut = self.dut
        slot_valid = read(dut.out_slot_valid)
        key = read(dut.out_key)
        pos = read(dut.out_pos)
        data = read(dut.out_data)
        slots = []
        for slot in range(TOP):
            slots.append(((slot_valid >> slot) & 1,
                          (key >> (slot * self.key_w)) & ((1 << self.key_w) - 1),
                          (pos >> (slot * self.pos_w)) & ((1 << self.pos_w) - 1),
                          (data >> (slot * self.data_w)) & ((1 << self.data_w) - 1)))
        return {'slots': slots, 'count': read(dut.out_count)}

    def check(self, what, expected, seen):
        self.checks += 1
        if expected != seen:
            message = f'{what}\n    expected: {expected}\n    seen:     {seen}'
            self.errors.append(message)
            self.dut._log.error(message)

    async def run(self, crossings, gaps):
        """Phase 0 of crossing n starts gaps[n] cycles after that of n - 1."""
        starts = []
        cycle = 0
        for n, gap in enumerate(gaps):
            cycle += gap
            starts.append(cycle)
        plan = {}
        for n, start in enumerate(starts):
            for phase in range(PHASES):
                plan[start + phase] = (n, phase)
        due = {start + PHASES - 1 + self.latency: n for n, start in enumerate(starts)}
        last_cycle = max(due) + 3
        held = None
        for cycle in range(last_cycle + 1):
            await FallingEdge(self.dut.clk)
            out_valid = read(self.dut.out_valid)
            result = self.read_result()
            if cycle in due:
                n = due[cycle]
                self.check(f'result valid of crossing {n}', 1, out_valid)
                self.check(f'result of crossing {n}',
                           expected_result(crossings[n].candidates()), result)
                self.results += 1
                held = result
            else:
                self.check(f'result valid in cycle {cycle}', 0, out_valid)
                if held is not None:
                    self.check(f'result held in cycle {cycle}', held, result)
            if cycle in plan:
                n, phase = plan[cycle]
                self.drive(phase, n & 1, crossings[n].phases[phase])
            else:
                self.idle()

    def finish(self, results):
        self.dut._log.info('%d checks, %d results, %d errors', self.checks, self.results,
                           len(self.errors))
        assert self.results == results, f'{self.results} results seen of {results}'
        assert not self.errors, '\n'.join(self.errors[:MAX_REPORTED])


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_directed(dut):
    bench = SortBench(dut)
    await bench.reset()
    key_max = (1 << bench.key_w) - 1
    crossings = []

    # none valid, with and without junk in the other fields
    crossings.append(bench.crossing(0.0, [0], garbage=True))
    crossings.append(bench.crossing(0.0, [0], garbage=False))

    # every input valid with one key, so the four lowest positions win
    crossings.append(bench.crossing(1.0, [7]))
    crossings.append(bench.crossing(1.0, [key_max]))

    # ties within one phase, the lowest position on the last input
    placed = {(3, k): (50, 40 - k, k & 1) for k in range(6)}
    crossings.append(bench.from_entries(placed))

    # ties across phases, the later phase holding the lower positions
    placed = {(0, 0): (90, 60, 1), (2, 1): (90, 50, 0), (5, 2): (90, 20, 1),
              (7, 3): (90, 10, 0), (7, 4): (90, 5, 1), (6, bench.inputs - 1): (89, 0, 1)}
    crossings.append(bench.from_entries(placed))

    # one to five candidates, one per phase and the last one largest
    for count in range(1, 6):
        placed = {(phase, phase % bench.inputs): (10 * phase + 1, 63 - phase, 1)
                  for phase in range(count)}
        crossings.append(bench.from_entries(placed))

    # keys at both ends, a valid key of zero beats an empty slot
    placed = {(1, 0): (0, 3, 0), (4, 2): (key_max, 9, 1), (4, 3): (0, 1, 1)}
    crossings.append(bench.from_entries(placed))

    # a later phase pushing every earlier candidate out
    placed = {(phase, 0): (phase + 1, 10 + phase, 0) for phase in range(PHASES)}
    placed.update({(7, k): (100, 20 + k, 1) for k in range(1, 5)})
    crossings.append(bench.from_entries(placed))

    # dense ties from a two-key set
    for _ in range(4):
        crossings.append(bench.crossing(0.6, [3, 4]))

    gaps = [CROSSING_CYCLES + 2] + [CROSSING_CYCLES] * (len(crossings) - 1)
    await bench.run(crossings, gaps)
    bench.finish(len(crossings))


@cocotb.test()
async def test_random(dut):
    bench = SortBench(dut)
    await bench.reset()
    key_max = (1 << bench.key_w) - 1
    crossings = []
    for _ in range(300):
        density = bench.rng.choice((0.0, 0.02, 0.1, 0.3, 0.7, 1.0))
        width = bench.rng.choice((2, 8, 64, key_max + 1))
        keys = [bench.rng.randrange(key_max + 1) for _ in range(width)]
        crossings.append(bench.crossing(density, keys))
    gaps = [CROSSING_CYCLES + 1]
    gaps += [bench.rng.choice((CROSSING_CYCLES, CROSSING_CYCLES, CROSSING_CYCLES + 3))
             for _ in range(len(crossings) - 1)]
    await bench.run(crossings, gaps)
    bench.finish(len(crossings))


@cocotb.test()
async def test_back_to_back(dut):
    bench = SortBench(dut)
    await bench.reset()
    crossings = [bench.crossing(bench.rng.choice((0.05, 0.5, 1.0)), list(range(20)))
                 for _ in range(40)]
    await bench.run(crossings, [CROSSING_CYCLES] * len(crossings))
    bench.finish(len(crossings))
