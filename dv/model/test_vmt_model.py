# =============================================================================
# test_vmt_model.py
# Self-consistency tests of the reference model
# =============================================================================

import os
import random
import sys

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, '..', 'tb'))

import vmt_algo  # noqa: E402
import vmt_geometry  # noqa: E402
from vmt_links import (FrontEnd, LaneDriver, Responder, LEAD_LANE, LAG_LANE,  # noqa: E402
                       outer_phases, hold_skew)
from vmt_model import (VmtModel, unpack_decision, RESYNC, SYNC, TIMEOUT, MISSING, LATE,  # noqa: E402
                       MISMATCH, OVERFLOW, REG, COUNTER_NAMES)
from vmt_traffic import Traffic  # noqa: E402


# =============================================================================
# Harness
# =============================================================================

class Bench:
    """Drives the model with an ideal datapath that issues every expected request."""

    def __init__(self, seed=1, restart_id=0, plan=None, skew=140, jitter=2, round_trip=24,
                 request_delay=20, geometry=None, phases=None):
        self.geom = geometry or vmt_geometry.fixed()
        self.traffic = Traffic(self.geom, seed, plan)
        self.front_end = FrontEnd(0, restart_id)
        self.lanes = LaneDriver(self.traffic, self.front_end, seed, base=0, skew=skew,
                                jitter=jitter, phases=phases)
        self.responder = Responder(self.traffic, self.lanes, seed, round_trip=round_trip,
                                   spread=4)
        self.model = VmtModel(self.geom)
        self.cycle = 0
        self.words = []
        self.request_delay = request_delay
        self.issue = [[] for _ in range(8)]
        self.seen = 0
        self.marker_cycles = []
        self.apb_queue = []
        self.suppress_requests = set()

    def write(self, name, value):
        self.apb_queue.append((REG[name] if isinstance(name, str) else name, value))

    def run(self, cycles):
        for _ in range(cycles):
            self.step()

    def run_until(self, predicate, limit=100000):
        for _ in range(limit):
            if predicate():
                return
            self.step()
        raise AssertionError('condition never met')

    def step(self):
        self.cycle += 1
        cycle = self.cycle
        model = self.model
        for lane, word in self.lanes.words(cycle).items():
            model.lane_word(lane, word)
            if (word >> 17) & 1:
                self.marker_cycles.append((cycle, lane))
        self.responder.update_ring(cycle)
        valid, data = self.responder.drive(cycle)
        for lane in range(8):
            if (valid >> lane) & 1:
                model.reply_beat(lane, (data >> (32 * lane)) & 0xFFFFFFFF)
        taken = []
        for lane in range(8):
            queue = self.issue[lane]
            if queue and queue[0][0] <= cycle:
                _, word = queue.pop(0)
                model.request_taken(lane, word)
                taken.append((lane, word))
        if self.apb_queue:
            addr, value = self.apb_queue.pop(0)
            model.cycle = cycle
            err, _ = model.apb_access(True, addr, value)
            assert not err, 'unexpected PSLVERR at 0x%x' % addr
        for crossing in model.step(cycle):
            self.words.append((cycle, crossing))
        for lane, word in taken:
            self.responder.taken(lane, word, cycle)
        while self.seen < len(model.crossings):
            crossing = model.crossings[self.seen]
            self.seen += 1
            if crossing.ident in self.suppress_requests:
                continue
            for lane in range(8):
                entries = [e for e in model.req_expected[lane] if e[0] is crossing]
                start = crossing.t + self.request_delay
                if self.issue[lane]:
                    start = max(start, self.issue[lane][-1][0] + 1)
                for k, entry in enumerate(entries):
                    self.issue[lane].append((start + k, (crossing.ident << 9) | entry[1]))
        assert not model.errors, model.errors


def enable(bench, **bank):
    for name, value in bank.items():
        bench.write(name.upper(), value)
    bench.write('CTRL', 2)
    bench.run(10)
    bench.write('CTRL', 1)
    bench.run(4)


def fields(word):
    return unpack_decision(word)


# =============================================================================
# Alignment
# =============================================================================

