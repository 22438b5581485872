# =============================================================================
# test_cal_model.py
# Scripted timing checks of the cycle-level model
# =============================================================================

import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cal_algo as algo  # noqa: E402
import cal_model as cm  # noqa: E402
from cal_algo import SYNC, INJECTED, LANE_OFF, RESYNC  # noqa: E402

RELEASE = 1
ENABLE_AT = 10
ALL = (1 << 36) - 1


# =============================================================================
# Harness
# =============================================================================

class Bench:
    def __init__(self, restart_id=0):
        self.model = cm.CalModel()
        self.model.reset(0)
        self.model.release(RELEASE)
        self.cycle = RELEASE - 1
        self.restart_id = restart_id
        self.words = defaultdict(list)
        self.beats = {}
        self.results = {}

    def word(self, lane, cycle, ident, towers=None, flag0=None, flag1=None):
        patch = towers or [(0, 0)] * 16
        flag0 = ident & 1 if flag0 is None else flag0
        flag1 = int(ident == self.restart_id) if flag1 is None else flag1
        self.words[cycle].append((lane, algo.lane_word(patch, flag0, flag1)))

    def stream(self, first_id, first_cycle, count, phases=None, skip=(), late=None,
               towers=None):
        """Crossing n of the front end on lane l in cycle first_cycle + 10 n + phase l."""
        phases = phases or [0] * 36
        late = late or {}
        for n in range(count):
            ident = (first_id + n) % 128
            for lane, phase in enumerate(phases):
                if (lane, n) in skip:
                    continue
                patch = towers(n, lane) if towers else None
                cycle = first_cycle + 10 * n + phase + late.get((lane, n), 0)
                self.word(lane, cycle, ident, patch)

    def tick(self, apb=None):
        self.cycle += 1
        cycle = self.cycle
        model = self.model
        for lane, word in self.words.pop(cycle, ()):
            model.lane_word(cycle, lane, word)
        result = None
        if apb is not None:
            result = model.apb_access(cycle, *apb)
        beat = model.step(cycle)
        if beat is not None:
            self.beats[cycle] = beat
        return result

    def run_to(self, cycle):
        while self.cycle < cycle:
            self.tick()

    def access(self, cycle, write, addr, data=0, strb=0xF):
        self.run_to(cycle - 1)
        return self.tick((write, addr, data, strb))

    def write(self, cycle, addr, data, strb=0xF):
        return self.access(cycle, True, addr, data, strb)

    def read(self, cycle, addr):
        return self.access(cycle, False, addr)

    def pops(self):
        return [(p['cycle'], p['ident']) for p in self.model.pops]


def started(restart_id=0, phases=None, count=40, first_id=None):
    """Enabled at cycle 10 with markers of RESTART_ID written at cycle 100 + phase."""
    bench = Bench(restart_id)
    if restart_id:
        bench.write(ENABLE_AT - 2, cm.RESTART_ID, restart_id)
        bench.write(ENABLE_AT - 1, cm.CTRL, cm.CTRL_COMMIT)
    bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)
    first = (restart_id - 8) % 128 if first_id is None else first_id
    bench.stream(first, 20, count, phases)
    return bench


# =============================================================================
# First start and reading
# =============================================================================

def test_first_start_restart_pop_and_frame():
    bench = started()
    bench.run_to(100)
    assert bench.model.pops == []
    assert bench.read(101, cm.NOT_READY0)[1] == 0
    bench.run_to(140)

    # markers taken in 100, all heads markers in 101, pop in 105
    assert bench.pops() == [(105, 0), (115, 1), (125, 2), (135, 3)]
    first = bench.model.pops[0]
    assert first['resync'] and not first['sync'] and first['restart']
    assert not bench.model.pops[1]['resync']
    bench.run_to(320)
    assert sorted(bench.beats) == list(range(305, 311)) + list(range(315, 321))
    assert bench.beats[305][0] and not any(bench.beats[c][0] for c in range(306, 311))
    header = bench.beats[305][1]
    assert header == 0 | (1 << RESYNC) << 8
    assert bench.beats[315][1] == 1
    assert bench.model.errors == []


def test_first_start_waits_for_slowest_marker():
    phases = list(range(36))
    bench = started(phases=phases)
    bench.run_to(160)
    assert bench.pops()[0] == (140, 0)
    bench.run_to(141)
    assert bench.model.stats['hunt_drops'] > 0


def test_first_start_drops_words_before_markers():
    bench = started()
    bench.run_to(95)
    assert all(not fifo for fifo in bench.model.fifos)
    assert bench.read(96, cm.NOT_READY1)[1] == 0xF
    assert bench.read(97, cm.STATUS)[1] & 0x13 == 0x02


def test_restart_id_and_flags_checked_per_pop():
    bench = started(restart_id=37)
    bench.run_to(150)
    assert bench.pops()[:3] == [(105, 37), (115, 38), (125, 39)]
    assert not any(p['sync'] for p in bench.model.pops)


def test_lane_off_and_disabled_lane():
    bench = Bench()
    bench.write(5, cm.LANE_EN0, ALL & ~(1 << 7) & cm.WORD_MASK)
    assert bench.read(6, cm.LANE_EN0)[1] == 0xFFFFFF7F
    bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)
    bench.stream(120, 20, 12, skip={(7, n) for n in range(12)})
    bench.run_to(320)
    assert bench.pops()[0] == (105, 0)
    assert not bench.model.pops[0]['sync']
    assert (bench.beats[305][1] >> 8) & 0xFF == 1 << LANE_OFF | 1 << RESYNC
    assert bench.read(321, cm.NOT_READY0)[1] & (1 << 7) == 0


# =============================================================================
# Sync errors and recovery
# =============================================================================

