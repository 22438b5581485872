# =============================================================================
# test_top_review.py
# Design-review findings and second-review cases
# =============================================================================

import random

import cocotb

import vmt_algo
import vmt_geometry
from vmt_env import Env, bring_up
from vmt_model import (SYNC, TIMEOUT, MISSING, LATE, RESYNC, OP_INJECT, Bank, unpack_decision,
                       is_marker)
from vmt_scenarios import (m2_neighbours_hit, seeds_with_m2_neighbours, directed_plan,
                           central_seeds, flagged, released)

FOI_X_MAX = 31 | (31 << 8) | (31 << 16) | (31 << 24)
FOI_Y_MAX = 7 | (7 << 8) | (7 << 16) | (7 << 24)


def light(n):
    return {'muons': (0, 2), 'noise': 0.01}


def worst_pairs(n):
    """Target-2 traffic: worst-case singles and pairs with the required empty gaps."""
    rng = random.Random(n // 20)
    pair = rng.random() < 0.5
    phase = n % 20
    if phase == 0 or (pair and phase == 1):
        return {'worst': 12}
    return {'empty': True}


def count_words(env, predicate):
    return sum(1 for x in released(env) if predicate(x))


# =============================================================================
# DR-1 top two pT values after lookup
# =============================================================================

def order_differs(geom, crossing):
    """True when the two smallest offsets do not hold the two highest pT values."""
    for index, cand in enumerate(crossing.cands):
        steps = [s for s in vmt_algo.track_detail(geom, cand, crossing.pads[index],
                                                  crossing.cfg.foi_x, crossing.cfg.foi_y,
                                                  crossing.lut_table)
                 if s['track']]
        if len(steps) < 3:
            continue
        by_offset = sorted(steps, key=lambda s: abs(s['x1'] - s['x2']))
        by_pt = sorted((s['pt'] for s in steps), reverse=True)
        if sorted((s['pt'] for s in by_offset[:2]), reverse=True) != by_pt[:2]:
            return True
    return False


def multi_track(seed):
    """Several M3 pads and sparse M1 and M2 maps give tracks of different offsets."""
    def fill(event, rng):
        event.add('M3', seed, rng.getrandbits(16) | 1)
        event.add('M4', seed, 0xFFFF)
        event.add('M5', seed, 0xFFFF)
        event.add('M2', seed, rng.getrandbits(32) & rng.getrandbits(32))
        for sector in range(max(0, seed - 20), min(224, seed + 20)):
            event.add('M1', sector, rng.getrandbits(32) & rng.getrandbits(32))
    return fill


@cocotb.test()
async def test_dr1_top_two_after_lookup(dut):
    fills = [multi_track(seed) for seed in range(3, 224, 11)]
    env = await bring_up(dut, 501, traffic_plan=directed_plan(fills, every=2), round_trip=16,
                         spread=4, bank={'foi_x': FOI_X_MAX, 'foi_y': FOI_Y_MAX})
    await env.cycles(10 * 2 * 60)
    seen = 0
    for crossing in released(env):
        crossing.lut_table = env.model.pt_tables[crossing.lut_bank]
        if crossing.cands and not crossing.word >> 24 & 0x1F and order_differs(env.geom, crossing):
            seen += 1
    env.log.info('crossings where lookup order matters: %d' % seen)
    assert seen > 0
    env.assert_clean()


# =============================================================================
# DR-2 threefold mode takes the first hit M2 neighbour
# =============================================================================

@cocotb.test()
async def test_dr2_threefold_m2_neighbours(dut):
    geom = vmt_geometry.generate(random.Random(502))
    seeds = seeds_with_m2_neighbours(geom, 3)[:2] + seeds_with_m2_neighbours(geom, 2)[:2]
    fills = [m2_neighbours_hit(geom, seed, hits) for seed in seeds for hits in (0, 1, 2)]
    env = await bring_up(dut, 502, geometry=geom, traffic_plan=directed_plan(fills, every=3),
                         round_trip=20, spread=4,
                         bank={'mode': 1, 'foi_x': FOI_X_MAX, 'foi_y': FOI_Y_MAX})
    await env.cycles(10 * 3 * 40)
    cases = set()
    for x in released(env):
        for cand in x.cands:
            cases.add((cand.side != 0, x.ntracks > 0))
    env.log.info('(neighbour taken, tracks) seen %s' % sorted(cases))
    assert (True, True) in cases and (False, False) in cases
    env.assert_clean()


# =============================================================================
# DR-3 shadow writes while a commit is pending
# =============================================================================

@cocotb.test()
async def test_dr3_write_during_pending_commit(dut):
    env = await bring_up(dut, 503, traffic_plan=light, round_trip=20, spread=4)
    await env.cycles(10 * 30)
    await env.commit(latency=511)
    await env.wait_commit_applied()
    await env.commit(cap=4)
    assert env.model.commit_at is not None, 'second commit applied at once'
    status = await env.read(env.regs.STATUS, check=False)
    assert status & env.regs.STATUS_COMMIT_PENDING
    await env.write_expect(env.regs.PT_THRESHOLD, 50, True)
    await env.write_expect(env.regs.LATENCY, 200, True)
    await env.write_expect(env.regs.CTRL, env.ctrl_value(commit=True), True)
    await env.wait_commit_applied()
    assert await env.read(env.regs.LATENCY, check=False) == 511
    await env.cycles(10 * 80)
    banks = {(x.cfg.latency, x.cfg.cap, x.cfg.threshold) for x in released(env)}
    assert (511, 4, 0) in banks and all(b[2] == 0 for b in banks)
    env.assert_clean()


# =============================================================================
# DR-4 spy rows belong to one crossing
# =============================================================================

@cocotb.test()
async def test_dr4_spy_freeze(dut):
    env = await bring_up(dut, 504, traffic_plan=light, round_trip=20, spread=4,
                         bank={'mode': 0x10, 'latency': 200})
    await env.cycles(10 * 200 + random.Random(504).randrange(10))
    checked, dispatched = await env.check_output_spy()
    frozen_after = max(x.t for x in env.model.spy_in_rows.values())
    rows = sorted(env.model.spy_in_rows, key=lambda r: -env.model.spy_in_rows[r].t)[:6]
    inputs = await env.check_input_spy(rows)
    env.log.info('output rows %d, dispatched %d, input rows %d, last recorded pop %d'
                 % (checked, dispatched, inputs, frozen_after))
    assert checked == 128 and inputs == len(rows) and dispatched > 0
    env.assert_clean()


# =============================================================================
# Spy commands around the last recorded row write
# =============================================================================

# freeze access and command setup cycles from a pop p (freeze None follows the
# command), RAM, setup cycle from the last recorded pop, refused
SPY_COMMAND_CASES = (
    (-1,   0,    'input',  10, False),
    (0,    1,    'input',  1,  True),
    (1,    2,    'input',  2,  True),
    (2,    3,    'input',  3,  True),
    (3,    4,    'input',  4,  True),
    (4,    5,    'input',  5,  False),
    (5,    6,    'input',  6,  False),
    (0,    2,    'input',  2,  True),
    (0,    3,    'input',  3,  True),
    (0,    4,    'input',  4,  True),
    (0,    5,    'input',  5,  False),
    (None, 0,    'input',  0,  True),
    (4,    5,    'output', 5,  True),
)


INPUT_ROW_BITS = 907


def input_row_fields(value):
    return (value & ((1 << 896) - 1), (value >> 896) & 0x7F, (value >> 903) & 1,
            (value >> 904) & 1)


async def spy_command_case(env, rng, case, last_command):
    freeze_at, command_at, ram, offset, refused = case
    regs = env.regs
    model = env.model
    words = regs.SPY_IN_WORDS if ram == 'input' else regs.SPY_OUT_WORDS

    # recording on and a known buffer
    if model.freeze:
        await env.write(regs.CTRL, env.ctrl_value(freeze=False))
    # buffer bits above the 907 row bits read as zero
    pattern = [rng.getrandbits(min(32, INPUT_ROW_BITS - 32 * k)) for k in range(words)]
    for k, word in enumerate(pattern):
        await env.write(regs.SPY_BUF(k), word)

    # pop p and the row of the crossing that will be the last recorded one
    pop = model.next_pop
    while pop - 3 <= env.cycle:
        pop += 10
    ident = (model.counter + 1 + (pop - model.next_pop) // 10) % 128
    row = (ident - 1) % 128 if freeze_at == -1 else ident
    command = row | (regs.SPY_CMD_OUTPUT if ram == 'output' else 0)

    # both transfers are queued from a cycle hook, so their setup cycles are exact
    items = {}

    def hook(cycle):
        if freeze_at is not None and cycle == pop + freeze_at - 1:
            items['freeze'] = env.apb.submit(True, regs.CTRL, env.ctrl_value(freeze=True),
                                             check=False)
        if cycle == pop + command_at:
            items['command'] = env.apb.submit(True, regs.SPY_CMD, command, check=False)
            if freeze_at is None:
                items['freeze'] = env.apb.submit(True, regs.CTRL, env.ctrl_value(freeze=True),
                                                 check=False)
    env.cycle_hooks.append(hook)
    await env.until(pop + command_at + 1)
    await items['command']['done'].wait()
    await items['freeze']['done'].wait()
    env.cycle_hooks.remove(hook)

    # the case is the one intended
    item = items['command']
    setup = item['setup']
    last = max(x.t for x in model.spy_in_rows.values())
    assert model.by_id[ident].t == pop, 'pop %d not at the predicted cycle' % pop
    assert setup == pop + command_at, 'command setup %d, wanted %d' % (setup, pop + command_at)
    if freeze_at is not None:
        assert items['freeze']['cycle'] == pop + freeze_at
    assert setup - last == offset, 'command %d cycles after the last recorded pop' % (setup - last)
    expected = item['expected'][0]
    assert expected is not None and bool(expected) == refused, 'model predicts %s' % expected

    # outcome and effect
    seen = bool(item['slverr'])
    label = '%s command at p%+d, freeze %s, %d cycles after the last recorded pop' % (
        ram, command_at, 'after it' if freeze_at is None else 'at p%+d' % freeze_at, offset)
    if seen != bool(expected):
        env.error('%s: pslverr %d, expected %d' % (label, seen, expected))
    if not expected:
        last_command = command
    readback = await env.read(regs.SPY_CMD, check=False)
    if last_command is not None and readback != last_command:
        env.error('%s: SPY_CMD reads 0x%x, expected 0x%x' % (label, readback, last_command))
    value = 0
    buffer = []
    for k in range(words):
        buffer.append(await env.read(regs.SPY_BUF(k), check=False))
        value |= (buffer[-1] or 0) << (32 * k)
    if expected and buffer != pattern:
        env.error('%s: row buffer changed' % label)
    if not expected and ram == 'input':
        crossing = model.spy_in_rows[row]
        if input_row_fields(value) != (crossing.hits, crossing.ident, int(crossing.sync),
                                       int(crossing.resync)):
            env.error('%s: row %d does not hold the crossing of pop %d' % (label, row, crossing.t))
    env.log.info('%s: pslverr %d' % (label, seen))
    return pop, last_command


@cocotb.test()
async def test_spy_command_after_freeze(dut):
    env = await bring_up(dut, 530, traffic_plan=light, round_trip=20, spread=4,
                         bank={'mode': 0x10, 'latency': 200})
    rng = random.Random(530)
    pops = []
    last_command = None
    for case in SPY_COMMAND_CASES:
        pop, last_command = await spy_command_case(env, rng, case, last_command)
        pops.append(pop)

    # every pop used is the cycle of its decision word minus L at the ports
    await env.cycles(200 + 20)
    leave = {x.t: cycle for cycle, _, x in env.words}
    assert all(leave.get(pop) == pop + 200 for pop in pops)
    env.assert_clean()


# =============================================================================
# DR-5 and DR-9 latency decreases
# =============================================================================

@cocotb.test()
async def test_dr5_dr9_latency_decrease(dut):
    # at L = 64 a candidate whose last reply lands within 48 cycles of the deadline
    # (40 engine cycles plus load and result) may time out
    env = await bring_up(dut, 505, traffic_plan=light, round_trip=16, spread=4, margin=48)
    expected = 0
    for before, after in ((200, 195), (195, 185), (185, 170), (170, 511)):
        await env.cycles(10 * 60)
        await env.commit(latency=after)
        await env.wait_commit_applied()
        expected += max(0, (before - after) // 10)
        await env.cycles(10 * 60)
        assert env.model.counters['discarded'] == expected, (before, after)

    # 511 to 64 with a flag error inside the 44-crossing gap
    await env.cycles(10 * 60)
    pop = env.model.next_pop
    serial = env.lanes.serial_at(pop) + 20
    env.lanes.faults[(45, serial)] = 'flip0'
    await env.commit(latency=64)
    await env.wait_commit_applied()
    await env.cycles(10 * 400)
    env.log.info('discarded %d recoveries %d' % (env.model.counters['discarded'],
                                                 env.model.counters['recovery']))
    assert env.model.counters['recovery'] == 1
    assert count_words(env, lambda x: flagged(x, SYNC)) == 0
    env.assert_clean()


# =============================================================================
# DR-6 faults around the restart marker
# =============================================================================

async def faults_around_marker(dut, seed, skew, bound):
    phases = [random.Random(seed + lane).randint(0, skew) for lane in range(56)]
    phases[3] = 0
    phases[50] = skew
    env = await bring_up(dut, seed, traffic_plan=light, round_trip=20, spread=4, phases=phases,
                         skew=skew)
    losses = []
    for index, (fault, offset, lane) in enumerate((('drop', -1, 50), ('drop', 0, 3),
                                                   ('drop', 1, 50), ('dup', -1, 3),
                                                   ('flip1', 0, 50), ('flip0', 1, 3))):
        marker = (env.lanes.next_serial // 128 + 1) * 128
        env.lanes.faults[(lane, marker + offset)] = fault
        words_before = len(env.words)
        await env.until(10 * (marker + 300))
        new = env.words[words_before:]
        errors = [(c, x) for c, _, x in new if flagged(x, SYNC)]
        restarts = [(c, x) for c, _, x in new if flagged(x, RESYNC)]
        assert errors and restarts, 'fault %s at marker%+d gave no recovery' % (fault, offset)
        lost = max(0, (restarts[0][0] - errors[0][0] + 5) // 10 - 1)
        losses.append(lost)
        env.log.info('%s at marker%+d on lane %d: %d crossings lost' % (fault, offset, lane, lost))
    env.assert_clean()
    assert max(losses) <= bound, 'recovery lost %d crossings' % max(losses)


@cocotb.test()
async def test_dr6_faults_around_marker(dut):
    # phases within 136 cycles and jitter of 2 keep every crossing within 140
    await faults_around_marker(dut, 506, 136, 128)


@cocotb.test()
async def test_dr6_faults_around_marker_max_skew(dut):
    # the full skew of 150 cycles, where a duplicate on the leading lane may cost 141
    await faults_around_marker(dut, 516, 146, 141)


@cocotb.test()
async def test_restart_seven_cycles_after_error(dut):
    # no jitter, lane 50 last; lane 3 loses word R - 1 and lane 50's marker comes
    # three cycles early, so every head is a marker two cycles after the error pop
    # and the restart pop waits for the ten-cycle spacing
    phases = [40] * 56
    phases[3] = 0
    phases[50] = 100
    env = await bring_up(dut, 528, traffic_plan=light, round_trip=20, spread=4, phases=phases,
                         jitter=0)
    marker = (env.lanes.next_serial // 128 + 1) * 128
    env.lanes.faults[(3, marker - 1)] = 'drop'
    env.lanes.faults[(50, marker)] = ('early', 3)
    await env.until(10 * (marker + 60))
    words = [(c, x) for c, _, x in env.words]
    errors = [(c, x) for c, x in words if flagged(x, SYNC)]
    restarts = [(c, x) for c, x in words if flagged(x, RESYNC) and errors and c > errors[0][0]]
    assert errors and restarts
    env.log.info('error pop %d, restart pop %d' % (errors[0][1].t, restarts[0][1].t))
    assert restarts[0][1].t - errors[0][1].t == 10
    env.assert_clean()


# =============================================================================
# DR-7 restart after injection waits for closed identifiers
# =============================================================================

async def write_input_rows(env, rows):
    rng = random.Random(507)
    for row in rows:
        hits = 0
        for _ in range(rng.randint(0, 2)):
            seed = rng.randrange(224)
            for station in range(4):
                hits |= 1 << (224 * station + seed)
        for k in range(env.regs.SPY_IN_WORDS):
            await env.write(env.regs.SPY_BUF(k), (hits >> (32 * k)) & 0xFFFFFFFF)
        await env.write(env.regs.SPY_CMD, env.regs.SPY_CMD_WRITE | row)


@cocotb.test()
async def test_dr7_leave_injection(dut):
    env = await bring_up(dut, 507, traffic_plan=light, round_trip=20, spread=4)
    await env.enable(False)
    await env.drain()
    await write_input_rows(env, range(128))
    for injected in (4, 60, 9):
        # enter injection so that the front end's next marker comes a few crossings
        # after the exit, while the injected identifiers are still open
        marker = (env.lanes.serial_at(env.cycle) // 128 + 1) * 128
        await env.until(10 * (marker - injected - 6))
        await env.commit(mode=OP_INJECT << 4)
        await env.wait_commit_applied()
        if not env.model.enable:
            await env.enable(True)
        await env.cycles(10 * injected)
        await env.commit(mode=0)
        await env.wait_commit_applied()
        for _ in range(4000):
            if env.model.state == 'read':
                break
            await env.cycles(1)
        await env.wait_resync(limit=4000)
    await env.cycles(10 * 100)
    blocked = env.model.counters.get('restart_blocked', 0)
    env.log.info('restarts blocked by open identifiers: %d' % blocked)
    assert count_words(env, lambda x: x.injected) > 10 and blocked >= 1
    env.assert_clean()


# =============================================================================
# DR-8 late replies and held requests
# =============================================================================

@cocotb.test()
async def test_dr8_request_held_past_deadline(dut):
    env = await bring_up(dut, 508, traffic_plan=directed_plan([central_seeds(1, 30)], every=8),
                         round_trip=20, spread=4, bank={'latency': 100})
    await env.cycles(10 * 16)
    held = []

    def hook(cycle):
        if held or env.model.state != 'read':
            return
        for crossing in env.model.crossings[-2:]:
            if crossing.n and crossing.t + 5 > cycle - 1:
                env.responder.hold[6] = (cycle, crossing.deadline + 12)
                held.append(crossing)
                return
    env.cycle_hooks.append(hook)
    await env.cycles(10 * 40)
    assert held
    crossing = held[0]
    assert flagged(crossing, TIMEOUT) and flagged(crossing, MISSING)
    later = [x for x in released(env) if x.t > crossing.t]
    assert any(flagged(x, LATE) for x in later[:8])
    env.assert_clean()


# =============================================================================
# DR-10 largest field registers and offset range
# =============================================================================

def far_m1_pad(geom, seed, left):
    """Only the M1 pad at one edge of the largest M1 field is hit."""
    geo = geom.geo[seed]
    r3 = geo[0]
    x3, y3, row = vmt_algo.pad_centre(geo, 4, False)
    x2 = vmt_algo.pad_centre(geo, 8 + 16 * row, True)[0]
    target = 9 * x2 - 7 * x3
    best = None
    for sector in geom.m1win[seed]:
        if sector == 0xFF:
            continue
        for bit in range(32):
            x, y, _ = vmt_algo.pad_centre(geom.geo[sector], bit, True)
            if abs(2 * x - target) <= 2 * 31 * (1 << r3) and abs(y - y3) <= 7 * (1 << r3):
                key = x if left else -x
                if best is None or key < best[0]:
                    best = (key, sector, bit)

    def fill(event, rng):
        event.add('M3', seed, 1 << 4)
        event.add('M4', seed, 1 << 4)
        event.add('M5', seed, 1 << 4)
        event.add('M2', seed, 1 << (8 + 16 * row))
        if best:
            event.add('M1', best[1], 1 << best[2])
    return fill


@cocotb.test()
async def test_dr10_offset_range(dut):
    geom = vmt_geometry.generate(random.Random(510))
    fills = [far_m1_pad(geom, s, left) for s in range(0, 224, 7) for left in (True, False)]
    env = await bring_up(dut, 510, geometry=geom, traffic_plan=directed_plan(fills, every=2),
                         round_trip=20, spread=4, bank={'foi_x': FOI_X_MAX, 'foi_y': FOI_Y_MAX})
    await env.cycles(10 * 2 * len(fills) + 3000)
    tracks = count_words(env, lambda x: x.ntracks > 0)
    env.log.info('crossings with a far M1 track: %d' % tracks)
    assert tracks > 10
    env.assert_clean()


# =============================================================================
# DR-11 three adjacent worst-case crossings
# =============================================================================

@cocotb.test()
async def test_dr11_three_worst_case_crossings(dut):
    def plan(n):
        if n % 40 in (0, 1, 2):
            return {'worst': 12}
        if n % 40 in (20, 25):
            return {'muons': (1, 1)}
        return {'empty': True}
    # the worst-case crossings may time out, the single candidates after them must not
    env = await bring_up(dut, 511, traffic_plan=plan, round_trip=24, spread=0,
                         bank={'latency': 200}, loose_rule=lambda crossing: crossing.count >= 12)
    await env.cycles(10 * 40 * 6)
    worst = [(word, x) for _, word, x in env.words if x.n == 12]
    rejected = [x.ident for word, x in worst if word >> 24 & 0x0F]
    env.log.info('worst-case crossings %d, rejected %s' % (len(worst), rejected))
    singles = [word for _, word, x in env.words if x.n == 1]
    assert worst and singles and not any(word >> (24 + TIMEOUT) & 1 for word in singles)
    env.assert_clean()


# =============================================================================
# Alignment and capacity cases
# =============================================================================

@cocotb.test()
async def test_false_marker_four_before(dut):
    env = await bring_up(dut, 521, traffic_plan=light, round_trip=20, spread=4)
    marker = (env.lanes.next_serial // 128 + 1) * 128
    env.lanes.faults[(17, marker - 4)] = 'flip1'
    await env.until(10 * (marker + 250))
    words = released(env)
    errors = [k for k, x in enumerate(words) if flagged(x, SYNC)]
    assert len(errors) == 1 and words[errors[0] + 1].ident == 0
    assert flagged(words[errors[0] + 1], RESYNC)
    assert len(words) - errors[0] > 150
    env.assert_clean()


@cocotb.test()
async def test_recovery_in_latency_gap(dut):
    env = await bring_up(dut, 522, traffic_plan=light, round_trip=16, spread=4,
                         bank={'latency': 511}, margin=48)
    await env.cycles(10 * 80)
    pop = env.model.next_pop
    env.lanes.faults[(9, env.lanes.serial_at(pop) + 25)] = 'drop'
    await env.commit(latency=64)
    await env.wait_commit_applied()
    await env.cycles(10 * 300)
    assert env.model.counters['discarded'] >= 30 and env.model.counters['recovery'] == 1
    env.assert_clean()


@cocotb.test()
async def test_worst_pair_then_singles(dut):
    def plan(n):
        if n % 30 in (0, 1):
            return {'worst': 12}
        if n % 30 < 14:
            return {'muons': (1, 1)}
        return {'empty': True}
    env = await bring_up(dut, 523, traffic_plan=plan, round_trip=24, spread=0,
                         bank={'latency': 200})
    await env.cycles(10 * 30 * 4)
    assert env.stats['busy'] == 0 and env.stats['timeout'] == 0
    assert count_words(env, lambda x: x.n == 12) >= 6
    env.assert_clean()


@cocotb.test()
async def test_target2_traffic(dut):
    env = await bring_up(dut, 524, traffic_plan=worst_pairs, round_trip=24, spread=0,
                         bank={'latency': 200})
    await env.cycles(10 * 400)
    assert env.stats['busy'] == 0 and env.stats['timeout'] == 0
    assert count_words(env, lambda x: x.n == 12) >= 20
    env.assert_clean()


@cocotb.test()
async def test_jitter_never_sync(dut):
    env = await bring_up(dut, 526, traffic_plan=light, round_trip=20, spread=4, skew=140,
                         jitter=2)
    await env.cycles(10 * 1500)
    assert env.stats['sync'] == 0 and env.stats['words'] > 1400
    env.assert_clean()


# =============================================================================
# Link faults
# =============================================================================

@cocotb.test()
async def test_silent_lane_and_counter_restart(dut):
    env = await bring_up(dut, 527, traffic_plan=light, round_trip=20, spread=4)

    # one lane silent for 30 crossings
    first = env.lanes.next_serial + 5
    env.lanes.silent[12] = (first, first + 29)
    await env.until(10 * (first + 400))
    assert env.stats['sync'] >= 1 and env.stats['resync'] >= 2

    # the whole front end restarts its counter at the restart identifier
    serial = env.lanes.next_serial + 30
    env.front_end.restart(serial, env.front_end.restart_id)
    sync_before = env.stats['sync']
    await env.until(10 * (serial + 300))
    assert env.stats['sync'] > sync_before

    # one lane's counter runs two ahead
    serial = env.lanes.next_serial + 30
    env.lanes.lane_shift[40] = [(serial, 2)]
    await env.until(10 * (serial + 100))
    words = released(env)
    errors = [x for x in words if flagged(x, SYNC)]
    env.log.info('SYNC words at identifiers %s' % [x.ident for x in errors])
    env.assert_clean()


# =============================================================================
# Commit and pT swap at the first injected pop
# =============================================================================

ALL_PADS = 0xFFFFFFFF
INJECT_ROWS = 6
ENABLE, COMMIT, LUT_SWAP = 1, 2, 4


def own_sectors_fill(geom, seed):
    """Event filler: every pad of the seed's own sectors and of its central M1 window."""
    def fill(event, rng):
        for station in ('M2', 'M3', 'M4', 'M5'):
            event.add(station, seed, ALL_PADS)
        for sector in geom.m1win[seed]:
            if sector != 0xFF:
                event.add('M1', sector, ALL_PADS)
    return fill


def own_sectors_pt(geom, seed, table):
    """pt1, pt2 and the best track's pT index of the seed with every pad hit."""
    cand = vmt_algo.Cand(seed, seed, seed, seed, vmt_algo.SIDE_CENTRAL)
    window = dict(vmt_algo.m1_window(geom, cand))
    pads = {'m1': [ALL_PADS if j in window else None for j in range(4)],
            'm2': ALL_PADS, 'm3': 0xFFFF, 'm4': 0xFFFF, 'm5': 0xFFFF}
    bank = Bank()
    steps = [step for step in vmt_algo.track_detail(geom, cand, pads, bank.foi_x, bank.foi_y,
                                                    table) if step['track']]
    if not steps:
        return None
    values = sorted((step['pt'] for step in steps), reverse=True) + [0]
    return values[0], values[1], max(steps, key=lambda step: step['pt'])['index']


def with_pt_word(table, address, data):
    table = list(table)
    for k in range(4):
        table[4 * address + k] = (data >> (8 * k)) & 0xFF
    return table


async def injection_bench(dut, seed, restart_id, muon_rows, rows=()):
    """Idle with OPMODE inject and RESTART_ID in the active bank and pT bank 0 active.

    The pT banks hold values in disjoint ranges, and input spy rows restart_id + k
    for k in muon_rows hold one seed with M2 to M5 hit in its own sector.
    """
    geom = vmt_geometry.generate(random.Random(seed))
    muon = next(s for s in range(224) if own_sectors_pt(geom, s, [1] * 4096))
    env = Env(dut, seed, geometry=geom, round_trip=20, spread=4,
              traffic_plan=lambda n: {'custom': own_sectors_fill(geom, muon)})
    await env.start()
    rng = random.Random(seed)
    tables = ([rng.randrange(1, 128) for _ in range(4096)],
              [rng.randrange(128, 255) for _ in range(4096)])
    await env.setup(pt_table=tables[1])
    await env.program_pt(tables[0])
    await env.lut_swap()
    await env.wait_commit_applied()
    assert env.model.lut_active == 0 and not env.model.enable and not env.model.freeze

    # input rows go in while the active bank is not inject, which holds the spy RAM
    hits = sum(1 << (224 * station + muon) for station in range(4))
    muon_ids = {(restart_id + k) % 128 for k in muon_rows}
    for row in sorted({(restart_id + k) % 128 for k in range(INJECT_ROWS)} | set(rows)):
        value = hits if row in muon_ids else 0
        for k in range(env.regs.SPY_IN_WORDS):
            await env.write(env.regs.SPY_BUF(k), (value >> (32 * k)) & 0xFFFFFFFF)
        await env.write(env.regs.SPY_CMD, env.regs.SPY_CMD_WRITE | row)
    await env.commit(mode=OP_INJECT << 4, restart_id=restart_id)
    await env.wait_commit_applied()
    cands = vmt_algo.identify(hits, geom, 0, 12)[0]
    assert [(c.seed, c.m2, c.m4, c.m5, c.side) for c in cands] == [(muon, muon, muon, muon, 0)]
    return env, geom, muon, tables


async def timed_accesses(env, accesses):
    """Accesses (access cycle, write, address, data), each set up in the cycle before."""
    items = {}

    def hook(cycle):
        for access, write, addr, data in accesses:
            if cycle == access - 1:
                items[access] = env.apb.submit(write, addr, data)
    env.cycle_hooks.append(hook)
    await env.until(max(access for access, _, _, _ in accesses) + 1)
    for item in items.values():
        await item['done'].wait()
    env.cycle_hooks.remove(hook)
    for access, _, addr, _ in accesses:
        item = items[access]
        assert (item['setup'], item['cycle']) == (access - 1, access), \
            'access to 0x%04x in cycle %d, wanted %d' % (addr, item['cycle'], access)
    return items


def refusal(items, access, refused, why):
    """One access's PSLVERR as the rule gives it, which the model must predict too."""
    item = items[access]
    assert item['expected'][0] is not None and bool(item['expected'][0]) == refused, \
        'model predicts pslverr %s for the %s' % (item['expected'][0], why)
    assert bool(item['slverr']) == refused, 'pslverr %s for the %s' % (item['slverr'], why)


async def stop_and_drain(env, last_pop):
    """ENABLE clear after the crossings of interest, then every word out."""
    await env.until(last_pop + 5)
    await env.enable(False)
    await env.drain()


def word_at_pop(env, pop):
    """The design's word of the crossing popped in cycle pop, which left at pop + L."""
    found = [(cycle, word, crossing) for cycle, word, crossing in env.words if crossing.t == pop]
    assert len(found) == 1, 'no word for the pop in cycle %d' % pop
    cycle, word, crossing = found[0]
    assert cycle == pop + crossing.cfg.latency
    return unpack_decision(word)


@cocotb.test()
async def test_lut_swap_before_first_injected_pop(dut):
    # LUT_SWAP in access cycle p - 1 waits for pop p + 10, so crossing R keeps
    # bank 0 and a pT write set up in p + 1 is refused
    restart_id = 37
    env, geom, muon, tables = await injection_bench(dut, 540, restart_id, muon_rows=(0, 1))
    regs = env.regs
    old = own_sectors_pt(geom, muon, tables[0])
    address = old[2] // 4
    written = own_sectors_pt(geom, muon, with_pt_word(tables[0], address, ALL_PADS))
    assert written[:2] != old[:2]

    enable = env.cycle + 10
    pop = enable + 11
    items = await timed_accesses(env, [(enable, True, regs.CTRL, ENABLE),
                                       (pop - 1, True, regs.CTRL, ENABLE | LUT_SWAP),
                                       (pop + 2, True, regs.PT(address), ALL_PADS)])
    await stop_and_drain(env, pop + 30)

    refusal(items, pop + 2, True, 'pT write set up in the cycle after the first injected pop')
    first = word_at_pop(env, pop)
    second = word_at_pop(env, pop + 10)
    env.log.info('crossing %d pT %d %d, bank 0 gives %s, the write would give %s'
                 % (first['id'], first['pt1'], first['pt2'], old[:2], written[:2]))
    assert first['id'] == restart_id and first['flags'] >> RESYNC & 1
    assert (first['pt1'], first['pt2']) == old[:2] != written[:2]
    assert (second['pt1'], second['pt2']) == own_sectors_pt(geom, muon, tables[1])[:2]
    env.assert_clean()


@cocotb.test()
async def test_lut_swap_in_injection_wait(dut):
    # LUT_SWAP in the wait applies to pop p, a pT write in the wait is refused, and
    # one set up in p + 1 goes to bank 0, which the next swap brings to pop p + 10
    restart_id = 100
    env, geom, muon, tables = await injection_bench(dut, 541, restart_id, muon_rows=(0, 1))
    regs = env.regs
    swapped = own_sectors_pt(geom, muon, tables[1])
    address = swapped[2] // 4
    rewritten = with_pt_word(tables[0], address, ALL_PADS)

    enable = env.cycle + 10
    pop = enable + 11
    items = await timed_accesses(env, [(enable, True, regs.CTRL, ENABLE),
                                       (enable + 4, True, regs.CTRL, ENABLE | LUT_SWAP),
                                       (enable + 7, True, regs.PT(address), 0),
                                       (pop + 2, True, regs.PT(address), ALL_PADS),
                                       (pop + 5, True, regs.CTRL, ENABLE | LUT_SWAP)])
    await stop_and_drain(env, pop + 30)

    refusal(items, enable + 7, True, 'pT write in the wait while LUT_SWAP_PENDING')
    refusal(items, pop + 2, False, 'pT write to the standby bank 0 after the swap')
    first = word_at_pop(env, pop)
    second = word_at_pop(env, pop + 10)
    assert first['id'] == restart_id
    assert (first['pt1'], first['pt2']) == swapped[:2]
    assert (second['pt1'], second['pt2']) == own_sectors_pt(geom, muon, rewritten)[:2]
    assert second['pt1'] == 255
    env.assert_clean()


async def commit_around_first_pop(dut, seed, offset):
    """COMMIT of PT_THRESHOLD 255 in access cycle p + offset of an injected start."""
    restart_id = 5
    env, geom, muon, tables = await injection_bench(dut, seed, restart_id, muon_rows=(0, 1))
    regs = env.regs
    pt1 = own_sectors_pt(geom, muon, tables[0])[0]
    assert 0 < pt1 < 255
    await env.write(regs.PT_THRESHOLD, 255)

    enable = env.cycle + 10
    pop = enable + 11
    items = await timed_accesses(env, [(enable, True, regs.CTRL, ENABLE),
                                       (pop + offset, True, regs.CTRL, ENABLE | COMMIT),
                                       (pop + offset + 3, True, regs.PT_THRESHOLD, 1),
                                       (pop + 12, True, regs.PT_THRESHOLD, 2)])
    await stop_and_drain(env, pop + 30)
    return env, items, pop


@cocotb.test()
async def test_commit_before_first_injected_pop(dut):
    # COMMIT in access cycle p - 1 applies to pop p + 10, and COMMIT_PENDING
    # refuses a shadow write set up in p + 1
    env, items, pop = await commit_around_first_pop(dut, 542, -1)
    refusal(items, pop + 2, True, 'shadow write set up after the first injected pop')
    refusal(items, pop + 12, False, 'shadow write after the commit applied')
    first = word_at_pop(env, pop)
    second = word_at_pop(env, pop + 10)
    assert first['decision'] == 1 and first['pt1'] > 0
    assert second['decision'] == 0 and second['pt1'] == first['pt1']
    env.assert_clean()


@cocotb.test()
async def test_commit_in_injection_wait(dut):
    # COMMIT in the wait applies to pop p, so crossing R already has PT_THRESHOLD 255
    env, items, pop = await commit_around_first_pop(dut, 543, -7)
    refusal(items, pop - 4, True, 'shadow write in the wait while COMMIT_PENDING')
    refusal(items, pop + 12, False, 'shadow write after the commit applied')
    first = word_at_pop(env, pop)
    assert first['decision'] == 0 and first['pt1'] > 0
    env.assert_clean()


@cocotb.test()
async def test_commit_with_enable_into_injection(dut):
    # ENABLE and COMMIT in one write from idle: the counter loads the old RESTART_ID
    # in the entry cycle, where the commit applies, so crossing 37 has the new bank
    old_id, new_id = 37, 90
    env, geom, muon, tables = await injection_bench(dut, 544, old_id, muon_rows=(0, 1),
                                                    rows=range(new_id, new_id + 2))
    regs = env.regs
    assert own_sectors_pt(geom, muon, tables[0])[0] < 255
    status = await env.read(regs.STATUS, check=False)
    await env.write(regs.RESTART_ID, new_id)
    await env.write(regs.PT_THRESHOLD, 255)

    enable = env.cycle + 10
    pop = enable + 11
    items = await timed_accesses(env, [(enable, True, regs.CTRL, ENABLE | COMMIT),
                                       (enable + 3, True, regs.PT_THRESHOLD, 1),
                                       (enable + 6, False, regs.STATUS, 0)])
    await stop_and_drain(env, pop + 30)

    refusal(items, enable + 3, False, 'shadow write after the commit of the entry cycle')
    waiting = items[enable + 6]['rdata']
    env.log.info('STATUS 0x%x before ENABLE, 0x%x in the wait' % (status, waiting))
    assert not waiting & regs.STATUS_COMMIT_PENDING and waiting & regs.STATUS_READING
    assert (waiting ^ status) & regs.STATUS_ACTIVE_BANK
    first = word_at_pop(env, pop)
    second = word_at_pop(env, pop + 10)
    assert first['id'] == old_id and first['flags'] >> RESYNC & 1
    assert first['decision'] == 0 and second['decision'] == 0 and first['pt1'] > 0
    env.assert_clean()


@cocotb.test()
async def test_commit_in_restart_wait(dut):
    # COMMIT in the first cycle of a first start's restart wait applies to the pop
    # after the restart pop, so the restart crossing keeps PT_THRESHOLD 0
    geom = vmt_geometry.generate(random.Random(545))
    muon = next(s for s in range(224) if own_sectors_pt(geom, s, [1] * 4096))
    env = Env(dut, 545, geometry=geom, round_trip=20, spread=4,
              traffic_plan=lambda n: {'custom': own_sectors_fill(geom, muon)})
    await env.start()
    rng = random.Random(545)
    await env.setup(pt_table=[rng.randrange(1, 255) for _ in range(4096)])
    await env.write(env.regs.PT_THRESHOLD, 255)
    model = env.model
    items = {}
    wait = {}

    # c is the first cycle with every head a marker, and the restart pop is c + 4
    def hook(cycle):
        if not wait and model.state == 'hunt' and all(
                fifo and is_marker(fifo[0], model.cfg.restart_id) for fifo in model.fifos):
            wait['c'] = cycle
            items['commit'] = env.apb.submit(True, env.regs.CTRL, ENABLE | COMMIT)
        if wait and cycle == wait['c'] + 5:
            items['shadow'] = env.apb.submit(True, env.regs.PT_THRESHOLD, 1)
    env.cycle_hooks.append(hook)
    await env.enable_when_quiet()
    while 'shadow' not in items:
        await env.cycles(10)
    await items['shadow']['done'].wait()
    env.cycle_hooks.remove(hook)
    restart = wait['c'] + 4
    await stop_and_drain(env, restart + 30)

    assert items['commit']['cycle'] == restart - 3 and items['shadow']['setup'] == restart + 1
    refusal(items, 'shadow', True, 'shadow write set up after the restart pop')
    first = word_at_pop(env, restart)
    second = word_at_pop(env, restart + 10)
    assert first['flags'] >> RESYNC & 1 and first['decision'] == 1
    assert second['decision'] == 0 and second['pt1'] == first['pt1'] > 0
    env.assert_clean()