def test_first_start_at_c_plus_five():
    bench = Bench(seed=3, restart_id=5)
    enable(bench, restart_id=5)
    bench.run_until(lambda: bench.model.pops)
    first_pop = bench.model.pops[0][0]
    markers = [c for c, lane in bench.marker_cycles if c > 20]
    by_lane = {}
    for c, lane in bench.marker_cycles:
        if c > 20 and lane not in by_lane:
            by_lane[lane] = c
    assert len(by_lane) == 56 and markers
    assert first_pop == max(by_lane.values()) + 5
    bench.run(3000)
    times = [c for c, _ in bench.words]
    ids = [fields(x.word)['id'] for _, x in bench.words]
    assert ids[0] == 5 and (fields(bench.words[0][1].word)['flags'] >> RESYNC) & 1
    assert all(b - a == 10 for a, b in zip(times, times[1:]))
    assert all((b - a) % 128 == 1 for a, b in zip(ids, ids[1:]))
    assert all(c == x.t + 200 for c, x in bench.words)
    assert not any(fields(x.word)['flags'] & ((1 << SYNC) | (1 << TIMEOUT)) for _, x in bench.words)


@pytest.mark.parametrize('fault,offset', [('flip0', 0), ('flip1', 0), ('drop', -1), ('drop', 0),
                                          ('drop', 1), ('dup', 0), ('extra', 3)])