def test_flag_error_gives_sync_frame_and_recovery():
    # lane 3 carries a wrong flag0 with crossing 5, which pops at 155
    bench = started(count=150)
    bench.run_to(140)
    bench.words[150] = [(lane, word) if lane != 3 else (lane, word ^ 1 << 256)
                        for lane, word in bench.words[150]]
    bench.run_to(170)
    pop = bench.model.pops[5]
    assert (pop['cycle'], pop['ident'], pop['sync']) == (155, 5, True)
    assert pop['error_lanes'] == 1 << 3
    assert bench.read(171, cm.LANE_ERR0)[1] == 1 << 3
    assert bench.read(172, cm.STATUS)[1] & 3 == 2
    assert bench.read(160, cm.CNT_RECOVERY)[1] == 1
    bench.run_to(400)
    assert bench.beats[355] == (True, algo.sync_frame(5, 0, 0)[0])
    assert all(bench.beats[c][1] == 0 for c in range(356, 361))

    # the next markers come with crossing 128, taken in 1380
    bench.run_to(1400)
    assert bench.pops()[6] == (1385, 0)
    assert bench.model.pops[6]['resync']
    assert bench.model.stats['recoveries'] == 1


def test_recovery_counter_one_cycle_late():
    bench = started(count=20)
    bench.words[150] = [(lane, word ^ 1 << 256) for lane, word in bench.words[150]]
    bench.run_to(155)
    assert bench.model.pops[-1]['sync']
    assert bench.read(156, cm.CNT_RECOVERY)[1] == 0
    assert bench.read(157, cm.CNT_RECOVERY)[1] == 1


def test_error_pop_keeps_marker_and_restarts_ten_after():
    # lane 3 writes marker crossing 128 five cycles late, so it is empty at pop 1385
    bench = Bench()
    bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)
    bench.stream(120, 20, 140, late={(3, 136): 5})
    bench.run_to(1400)
    error = [p for p in bench.model.pops if p['sync']]
    assert [(p['cycle'], p['ident'], p['error_lanes']) for p in error] == [(1385, 0, 1 << 3)]

    # every head is a marker from 1386, so c + 4 = 1390 waits for 1395
    restart = bench.model.pops[bench.model.pops.index(error[0]) + 1]
    assert (restart['cycle'], restart['ident'], restart['restart']) == (1395, 0, True)
    assert bench.pops()[-1][0] == 1395
    bench.run_to(1420)
    assert bench.pops()[-3:] == [(1395, 0), (1405, 1), (1415, 2)]
    assert not any(p['sync'] for p in bench.model.pops[-3:])


def test_error_pop_before_restart_id_keeps_flag1_heads():
    # lane 0 runs 25 cycles ahead and loses its word of crossing 127
    phases = [-25] + [0] * 35
    bench = Bench()
    bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)
    bench.stream(120, 40, 140, phases=phases, skip={(0, 135)})
    bench.run_to(1420)
    pops = bench.model.pops
    error = [p for p in pops if p['sync']]
    assert [(p['cycle'], p['ident'], p['error_lanes']) for p in error] == [(1395, 127, 1)]

    # lane 0 kept the marker, the others get theirs in 1400
    after = pops[pops.index(error[0]) + 1]
    assert (after['cycle'], after['ident'], after['sync']) == (1405, 0, False)


def test_failed_restart_pop_pops_every_lane_and_hunts():
    # lane 0 runs 70 cycles ahead of lane 35 and holds 8 words at every pop
    restart_id = 45
    phases = [2 * lane - 70 for lane in range(35)] + [0]
    bench = started(restart_id=restart_id, phases=phases, count=300)

    # lane 35 sends crossing 135 (id 44) again in 1371, so pop 1385 of id 45 fails
    bench.word(35, 1371, restart_id - 1)
    bench.run_to(1374)
    assert len(bench.model.fifos[0]) == 8
    bench.run_to(1394)
    error = [p for p in bench.model.pops if p['sync']]
    assert [(p['cycle'], p['ident'], p['error_lanes']) for p in error] == [(1385, 45, 1 << 35)]

    # markers are kept, and lanes 0 to 2 overflow in 1390 to 1394 while waiting for 1395
    assert all(cm.is_marker(fifo[0], restart_id) for fifo in bench.model.fifos)
    assert bench.model.restart_pop == 1395
    bench.run_to(1395)
    restart = bench.model.pops[-1]
    assert (restart['cycle'], restart['restart'], restart['sync']) == (1395, True, True)
    assert restart['error_lanes'] == 0b111

    # the failed restart pop takes every marker, and hunting waits for crossing 264
    assert not any(fifo and cm.is_marker(fifo[0], restart_id) for fifo in bench.model.fifos)
    bench.run_to(2700)
    pops = bench.model.pops
    later = pops[pops.index(restart) + 1:]
    assert [(p['cycle'], p['ident'], p['sync'], p['resync']) for p in later[:4]] == [
        (2665, 45, False, True), (2675, 46, False, False), (2685, 47, False, False),
        (2695, 48, False, False)]
    assert bench.model.stats['recoveries'] == 2
    assert bench.model.errors == []


def test_overflow_marks_next_pop():
    bench = started(count=30)
    bench.run_to(150)

    # nine extra words on lane 9 between pops 155 and 165
    for cycle in range(156, 165):
        bench.word(9, cycle, 6)
    bench.run_to(170)
    pop = [p for p in bench.model.pops if p['cycle'] == 165][0]
    assert pop['sync'] and pop['error_lanes'] == 1 << 9
    assert bench.model.stats['overflows'] >= 1