def test_fault_reported_and_recovery_bound(fault, offset):
    bench = Bench(seed=11, restart_id=0, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(3000)
    marker_serial = 384
    serial = marker_serial + offset if fault != 'extra' else 350
    lane = 23
    bench.lanes.faults[(lane, serial)] = fault
    bench.run(10 * (serial + 400) - bench.cycle)
    ids = [(c, fields(x.word)) for c, x in bench.words]
    error_words = [f for _, f in ids if (f['flags'] >> SYNC) & 1]
    assert len(error_words) == 1
    assert error_words[0]['id'] == serial % 128 or fault in ('drop', 'dup', 'extra')
    index = next(i for i, (_, f) in enumerate(ids) if (f['flags'] >> SYNC) & 1)
    after = ids[index + 1]
    assert (after[1]['flags'] >> RESYNC) & 1 and after[1]['id'] == 0
    lost = (after[1]['id'] - error_words[0]['id'] - 1) % 128
    assert lost <= 128
    assert not any((f['flags'] >> SYNC) & 1 for _, f in ids[index + 1:])


def test_flag_error_in_own_word():
    bench = Bench(seed=12, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(4000)
    bench.lanes.faults[(40, 430)] = 'flip0'
    bench.run(5000)
    sync_words = [fields(x.word) for _, x in bench.words if (x.word >> 24) & 1]
    assert [f['id'] for f in sync_words] == [430 % 128]


def test_false_marker_in_reading_four_before_real():
    bench = Bench(seed=13, restart_id=0, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(3000)
    bench.lanes.faults[(7, 512 - 4)] = 'flip1'
    bench.run(10 * 1000 - bench.cycle)
    words = [fields(x.word) for _, x in bench.words]
    errors = [k for k, f in enumerate(words) if (f['flags'] >> SYNC) & 1]
    assert len(errors) == 1 and words[errors[0]]['id'] == 124
    restart = errors[0] + 1
    assert words[restart]['id'] == 0 and (words[restart]['flags'] >> RESYNC) & 1


def test_false_marker_while_hunting_restarts_late_lane_early():
    """The spec as written: a late lane showing a false marker restarts with it."""
    phases = [random.Random(13 + lane).randint(0, 100) for lane in range(56)]
    phases[7] = 140
    bench = Bench(seed=13, restart_id=0, plan=lambda n: {'empty': True}, phases=phases)
    enable(bench)
    bench.run(3000)
    bench.lanes.faults[(30, 400)] = 'flip0'
    bench.lanes.faults[(7, 512 - 4)] = 'flip1'
    bench.run(10 * 1000 - bench.cycle)
    words = [fields(x.word) for _, x in bench.words]
    errors = [k for k, f in enumerate(words) if (f['flags'] >> SYNC) & 1]
    restart = next(k for k in range(errors[0] + 1, len(words)) if (words[k]['flags'] >> RESYNC) & 1)
    assert words[restart]['id'] == 0
    assert words[errors[1]]['id'] == 4 and errors[1] == restart + 4


def test_jitter_never_causes_sync():
    bench = Bench(seed=14, skew=146, jitter=2)
    enable(bench)
    bench.run(20000)
    assert bench.words
    assert not any((x.word >> 24) & 1 for _, x in bench.words)


# =============================================================================
# Full lane skew
# =============================================================================

def full_skew_bench(seed, at_markers=True):
    bench = Bench(seed=seed, plan=lambda n: {'empty': True}, phases=outer_phases(seed, 150),
                  jitter=2)
    hold_skew(bench.lanes, at_markers=at_markers)
    return bench


def fault_loss(bench):
    """Crossings without a word from the first SYNC word to the last restart, or None."""
    words = [x for _, x in bench.words]
    sync = [k for k, x in enumerate(words) if (x.word >> 24) & 1]
    if not sync:
        return None
    restart = [k for k in range(sync[-1] + 1, len(words)) if (words[k].word >> 31) & 1]
    if not restart:
        return None
    first, last = words[sync[0]], words[restart[0]]
    return round((last.t - first.t) / 10) - (restart[0] - sync[0])


@pytest.mark.parametrize('at_markers', [False, True])
def test_full_skew_first_start_and_no_sync(at_markers):
    bench = full_skew_bench(31, at_markers)
    enable(bench)
    bench.run_until(lambda: bench.model.pops)

    # the first marker crossing wholly taken after ENABLE completes the set
    first_pop = bench.model.pops[0][0]
    serial = 128
    arrivals = [c for c, _ in bench.marker_cycles if 10 * serial - 10 < c < 10 * serial + 200]
    assert len(arrivals) == 56
    assert first_pop == max(arrivals) + 5 and max(arrivals) - min(arrivals) == 150

    bench.run(20000)
    assert len(bench.words) > 1900
    assert not any((x.word >> 24) & 1 for _, x in bench.words)


# Section 4.3 admits up to 143 lost crossings for a duplicate on a lane that
# holds 16 words at a pop, against the target of 128.
OVERFLOW_ADMITTED = {('dup', LEAD_LANE, -1, False): 'the overflow loses marker R',
                     ('dup', LEAD_LANE, 0, False): 'restart at R leaves the lane misaligned',
                     ('dup', LEAD_LANE, 1, False): 'restart at R leaves the lane misaligned',
                     ('dup', LEAD_LANE, 0, True): 'restart at R leaves the lane misaligned'}


def full_skew_cases():
    for kind in ('flip0', 'flip1', 'drop', 'dup'):
        for lane in (LEAD_LANE, LAG_LANE):
            for offset in (-1, 0, 1, 14):
                for at_markers in (False, True):
                    reason = OVERFLOW_ADMITTED.get((kind, lane, offset, at_markers))
                    marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
                    yield pytest.param(kind, lane, offset, at_markers, marks=marks)


@pytest.mark.parametrize('kind,lane,offset,at_markers', list(full_skew_cases()))
def test_full_skew_fault_loss(kind, lane, offset, at_markers):
    bench = full_skew_bench(32, at_markers)
    enable(bench)
    bench.run(3000)
    serial = 384 + offset
    bench.lanes.faults[(lane, serial)] = kind
    bench.run(10 * (384 + 320) - bench.cycle)
    lost = fault_loss(bench)
    assert lost is not None and lost <= 128
    if kind in ('flip0', 'flip1'):
        first = next(x for _, x in bench.words if (x.word >> 24) & 1)
        assert first.ident == serial % 128


# =============================================================================
# Release order and commit
# =============================================================================

@pytest.mark.parametrize('before,after,discarded', [(200, 195, 0), (200, 190, 1), (200, 185, 1),
                                                     (200, 180, 2), (511, 64, 44)])
def test_latency_decrease_discards(before, after, discarded):
    bench = Bench(seed=21, plan=lambda n: {'empty': True})
    enable(bench, latency=before)
    bench.run(3000)
    bench.write('LATENCY', after)
    bench.write('CTRL', 3)
    bench.run(3000)
    assert bench.model.counters['discarded'] == discarded
    assert bench.model.counters['lost'] == discarded
    ids = [fields(x.word) for _, x in bench.words]
    times = [c for c, _ in bench.words]
    assert all(b > a for a, b in zip(times, times[1:]))
    gaps = [k for k in range(1, len(ids)) if (ids[k]['id'] - ids[k - 1]['id']) % 128 != 1]
    if discarded:
        assert len(gaps) == 1 and (ids[gaps[0]]['flags'] >> RESYNC) & 1
        assert (ids[gaps[0]]['id'] - ids[gaps[0] - 1]['id'] - 1) % 128 == discarded
    else:
        assert not gaps


def test_commit_applies_to_first_pop_after_two_cycles():
    bench = Bench(seed=22, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(3000)
    pop = bench.model.next_pop
    bench.run(pop - 2 - bench.cycle - 1)
    bench.write('PT_THRESHOLD', 9)
    bench.run(0)
    bench.apb_queue.append((REG['CTRL'], 3))
    bench.step()
    access = bench.cycle
    bench.run(30)
    tagged = [x for x in bench.model.crossings if x.t > access - 5]
    assert tagged[0].t >= access + 2
    first_new = next(x for x in tagged if x.cfg.threshold == 9)
    assert first_new.t >= access + 2
    assert all(x.cfg.threshold != 9 for x in tagged if x.t < first_new.t)



def test_commit_waits_out_the_restart_wait():
    bench = Bench(seed=24, plan=lambda n: {'empty': True})
    model = bench.model
    enable(bench)
    bench.run_until(lambda: model.state == 'wait')
    restart = model.restart_pop
    old = model.active

    # COMMIT in the first cycle of the wait applies to the pop after the restart pop
    bench.write('CTRL', 3)
    run_to(bench, restart)
    assert model.crossings[-1].t == restart and model.crossings[-1].bank == old
    assert model.commit_at == restart - 3
    run_to(bench, restart + 10)
    assert model.crossings[-1].bank == 1 - old and model.commit_at is None


# =============================================================================
# Commit and pT swap at an injected start
# =============================================================================

def inject_bench(**bank):
    """Idle with OPMODE inject in the active bank and ENABLE clear."""
    bench = Bench(seed=23, plan=lambda n: {'empty': True})
    bench.write('MODE', 0x20)
    for name, value in bank.items():
        bench.write(name.upper(), value)
    bench.write('CTRL', 2)
    bench.run(10)
    return bench


def access(bench, addr, value):
    """Write set up in the current cycle and taken in the next; returns PSLVERR."""
    model = bench.model
    model.cycle = bench.cycle + 1
    refused, _ = model.apb_access(True, REG[addr] if isinstance(addr, str) else addr, value)
    bench.step()
    return refused


def test_commit_applies_in_injection_entry_cycle():
    bench = inject_bench(restart_id=5)
    model = bench.model
    assert model.cfg.opmode == 2 and model.cfg.restart_id == 5
    bench.write('RESTART_ID', 40)
    bench.write('PT_THRESHOLD', 9)
    bench.run(4)

    # ENABLE and COMMIT in access cycle a, entry in a + 1 with reading still stopped
    assert not access(bench, 'CTRL', 3)
    enabled = bench.cycle
    bench.step()
    assert model.state == 'inject' and model.counter == 4
    assert model.commit_at is None and model.cfg.restart_id == 40
    assert model.next_pop == enabled + 11

    # no commit is pending in the wait, so a shadow write is taken
    assert not access(bench, 'PT_THRESHOLD', 3)
    run_to(bench, enabled + 12)
    first = model.crossings[0]
    assert (first.t, first.ident, first.injected) == (enabled + 11, 5, True)
    assert first.cfg.threshold == 9 and first.cfg.restart_id == 40


@pytest.mark.parametrize('offset', [-1, -7])
def test_lut_swap_pending_at_first_injected_pop(offset):
    bench = inject_bench()
    model = bench.model
    old = model.lut_active
    assert not access(bench, 'CTRL', 1)
    pop = bench.cycle + 11
    run_to(bench, pop + offset - 1)
    assert not access(bench, 'CTRL', 5)
    if offset < -2:
        run_to(bench, pop - 5)
        assert access(bench, 'PT_BASE', 0)
    run_to(bench, pop + 1)
    first = model.crossings[0]
    assert first.t == pop

    # a swap written in the access cycle before the pop waits for the next pop
    if offset == -1:
        assert first.lut_bank == old and model.lut_swap_at is not None
        assert access(bench, 'PT_BASE', 0)
        run_to(bench, pop + 11)
        assert model.crossings[1].lut_bank == 1 - old and model.lut_swap_at is None
    else:
        assert first.lut_bank == 1 - old and model.lut_swap_at is None
        assert not access(bench, 'PT_BASE', 0)


# =============================================================================
# Lost crossings and recoveries
# =============================================================================

def error_and_restart(bench):
    pops = bench.model.pops
    index = next(k for k, pop in enumerate(pops) if pop[2])
    return pops[index][0], pops[index + 1][0]


@pytest.mark.parametrize('fault,offset', [('flip0', -1), ('drop', -40), ('dup', 30)])
def test_lost_counts_every_ten_cycles_to_restart(fault, offset):
    bench = Bench(seed=51, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(3000)
    bench.lanes.faults[(29, 512 + offset)] = fault
    bench.run(10 * (512 + 300) - bench.cycle)
    error_pop, restart_pop = error_and_restart(bench)
    counters = bench.model.counters
    assert counters['recovery'] == 1 and counters['discarded'] == 0
    assert counters['lost'] == len(range(error_pop + 10, restart_pop, 10))
    if offset == -1:
        assert restart_pop - error_pop < 20
    else:
        assert counters['lost'] > 20


def test_lost_counts_discards_and_error_in_gap():
    bench = Bench(seed=52, plan=lambda n: {'empty': True})
    enable(bench, latency=511)
    bench.run(3000)
    serial = bench.lanes.next_serial
    bench.lanes.faults[(44, serial)] = 'flip0'
    bench.write('LATENCY', 64)
    bench.write('CTRL', 3)
    bench.run(10 * (serial + 300) - bench.cycle)
    error_pop, restart_pop = error_and_restart(bench)
    counters = bench.model.counters
    ticks = len(range(error_pop + 10, restart_pop, 10))
    assert counters['recovery'] == 1 and 0 < counters['discarded'] < 44
    assert counters['lost'] == counters['discarded'] + ticks
    assert not any((x.word >> 24) & 1 for _, x in bench.words)


# =============================================================================
# Spy freeze
# =============================================================================

@pytest.mark.parametrize('mask', [0, 0x7E, 1])
def test_freeze_mask_stops_recording(mask):
    bench = Bench(seed=53, plan=lambda n: {'muons': (0, 2), 'noise': 0.01})
    enable(bench, mode=0x10, latency=205)
    bench.write('FREEZE_MASK', mask)
    bench.run(3000)
    bench.lanes.faults[(20, 511)] = 'flip0'
    bench.run(10 * 700 - bench.cycle)
    model = bench.model
    error = next(x for x in model.crossings if x.sync)
    if not mask & 1:
        assert not model.freeze and model.spy_in_rows[0].t > error.release
        return
    assert model.freeze and model.frozen_at == error.release
    popped = [x for x in model.crossings if x.t > error.t]
    recorded = [x for x in popped if x.spy]
    assert recorded and all(x.t <= error.release for x in recorded)
    assert all(x.t > error.release for x in popped if not x.spy)
    assert all(model.spy_out[x.ident] is x for x in recorded)


def test_freeze_mask_outside_spy_sets_freeze():
    bench = Bench(seed=54, plan=lambda n: {'empty': True})
    enable(bench)
    bench.write('FREEZE_MASK', 1)
    bench.run(3000)
    bench.lanes.faults[(20, 400)] = 'flip0'
    bench.run(10 * 700 - bench.cycle)
    assert bench.model.freeze and not bench.model.spy_in_rows


# =============================================================================
# Spy commands
# =============================================================================

SPY_OUTPUT = 1 << 8


def spy_command_refused(bench, data, setup):
    """PSLVERR predicted for a command write whose setup cycle has been stepped."""
    model = bench.model
    model.cycle = bench.cycle + 1
    return model.apb_access(True, REG['SPY_CMD'], data, setup)[0]


def run_to(bench, cycle):
    bench.run(cycle - bench.cycle)


def spy_bench(seed, **bank):
    bench = Bench(seed=seed, plan=lambda n: {'muons': (0, 2), 'noise': 0.01})
    enable(bench, **bank)
    bench.run(3000)
    return bench


def last_recorded_pop(model):
    return max(x.t for x in model.spy_in_rows.values())


@pytest.mark.parametrize('freeze_at,command_at,data,offset,refused', [
    (-1,   0, 0,          10, False),
    (0,    1, 0,          1,  True),
    (3,    4, 0,          4,  True),
    (4,    5, 0,          5,  False),
    (0,    4, 0,          4,  True),
    (0,    5, 0,          5,  False),
    (None, 0, 0,          0,  True),
    (4,    5, SPY_OUTPUT, 5,  True),
])
def test_spy_command_after_freeze(freeze_at, command_at, data, offset, refused):
    bench = spy_bench(61, mode=0x10)
    pop = bench.model.next_pop + 10
    if freeze_at is not None:
        run_to(bench, pop + freeze_at - 1)
        bench.write('CTRL', 9)
    run_to(bench, pop + command_at)
    result = spy_command_refused(bench, data, pop + command_at)
    bench.write('CTRL', 9)
    bench.run(12)
    assert pop + command_at - last_recorded_pop(bench.model) == offset
    assert result is refused


def test_spy_output_ram_until_last_recorded_word():
    bench = spy_bench(62, mode=0x10)
    bench.write('CTRL', 9)
    bench.run(30)
    last = last_recorded_pop(bench.model)
    assert bench.model.pops[-1][0] > last
    assert spy_command_refused(bench, 0, bench.cycle) is False
    release = last + 200
    run_to(bench, release)
    assert spy_command_refused(bench, SPY_OUTPUT, release) is True
    bench.step()
    assert spy_command_refused(bench, SPY_OUTPUT, release + 1) is False


@pytest.mark.parametrize('opmode,input_refused,output_refused', [(0, False, False),
                                                                 (1, True, True),
                                                                 (2, True, True)])
def test_spy_command_by_opmode(opmode, input_refused, output_refused):
    bench = spy_bench(63, mode=opmode << 4)
    setups = range(bench.cycle - 20, bench.cycle + 1)
    assert all(spy_command_refused(bench, 5, s) is input_refused for s in setups)
    assert all(spy_command_refused(bench, SPY_OUTPUT | 5, s) is output_refused for s in setups)


# =============================================================================
# Replies
# =============================================================================

def single_muon_plan(serials):
    def plan(n):
        if n in serials:
            return {'muons': (1, 1), 'noise': 0.0}
        return {'empty': True}
    return plan


@pytest.mark.parametrize('where', [-1, 0, 1])
def test_reply_around_deadline(where):
    target = set(range(300, 1000, 7))
    bench = Bench(seed=31, plan=single_muon_plan(target))
    enable(bench)
    bench.run(2500)
    chosen = {}

    def fault(lane, ident, sector, cycle):
        crossing = bench.model.crossing_of(ident)
        if lane == 5 and crossing is not None and crossing.n and not chosen:
            chosen['x'] = crossing
            return ('at', crossing.deadline + where)
        return None
    bench.responder.fault = fault
    bench.run(3000)
    crossing = chosen['x']
    f = fields(crossing.word)
    assert (f['flags'] >> TIMEOUT) & 1 and f['pt1'] == 0
    assert bool((f['flags'] >> MISSING) & 1) == (where >= 0)
    later = [x for _, x in bench.words if x.t > crossing.t]
    late_words = [x for x in later if (x.word >> (24 + LATE)) & 1]
    if where >= 0:
        assert late_words and late_words[0] is later[0]
    else:
        assert not late_words


def test_duplicate_and_wrong_sector_replies_mismatch():
    target = set(range(300, 1000, 5))
    bench = Bench(seed=32, plan=single_muon_plan(target))
    enable(bench)
    bench.run(2500)
    marked = {}

    def fault(lane, ident, sector, cycle):
        crossing = bench.model.crossing_of(ident)
        if lane == 6 and 'dup' not in marked:
            marked['dup'] = crossing
            return 'dup'
        if lane == 7 and 'sector' not in marked and crossing is not marked.get('dup'):
            marked['sector'] = crossing
            return ('sector', sector ^ 0x40)
        return None
    bench.responder.fault = fault
    bench.run(3000)
    dup = marked['dup']
    assert (dup.word >> (24 + MISMATCH)) & 1 and not (dup.word >> (24 + TIMEOUT)) & 1
    wrong = marked['sector']
    assert (wrong.word >> (24 + MISMATCH)) & 1 and (wrong.word >> (24 + MISSING)) & 1


def test_request_order_checker_fails_on_wrong_request():
    model = VmtModel(vmt_geometry.fixed())
    model.request_taken(5, (3 << 9) | 17)
    model.step(1)
    assert model.errors


# =============================================================================
# Identification and capacity
# =============================================================================

def test_cap_and_cap_plus_one():
    geom = vmt_geometry.fixed()

    def plan(n):
        return {'worst': 4 if n % 2 else 5}
    bench = Bench(seed=41, plan=plan, geometry=geom)
    enable(bench, cap=4)
    bench.run(4000)
    counts = {}
    for _, x in bench.words:
        counts.setdefault(x.count, set()).add(bool((x.word >> (24 + OVERFLOW)) & 1))
    assert counts.get(5) == {True} and counts.get(4) == {False}


def test_worst_case_pairs_complete_in_model():
    def plan(n):
        phase = n % 20
        return {'worst': 12} if phase in (0, 1) else {'empty': True}
    bench = Bench(seed=42, plan=plan)
    enable(bench, latency=200)
    bench.run(8000)
    full = [x for _, x in bench.words if x.n == 12]
    assert full and all(not (x.word >> 24) & ((1 << TIMEOUT) | (1 << MISSING)) for x in full)


def test_identify_matches_algo_on_lanes():
    def plan(n):
        return {'muons': (0, 4), 'noise': 0.02}
    bench = Bench(seed=43, plan=plan)
    enable(bench)
    bench.run(6000)
    checked = 0
    for _, crossing in bench.words:
        serial = next(s for s in range(2000) if bench.front_end.fe_id(s) == crossing.ident
                      and abs(10 * s - crossing.t) < 400)
        assert crossing.hits == bench.traffic.event(serial).hits896()
        cands, count, _ = vmt_algo.identify(crossing.hits, bench.geom, 0, 12)
        assert count == crossing.count
        checked += 1
    assert checked > 100


# =============================================================================
# Error register, interrupt, counters and lane status
# =============================================================================

def read(bench, name):
    """Prediction for a read set up in the cycle after the last one run."""
    model = bench.model
    model.cycle = bench.cycle + 2
    err, value = model.apb_access(False, REG[name] if isinstance(name, str) else name, 0,
                                  setup=bench.cycle + 1)
    assert not err
    return value


def counter(name):
    return REG['CNT_BASE'] + 4 * COUNTER_NAMES.index(name)


def test_error_register_and_counters_follow_words():
    bench = Bench(seed=61, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(4000)
    bench.lanes.faults[(12, 450)] = 'flip0'
    bench.run(10 * 640 - bench.cycle)
    flags = 0
    counts = [0] * 8
    for _, crossing in bench.words:
        word_flags = (crossing.word >> 24) & 0xFF
        flags |= word_flags
        for bit in range(8):
            counts[bit] += (word_flags >> bit) & 1
    assert flags == (1 << SYNC) | (1 << RESYNC)
    assert read(bench, 'ERR') == frozenset({flags})
    assert read(bench, counter('words')) == frozenset({len(bench.words)})
    for bit in range(8):
        assert read(bench, counter('flag%d' % bit)) == frozenset({counts[bit]})
    model = bench.model
    assert read(bench, counter('recovery')) == frozenset({1})
    assert read(bench, counter('lost')) == frozenset({model.counters['lost']})
    assert model.counters['lost'] > 0


def test_error_clear_and_irq_levels():
    bench = Bench(seed=62, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(3000)
    model = bench.model
    assert model.err == 1 << RESYNC and model.irq_choices(bench.cycle + 1) == {0}
    bench.write('IRQ_EN', 1 << RESYNC)
    bench.run(5)
    assert model.irq_choices(bench.cycle + 1) == {1}
    bench.write('IRQ_EN', 0xFF & ~(1 << RESYNC))
    bench.run(1)
    assert model.irq_choices(bench.cycle + 1) == {0, 1}
    bench.run(4)
    assert model.irq_choices(bench.cycle + 1) == {0}
    bench.write('IRQ_EN', 0xFF)
    bench.write('ERR', 0)
    bench.run(5)
    assert model.irq_choices(bench.cycle + 1) == {1} and model.err == 1 << RESYNC
    bench.write('ERR', 1 << RESYNC)
    bench.run(5)
    assert model.irq_choices(bench.cycle + 1) == {0}
    assert read(bench, 'ERR') == frozenset({0})


def test_counter_clear_leaves_two_cycles_open():
    bench = Bench(seed=63, plan=lambda n: {'empty': True})
    enable(bench)
    bench.run(3000)
    model = bench.model
    words = len(bench.words)
    assert read(bench, counter('words')) == frozenset({words})

    # clear in the cycle a word leaves: that word may or may not be counted
    release = model.to_release[0].release
    bench.run(release - bench.cycle - 1)
    bench.write(counter('words'), 0x1234)
    bench.run(1)
    assert bench.words[-1][0] == release
    assert read(bench, counter('words')) == frozenset({0, 1})
    bench.run(95)
    assert read(bench, counter('words')) == frozenset({9, 10})

    # a clear five cycles after a word is exact
    release = model.to_release[0].release
    bench.run(release + 4 - bench.cycle)
    bench.write(counter('words'), 0)
    bench.run(1)
    assert bench.words[-1][0] == release
    assert read(bench, counter('words')) == frozenset({0})


def test_lane_status_idle_hunting_and_error():
    bench = Bench(seed=64, plan=lambda n: {'empty': True})
    model = bench.model
    bench.run(5)
    assert read(bench, 'NOT_READY0') == frozenset({0xFFFFFFFF})
    assert read(bench, 'NOT_READY1') == frozenset({0x00FFFFFF})
    assert read(bench, 'LANE_ERR0') == frozenset({0})
    bench.run(1500)

    # hunting lanes drop words until their marker, and all heads are markers at the wait
    enable(bench)
    bench.run(200)
    assert model.state == 'hunt' and read(bench, 'NOT_READY0') == frozenset({0xFFFFFFFF})
    bench.run_until(lambda: model.state == 'wait')
    bench.run(3)
    assert read(bench, 'NOT_READY0') == frozenset({0}) and read(bench, 'NOT_READY1') == frozenset({0})

    # flag errors on one lane of each half
    bench.run_until(lambda: model.state == 'read')
    bench.run(2000)
    serial = bench.lanes.next_serial + 40
    bench.lanes.faults[(7, serial)] = 'flip1'
    bench.lanes.faults[(50, serial)] = 'flip1'
    bench.run_until(lambda: model.counters['recovery'] == 1)
    bench.run(3)
    assert read(bench, 'LANE_ERR0') == frozenset({1 << 7})
    assert read(bench, 'LANE_ERR1') == frozenset({1 << 18})
    assert model.state == 'hunt' and 0 not in read(bench, 'NOT_READY0')