def test_overflow_before_marker_given_up_spares_restart():
    # lane 0 runs 75 cycles ahead, past the skew limit, and holds 8 words at every pop
    bench = started(phases=[-75] + [0] * 35, count=300)

    # lane 35 loses its marker of crossing 136, so pop 1385 of id 0 finds it empty
    bench.words[1380] = [(lane, word) for lane, word in bench.words[1380] if lane != 35]
    bench.run_to(1384)
    assert len(bench.model.fifos[0]) == 8
    assert bench.model.stats['overflows'] == 0
    bench.run_to(1385)
    error = [p for p in bench.model.pops if p['sync']]
    assert [(p['cycle'], p['ident'], p['error_lanes']) for p in error] == [(1385, 0, 1 << 35)]

    # lane 0 keeps its marker and loses the word of 1385
    assert cm.is_marker(bench.model.fifos[0][0], 0) and len(bench.model.fifos[0]) == 8
    assert bench.model.stats['overflows'] == 1

    # lane 35 has no marker, so lane 0 gives its marker up for the word of 1395
    bench.run_to(1394)
    assert bench.model.stats['markers_given_up'] == 0
    bench.run_to(1395)
    assert bench.model.stats['markers_given_up'] == 1
    assert not cm.is_marker(bench.model.fifos[0][0], 0)

    # markers of crossing 264 in 2585 on lane 0 and 2660 elsewhere, restart pop in 2665
    bench.run_to(2690)
    pops = bench.model.pops
    later = pops[pops.index(error[0]) + 1:]
    assert [(p['cycle'], p['ident'], p['sync'], p['resync']) for p in later] == [
        (2665, 0, False, True), (2675, 1, False, False), (2685, 2, False, False)]
    assert later[0]['restart'] and later[0]['error_lanes'] == 0
    assert bench.model.stats['overflows'] == 1
    assert bench.model.stats['recoveries'] == 1
    assert bench.model.errors == []


def test_empty_lane_at_pop():
    bench = started(count=30, phases=[0] * 35 + [4])
    bench.run_to(110)
    assert bench.model.pops[0]['cycle'] == 109

    # lane 35 loses its word of crossing 13, taken in 154
    bench.words[154] = [(lane, word) for lane, word in bench.words[154] if lane != 35]
    bench.run_to(170)
    pop = [p for p in bench.model.pops if p['cycle'] == 159][0]
    assert pop['sync'] and pop['error_lanes'] == 1 << 35
    assert bench.read(171, cm.LANE_ERR1)[1] == 1 << 3


# =============================================================================
# Release rule
# =============================================================================

def latency_change(old, new):
    bench = started(count=200)
    if old != 200:
        bench.write(11, cm.LATENCY, old)
        bench.write(12, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    bench.run_to(300)
    bench.write(301, cm.LATENCY, new)
    bench.write(302, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    bench.run_to(1500)
    return bench


def test_latency_decrease_discards():
    bench = latency_change(200, 195)
    pops = bench.model.pops

    # bank 1 takes over at pop 305, whose release 500 is under 300 + 200 + 6
    changed = [p for p in pops if p['bank'] == 1]
    assert changed[0]['cycle'] == 305
    assert [p['kept'] for p in changed[:3]] == [False, True, True]
    assert changed[1]['resync'] and not changed[2]['resync']
    assert bench.model.stats['discarded'] == 1
    releases = [f['release'] for f in bench.model.frames]
    assert 495 in releases and 510 in releases and 500 not in releases
    assert bench.read(1501, cm.CNT_DISCARD)[1] == 1


def test_latency_decrease_discards_at_most_45():
    bench = latency_change(511, 64)
    assert bench.model.stats['discarded'] == 45
    releases = [f['release'] for f in bench.model.frames]
    assert all(b - a >= 6 for a, b in zip(releases, releases[1:]))


def test_latency_increase_discards_nothing():
    bench = latency_change(200, 201)
    assert bench.model.stats['discarded'] == 0
    releases = [f['release'] for f in bench.model.frames]
    assert 506 in releases and 505 not in releases


# =============================================================================
# Commit
# =============================================================================

def test_commit_applies_to_pop_at_a_plus_2():
    bench = started(count=40)
    bench.write(113, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    bench.run_to(130)
    assert [p['bank'] for p in bench.model.pops[:2]] == [0, 1]

    bench = started(count=40)
    bench.write(114, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    assert bench.read(115, cm.STATUS)[1] & 1 << 2
    bench.run_to(130)
    assert [p['bank'] for p in bench.model.pops[:3]] == [0, 0, 1]
    assert bench.read(131, cm.STATUS)[1] & (1 << 2 | 1 << 5) == 1 << 5


def test_commit_waits_for_standby_bank_last_beat():
    # bank 1 holds the latency, so its frame of pop 115 ends in 115 + latency + 5
    for latency, bank_switch in ((203, 115 + 210), (204, 115 + 220)):
        bench = Bench()
        bench.write(5, cm.LATENCY, latency)
        bench.write(6, cm.CTRL, cm.CTRL_COMMIT)
        bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)
        bench.stream(120, 20, 80)
        assert bench.read(11, cm.STATUS)[1] & 1 << 5

        # pops 105 and 115 use bank 1, the commit lands on pop 125
        bench.write(111, cm.LATENCY, 300)
        bench.write(114, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
        bench.run_to(130)
        assert [p['bank'] for p in bench.model.pops[:3]] == [1, 1, 0]

        # the next commit needs that last beat at t - 2 or earlier
        bench.write(131, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
        bench.run_to(500)
        switch = [p['cycle'] for p in bench.model.pops if p['bank'] == 1 and p['cycle'] > 125]
        assert switch[0] == bank_switch, latency


def test_commit_while_idle():
    bench = Bench()
    bench.write(5, cm.EG_SEED, 99)
    bench.write(6, cm.CTRL, cm.CTRL_COMMIT)
    assert bench.read(7, cm.STATUS)[1] == 1 << 2 | 1 << 4
    assert bench.read(8, cm.STATUS)[1] == 1 << 4 | 1 << 5
    assert bench.model.banks[1].cfg['eg_seed'] == 99


def test_commit_while_hunting():
    bench = Bench(restart_id=5)
    bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)
    bench.write(20, cm.RESTART_ID, 5)
    bench.write(30, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    assert bench.read(31, cm.STATUS)[1] & (1 << 2 | 1 << 5) == 1 << 2
    assert bench.read(32, cm.STATUS)[1] & (1 << 2 | 1 << 5 | 1 << 1) == 1 << 5 | 1 << 1
    bench.stream(0, 40, 20)
    bench.run_to(150)
    assert bench.pops()[0] == (95, 5)


def test_commit_refused_while_pending():
    # the second commit waits for bank 0, in flight until 320
    bench = started(count=60)
    bench.write(114, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    bench.write(131, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    assert bench.write(140, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)[0] is True
    assert bench.write(141, cm.EG_SEED, 3)[0] is True
    assert bench.write(142, cm.CTRL, 0)[0] is False
    assert bench.read(143, cm.EG_SEED)[1] == 8
    assert bench.read(144, cm.STATUS)[1] & 1 << 2

    # reading has stopped, so the commit lands in the first cycle after bank 0 drains
    assert bench.read(322, cm.STATUS)[1] & (1 << 2 | 1 << 5) == 1 << 2 | 1 << 5
    assert bench.read(323, cm.STATUS)[1] & (1 << 2 | 1 << 5) == 0
    assert bench.write(324, cm.EG_SEED, 3)[0] is False


# =============================================================================
# Enable
# =============================================================================

def test_disable_stops_at_access_cycle():
    bench = started(count=80)
    bench.write(135, cm.CTRL, 0)
    bench.run_to(600)
    assert bench.pops()[-1] == (135, 3)
    assert max(bench.beats) == 340
    status = bench.read(601, cm.STATUS)[1]
    assert status & 0x43 == 0 and status & 1 << 4
    assert (status >> 8) & 0x7F == 3

    # a static write is refused until the last beat has left
    bench = started(count=80)
    bench.write(136, cm.CTRL, 0)
    assert bench.write(340, cm.LANE_EN1, 0)[0] is True
    assert bench.write(341, cm.LANE_EN1, 0)[0] is False
    assert bench.read(342, cm.LANE_EN1)[1] == 0


def test_reenable_is_a_first_start():
    bench = started(count=300)
    bench.write(146, cm.CTRL, 0)
    bench.write(150, cm.CTRL, cm.CTRL_ENABLE)
    bench.run_to(1500)
    pops = bench.pops()
    assert pops[4] == (145, 4)

    # crossing 136 brings the next markers in 1380
    assert pops[5] == (1385, 0)
    assert bench.model.pops[5]['resync']


# =============================================================================
# Registers
# =============================================================================

def test_register_reset_values():
    bench = Bench()
    expected = {
        cm.ID:             0x56434A54,
        cm.CTRL:           0,
        cm.STATUS:         1 << 4,
        cm.ERR:            0,
        cm.IRQ_EN:         0,
        cm.FREEZE_MASK:    0,
        cm.LANE_ERR0:      0,
        cm.LANE_ERR1:      0,
        cm.NOT_READY0:     0xFFFFFFFF,
        cm.NOT_READY1:     0xF,
        cm.LANE_EN0:       0xFFFFFFFF,
        cm.LANE_EN1:       0xF,
        cm.MODE:           0,
        cm.LATENCY:        200,
        cm.RESTART_ID:     0,
        cm.EG_SEED:        8,
        cm.EG_HOE:         4,
        cm.EG_ISO:         8,
        cm.JET_SEED:       10,
        cm.HT_THR:         60,
        cm.COS_BASE:       0,
        cm.SIN_BASE + 60:  0,
        cm.CNT_FRAMES:     0,
        cm.CNT_DISCARD:    0,
        cm.MASK_BASE:      0,
        cm.MASK_BASE + 68: 0,
    }
    cycle = 4
    for addr, value in expected.items():
        assert bench.read(cycle, addr) == (False, value), hex(addr)
        cycle += 1


def test_pslverr_rows():
    bench = Bench()
    rows = [
        ((True, 0x014, 1), True), ((False, 0x014), True), ((False, 0x8030), True),
        ((True, 0x006, 1), True), ((False, 0x005), True), ((True, 0x400, 0), True),
        ((True, cm.IRQ_EN, 1, 0x7), True), ((True, cm.ID, 0), True),
        ((True, cm.STATUS, 0), True), ((True, cm.LANE_ERR1, 0), True),
        ((True, cm.NOT_READY0, 0), True), ((True, cm.LATENCY, 63), True),
        ((True, cm.LATENCY, 512), True), ((True, cm.LATENCY, 64 | 1 << 20), True),
        ((True, cm.MODE, 0x30), True), ((True, cm.MODE, 0x0F), False),
        ((True, cm.LATENCY, 511), False), ((True, cm.COS_BASE + 4, 0xFFFFFFFF), False),
        ((True, cm.SPY_CMD, 16), True), ((True, cm.SPY_CMD, 36 << 8), True),
        ((True, cm.SPY_CMD, 1 << 16 | 1 << 8), True), ((True, cm.SPY_CMD, 1 << 16 | 127), False),
        ((False, cm.SPY_CMD), False), ((True, cm.CNT_BASE + 4, 5), False),
    ]
    cycle = 4
    for access, error in rows:
        result = bench.access(cycle, *access)
        assert result[0] is error, access
        if not access[0] and error:
            assert result[1] == 0
        cycle += 1
    assert bench.read(cycle, cm.MODE)[1] == 0
    assert bench.read(cycle + 1, cm.LATENCY)[1] == 511
    assert bench.read(cycle + 2, cm.COS_BASE + 4)[1] == 0x7FF
    assert bench.read(cycle + 3, cm.IRQ_EN)[1] == 0
    assert bench.model.banks[0].cfg['cos'][1] == 0


def test_static_write_refused_while_enabled():
    bench = Bench()
    assert bench.write(5, cm.MASK_BASE + 4, 0x10)[0] is False
    assert bench.read(6, cm.MASK_BASE + 4)[1] == 0x10
    bench.write(7, cm.CTRL, cm.CTRL_ENABLE)
    assert bench.write(8, cm.MASK_BASE + 4, 0)[0] is True
    assert bench.write(9, cm.LANE_EN0, 0)[0] is True
    assert bench.read(10, cm.MASK_BASE + 4)[1] == 0x10
    assert bench.model.tower_mask == 0x10 << 32


def test_access_before_release_plus_3_is_flagged():
    bench = Bench()
    bench.read(RELEASE + 2, cm.ID)
    assert bench.model.errors
    bench = Bench()
    bench.read(RELEASE + 3, cm.ID)
    assert bench.model.errors == []


# =============================================================================
# Counters, ERR and irq
# =============================================================================

def test_frame_counters_err_and_irq_timing():
    bench = started(count=40)
    bench.write(20, cm.IRQ_EN, 1 << RESYNC)
    bench.run_to(310)

    # the first frame ends in 310, so its events show from 312
    assert bench.read(311, cm.CNT_FRAMES)[1] == 0
    assert bench.read(312, cm.CNT_FRAMES)[1] == 1
    assert bench.model.irq(311) == 0 and bench.model.irq(312) == 1
    assert bench.read(313, cm.ERR)[1] == 1 << RESYNC

    # ERR write one to clear, irq falls in the next cycle
    bench.write(314, cm.ERR, 0xFF)
    assert bench.model.irq(314) == 1
    bench.tick()
    assert bench.model.irq(315) == 0
    assert bench.read(316, cm.ERR)[1] == 0


def test_counter_clear_wins_over_event_in_same_cycle():
    # frame 2 ends in 320, its event is added in 321
    bench = started(count=40)
    bench.write(321, cm.CNT_FRAMES, 0)
    assert bench.read(323, cm.CNT_FRAMES)[1] == 0
    bench = started(count=40)
    bench.write(320, cm.CNT_FRAMES, 0)
    assert bench.read(323, cm.CNT_FRAMES)[1] == 1


def test_err_clear_and_new_flag_in_one_cycle():
    bench = started(count=40)
    bench.write(20, cm.IRQ_EN, 0xFF)
    bench.write(311, cm.ERR, 1 << RESYNC)
    assert bench.read(312, cm.ERR)[1] == 1 << RESYNC
    bench = started(count=40)
    bench.write(312, cm.ERR, 1 << RESYNC)
    assert bench.read(313, cm.ERR)[1] == 0


def test_sync_counters():
    bench = started(count=20)
    bench.words[150] = [(lane, word ^ 1 << 256) for lane, word in bench.words[150]]
    bench.run_to(361)
    assert bench.read(362, cm.CNT_SYNC)[1] == 1
    assert bench.read(363, cm.ERR)[1] == 1 << RESYNC | 1 << SYNC
    assert bench.read(364, cm.CNT_FRAMES)[1] == 6


# =============================================================================
# Spy
# =============================================================================

def spy_started(count=60):
    bench = Bench()
    bench.write(5, cm.MODE, 0x10)
    bench.write(6, cm.CTRL, cm.CTRL_COMMIT)
    bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)

    def towers(n, lane):
        patch = [(0, 0)] * 16
        patch[lane % 16] = (n & 0xFF, lane)
        return patch
    bench.stream(120, 20, count, towers=towers)
    return bench


def test_spy_records_until_freeze():
    bench = spy_started()
    bench.write(144, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_FREEZE)

    # the input RAM is free once the last row write is over, the output RAM after the
    # last recorded frame has left
    assert bench.write(145, cm.SPY_CMD, 3)[0] is False
    assert bench.read(146, cm.SPY_CMD)[1] == 3

    # pops 105 to 135 are recorded, 145 on are not
    model = bench.model
    assert model.spy_in_status[3] == 3 | 1 << 9
    assert model.spy_in_status[0] == 0 | 1 << 8 | 1 << 9
    assert model.spy_in_status[4] is None
    assert bench.write(150, cm.SPY_CMD, 3 | 5 << 8)[0] is False
    assert bench.read(151, cm.SPY_BUF + 36)[1] == 3 | 1 << 9
    assert bench.read(152, cm.SPY_BUF + 32)[1] == 1

    # id 3 is front-end crossing 11, and lane 5 puts (11, 5) in patch tower 5
    assert bench.read(153, cm.SPY_BUF + 4 * 2)[1] == (5 << 8 | 11) << 16
    assert bench.read(154, cm.SPY_CMD)[1] == 3 | 5 << 8
    assert bench.write(155, cm.SPY_CMD, 1 << 16 | 3)[0] is True
    assert bench.read(156, cm.STATUS)[1] & 1 << 7 == 0
    bench.run_to(340)
    assert bench.read(341, cm.STATUS)[1] & 1 << 7
    assert bench.write(342, cm.SPY_CMD, 1 << 16 | 3)[0] is False
    assert bench.read(343, cm.SPY_BUF)[1] == bench.model.frames[3]['beats'][0] & cm.WORD_MASK


def test_freeze_by_mask():
    bench = spy_started()
    bench.write(20, cm.FREEZE_MASK, 1 << RESYNC)
    bench.run_to(310)
    assert bench.read(311, cm.CTRL)[1] & cm.CTRL_FREEZE == 0
    assert bench.read(312, cm.CTRL)[1] & cm.CTRL_FREEZE

    # pops up to 305 were admitted, the last of them leaves at 510
    bench.run_to(316)
    assert bench.model.spy_in_status[(305 - 105) // 10 % 16] == 20 | 1 << 9
    assert bench.model.spy_in_status[(315 - 105) // 10 % 16] == 5 | 1 << 9
    assert bench.read(510, cm.STATUS)[1] & 1 << 7 == 0
    assert bench.read(511, cm.STATUS)[1] & 1 << 7
    assert bench.model.spy_out[20] == bench.model.frames[20]['beats']
    assert bench.model.spy_out[21] is None


def window_probe(writes, cycle, command, bench=None):
    """PSLVERR of a spy command whose access cycle is the given cycle."""
    bench = bench or started(count=80)
    result = None
    for at, addr, data in sorted(writes + [(cycle, cm.SPY_CMD, command)]):
        if at == cycle and addr == cm.SPY_CMD:
            result = bench.write(at, addr, data)[0]
        else:
            assert bench.write(at, addr, data)[0] is False, (at, addr)
    return result


IN_CMD = 3 | 5 << 8
OUT_CMD = 1 << 16 | 3


def test_spy_mode_window_cycles():
    # the commit lands at pop 115, and the one back waits for bank 0's last beat at 310
    enter = [(100, cm.MODE, 0x10), (113, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)]
    leave = enter + [(150, cm.MODE, 0), (200, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)]
    for command in (IN_CMD, OUT_CMD):
        assert window_probe(enter, 115, command) is False
        assert window_probe(enter, 116, command) is True
        assert window_probe(leave, 315, command) is True
    assert window_probe(leave, 316, IN_CMD) is False

    # frames recorded up to pop 305 hold the output RAM until 510
    assert window_probe(leave, 316, OUT_CMD) is True
    assert window_probe(leave, 510, OUT_CMD) is True
    assert window_probe(leave, 511, OUT_CMD) is False


def test_injection_window_cycles():
    enter = [(100, cm.MODE, 0x20), (113, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)]
    leave = enter + [(150, cm.MODE, 0), (200, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)]
    for command in (IN_CMD, OUT_CMD):
        assert window_probe(enter, 115, command) is False
        assert window_probe(enter, 116, command) is True
        assert window_probe(leave, 315, command) is True
    assert window_probe(leave, 316, IN_CMD) is False

    # injected pop 315 is the last recorded one
    assert window_probe(leave, 520, OUT_CMD) is True
    assert window_probe(leave, 521, OUT_CMD) is False


def test_freeze_window_cycles():
    # the CTRL write holds cycle a itself, so the command goes to a - 1 or a + 1
    enter = [(5, cm.MODE, 0x10), (6, cm.CTRL, cm.CTRL_COMMIT)]
    frozen = enter + [(20, cm.CTRL, cm.CTRL_FREEZE)]
    thawed = frozen + [(30, cm.CTRL, 0)]
    for command in (IN_CMD, OUT_CMD):
        assert window_probe(enter, 8, command, Bench()) is True
        assert window_probe(frozen, 19, command, Bench()) is True
        assert window_probe(frozen, 21, command, Bench()) is False
        assert window_probe(thawed, 29, command, Bench()) is False
        assert window_probe(thawed, 31, command, Bench()) is True


def test_row_write_and_flag_freeze_window_cycles():
    # FREEZE written in pop cycle 135 still records it, and its row write ends at 139
    frozen = [(135, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_FREEZE)]
    assert window_probe(frozen, 139, IN_CMD, spy_started()) is True
    assert window_probe(frozen, 140, IN_CMD, spy_started()) is False

    # the RESYNC frame's last beat is in 310, and the row write of pop 305 ends at 309
    masked = [(20, cm.FREEZE_MASK, 1 << RESYNC)]
    assert window_probe(masked, 311, IN_CMD, spy_started()) is True
    assert window_probe(masked, 312, IN_CMD, spy_started()) is False
    assert window_probe(masked, 312, OUT_CMD, spy_started()) is True


def test_injection_read_window_after_disable():
    # ENABLE cleared at injected pop 335, whose read of the next row runs to 340, and
    # the commit lands while idle in 338
    writes = [(100, cm.MODE, 0x20), (113, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT),
              (120, cm.MODE, 0), (335, cm.CTRL, 0), (337, cm.CTRL, cm.CTRL_COMMIT)]
    assert window_probe(writes, 336, IN_CMD) is True
    assert window_probe(writes, 339, IN_CMD) is True
    assert window_probe(writes, 340, IN_CMD) is True
    assert window_probe(writes, 341, IN_CMD) is False


def test_command_before_recorded_row_write():
    # a command in pop cycle 115 writes row 1 first, and the recording of id 1 follows
    bench = started(count=80)
    for k in range(9):
        bench.write(90 + k, cm.SPY_BUF + 4 * k, 0xA5A5A5A5)
    writes = [(100, cm.MODE, 0x10), (113, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)]
    assert window_probe(writes, 115, 1 << 17 | 1, bench) is False
    bench.run_to(116)
    assert bench.model.spy_in_status[1] == 1 | 1 << 9
    assert bench.model.spy_in[1][0] >> 224 != 0xA5A5A5A5
    assert bench.model.command == 1 << 17 | 1


def test_spy_write_and_read_back_input_row():
    bench = Bench()
    for k in range(8):
        bench.write(4 + k, cm.SPY_BUF + 4 * k, 0x11111111 * (k + 1))
    bench.write(12, cm.SPY_BUF + 32, 0xFFFFFFFE)
    assert bench.write(13, cm.SPY_CMD, 1 << 17 | 2 << 8 | 15)[0] is False
    assert bench.write(14, cm.SPY_BUF, 0)[0] is False
    assert bench.write(15, cm.SPY_CMD, 2 << 8 | 15)[0] is False
    assert bench.read(16, cm.SPY_BUF)[1] == 0x11111111
    assert bench.read(17, cm.SPY_BUF + 32)[1] == 2
    assert bench.read(18, cm.SPY_BUF + 36)[1] is None
    assert bench.read(19, cm.SPY_CMD)[1] == 2 << 8 | 15


def test_output_row_write_and_read_back():
    bench = Bench()
    for k in range(12):
        bench.write(4 + k, cm.SPY_BUF + 4 * k, k + 1)
    bench.write(16, cm.SPY_CMD, 1 << 17 | 1 << 16 | 99)
    assert bench.model.spy_out[99] == [1 | 2 << 32, 3 | 4 << 32, 5 | 6 << 32, 7 | 8 << 32,
                                       9 | 10 << 32, 11 | 12 << 32]


# =============================================================================
# Injection
# =============================================================================

def load_rows(bench, rows, start=4):
    cycle = start
    for row in range(rows):
        for lane in range(36):
            word = algo.lane_word([(row + 1, 0)] + [(0, 0)] * 15, 0, 0) if lane == 14 else 0
            for k in range(9):
                bench.write(cycle, cm.SPY_BUF + 4 * k, (word >> (32 * k)) & cm.WORD_MASK)
                cycle += 1
            bench.write(cycle, cm.SPY_CMD, 1 << 17 | lane << 8 | row)
            cycle += 1
    return cycle


def test_injection_from_first_start():
    bench = Bench()
    cycle = load_rows(bench, 16)
    bench.write(cycle, cm.RESTART_ID, 40)
    bench.write(cycle + 1, cm.MODE, 0x20)
    bench.write(cycle + 2, cm.CTRL, cm.CTRL_COMMIT)
    enable = cycle + 3
    bench.write(enable, cm.CTRL, cm.CTRL_ENABLE)
    assert bench.write(enable + 1, cm.SPY_CMD, 0)[0] is True
    bench.run_to(enable + 400)

    pops = bench.model.pops
    assert [(p['cycle'] - enable, p['ident'], p['row']) for p in pops[:3]] == [
        (11, 40, 0), (21, 41, 1), (31, 42, 2)]
    assert pops[16]['row'] == 0 and all(p['injected'] for p in pops)
    frame = bench.model.frames[0]
    assert frame['flags'] == 1 << INJECTED | 1 << RESYNC
    assert bench.model.frames[1]['flags'] == 1 << INJECTED

    # lane 14 is patch (2, 2), whose tower 0 is (8, 8)
    fields = algo.unpack_frame(frame['beats'])
    assert fields['et'] == 1 and fields['eg_count'] == 0
    fields = algo.unpack_frame(bench.model.frames[9]['beats'])
    assert fields['et'] == 10 and fields['eg_count'] == 1
    assert bench.read(enable + 401, cm.STATUS)[1] & 0x53 == 1 << 6


def test_leaving_injection_is_a_first_start():
    bench = Bench()
    cycle = load_rows(bench, 16)
    bench.write(cycle, cm.MODE, 0x20)
    bench.write(cycle + 1, cm.CTRL, cm.CTRL_COMMIT)
    enable = cycle + 3
    bench.write(enable, cm.CTRL, cm.CTRL_ENABLE)
    bench.write(enable + 20, cm.MODE, 0)
    bench.write(enable + 25, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)

    # pop enable + 31 is still injected and hunting starts after it
    bench.stream(100, enable + 40, 40)
    bench.run_to(enable + 400)
    pops = bench.model.pops
    assert [p['injected'] for p in pops[:4]] == [True, True, True, False]
    assert pops[2]['cycle'] == enable + 31 and pops[2]['bank'] == 0
    marker = enable + 40 + 10 * 28
    assert (pops[3]['cycle'], pops[3]['ident'], pops[3]['resync']) == (marker + 5, 0, True)


def test_link_pop_under_inject_bank():
    bench = started(count=40)
    bench.run_to(110)
    for k in range(9):
        bench.write(111 + k, cm.SPY_BUF + 4 * k, 0)
    bench.write(121, cm.MODE, 0x20)
    bench.write(123, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    bench.run_to(200)
    pops = bench.model.pops
    assert [(p['cycle'], p['ident'], p['injected']) for p in pops[:5]] == [
        (105, 0, False), (115, 1, False), (125, 2, False), (135, 3, True), (145, 4, True)]
    assert pops[3]['row'] == 0 and pops[3]['resync'] and not pops[4]['resync']
    assert all(not fifo for fifo in bench.model.fifos)


# =============================================================================
# Reset
# =============================================================================

def test_reset_cuts_frame_and_keeps_spy():
    bench = started(count=40)
    for k in range(12):
        bench.write(12 + k, cm.SPY_BUF + 4 * k, 0xABCD + k)
    bench.write(24, cm.SPY_CMD, 1 << 17 | 1 << 16 | 7)
    bench.run_to(307)
    bench.model.reset(308)
    bench.cycle = 308
    assert bench.model.step(308) is None
    assert bench.model.irq(308) == 0
    bench.model.release(320)
    bench.cycle = 319
    bench.run_to(330)
    assert max(bench.beats) == 307
    assert bench.read(323, cm.CNT_FRAMES)[1] == 0
    assert bench.read(324, cm.STATUS)[1] == 1 << 4
    assert bench.read(325, cm.SPY_BUF)[1] is None
    bench.write(326, cm.SPY_CMD, 1 << 16 | 7)
    assert bench.read(327, cm.SPY_BUF)[1] == 0xABCD
    assert bench.model.pops[-1]['cycle'] < 308


# =============================================================================
# Skew limit and marker give-up
# =============================================================================

def test_restart_at_seven_crossings_of_skew():
    # lane 0 runs 70 cycles ahead and is full when the last marker arrives
    bench = started(phases=[-70] + [0] * 35, count=60)
    bench.run_to(300)
    assert bench.pops()[:3] == [(105, 0), (115, 1), (125, 2)]
    assert not any(p['sync'] for p in bench.model.pops)
    assert bench.model.stats['markers_given_up'] == 0
    assert bench.model.stats['overflows'] == 0


def test_marker_given_up_beyond_seven_crossings():
    # lane 0 holds its marker and seven words from 91, and the word of 100 would be lost
    bench = started(phases=[-80] + [0] * 35, count=60)
    bench.run_to(99)
    assert len(bench.model.fifos[0]) == 8
    assert bench.model.stats['markers_given_up'] == 0
    bench.run_to(100)
    assert bench.model.stats['markers_given_up'] == 1
    assert len(bench.model.fifos[0]) == 8
    bench.run_to(600)
    assert bench.model.pops == []


# =============================================================================
# Meeting cases
# =============================================================================

def test_commit_at_error_pop():
    bench = started(count=30)
    bench.words[150] = [(lane, word ^ 1 << 256) for lane, word in bench.words[150]]
    bench.write(153, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    bench.run_to(160)
    pop = bench.model.pops[-1]
    assert (pop['cycle'], pop['sync'], pop['bank']) == (155, True, 1)
    assert bench.read(161, cm.STATUS)[1] & (1 << 5 | 1 << 2 | 1 << 1) == 1 << 5 | 1 << 1


def test_error_pop_into_idle_is_not_a_recovery():
    bench = started(count=30)
    bench.words[150] = [(lane, word ^ 1 << 256) for lane, word in bench.words[150]]
    bench.write(155, cm.CTRL, 0)
    bench.run_to(400)
    assert bench.model.pops[-1]['sync'] and bench.model.pops[-1]['cycle'] == 155
    assert bench.read(401, cm.CNT_RECOVERY)[1] == 0
    assert bench.read(402, cm.CNT_SYNC)[1] == 1
    assert bench.model.stats['recoveries'] == 0


def test_injection_entered_while_hunting():
    bench = started(count=30)
    for k in range(9):
        bench.write(20 + k, cm.SPY_BUF + 4 * k, 0)
    bench.words[150] = [(lane, word ^ 1 << 256) for lane, word in bench.words[150]]
    bench.write(160, cm.RESTART_ID, 90)
    bench.write(161, cm.MODE, 0x20)
    bench.write(162, cm.CTRL, cm.CTRL_ENABLE | cm.CTRL_COMMIT)
    assert bench.read(163, cm.STATUS)[1] & 0x47 == 1 << 1 | 1 << 2

    # the commit lands in 163, so h = 164 and the first injected pop is 174
    assert bench.read(164, cm.STATUS)[1] & 0x47 == 1 << 1
    assert bench.read(165, cm.STATUS)[1] & 0x47 == 1 << 6
    bench.run_to(200)
    pops = bench.model.pops
    assert [(p['cycle'], p['ident'], p['row'], p['resync']) for p in pops[-3:]] == [
        (174, 90, 0, True), (184, 91, 1, False), (194, 92, 2, False)]
    assert bench.read(201, cm.NOT_READY0)[1] == cm.WORD_MASK


def test_not_ready_while_hunting():
    bench = started(count=30)
    bench.words[150] = [(lane, word ^ 1 << 256) for lane, word in bench.words[150]]
    bench.run_to(159)

    # the pop in 155 took the bad words, and the lanes wait for crossing 136
    assert bench.read(160, cm.NOT_READY0)[1] == cm.WORD_MASK
    assert bench.read(161, cm.NOT_READY1)[1] == 0xF


# =============================================================================
# Invariants under jitter, skew and single faults
# =============================================================================

def test_invariants_with_faults():
    rng = __import__('random').Random(7)
    phases = [rng.randrange(0, 65) for _ in range(36)]
    bench = Bench()
    bench.write(ENABLE_AT, cm.CTRL, cm.CTRL_ENABLE)
    count = 900
    faults = {200: 'drop', 450: 'flip', 700: 'duplicate'}
    for n in range(count):
        ident = (120 + n) % 128
        for lane, phase in enumerate(phases):
            cycle = 20 + 10 * n + phase + rng.randrange(-2, 3)
            kind = faults.get(n) if lane == 11 else None
            if kind == 'drop':
                continue
            flag0 = ident & 1 ^ (kind == 'flip')
            bench.word(lane, cycle, ident, flag0=flag0)
            if kind == 'duplicate':
                bench.word(lane, cycle + 1, ident)
    bench.run_to(20 + 10 * count - 200)

    model = bench.model
    assert model.errors == []
    cycles = [p['cycle'] for p in model.pops]
    assert all(b - a >= 10 for a, b in zip(cycles, cycles[1:]))
    assert model.stats['recoveries'] == 3
    releases = [f['release'] for f in model.frames]
    assert all(b - a >= 6 for a, b in zip(releases, releases[1:]))
    assert all(f['release'] == f['t'] + 200 for f in model.frames)
    for previous, frame in zip(model.frames, model.frames[1:]):
        assert frame['ident'] == (previous['ident'] + 1) % 128 or frame['flags'] & 1 << RESYNC
    assert sum(1 for f in model.frames if f['flags'] & 1 << SYNC) == 3
    expected = {f['release'] + k for f in model.frames for k in range(6)}
    assert set(bench.beats) == {cycle for cycle in expected if cycle <= bench.cycle}
