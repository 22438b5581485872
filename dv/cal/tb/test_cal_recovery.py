# =============================================================================
# test_cal_recovery.py
# Sync faults, recovery and restart at the largest skew
# =============================================================================

import random

import cocotb

from cal_env import (CROSSING, EG_LOST, JET_LOST, MAX_SKEW, RESYNC, SATURATED, SUM_OVF, SYNC,
                     bring_up, crossings_param, decode_frame, spread_phases)
from cal_towers import NUM_LANES, random_plan

TARGET_CROSSINGS = 20000
LOSS_LIMIT       = 128
LEAD_DEPTH       = 8
RESULT_FLAGS     = (1 << SATURATED) | (1 << EG_LOST) | (1 << JET_LOST) | (1 << SUM_OVF)


# =============================================================================
# Faults and their recoveries
# =============================================================================

def apply_fault(env, kind, lane, serial, role):
    """Puts one fault on a lane, starting at crossing serial."""
    lanes = env.lanes
    if kind in ('flip0', 'flip1', 'drop', 'dup'):
        lanes.add_fault(lane, serial, kind)
    elif kind == 'overflow':
        lanes.add_fault(lane, serial, ('burst', 2 if role == 'leading' else 9))
    elif kind == 'empty':
        for missing in range(serial, serial + (9 if role == 'leading' else 1)):
            lanes.add_fault(lane, missing, 'drop')
    else:
        raise ValueError(kind)


def sync_frame_problem(fields):
    if fields['flags'] & RESULT_FLAGS:
        return 'result flags set'
    if fields['eg_count'] or fields['jet_cnt'] or fields['et'] or fields['ht']:
        return 'counts or sums not zero'
    if fields['ex'] or fields['ey']:
        return 'ex or ey not zero'
    if any(slot['et'] or slot['valid'] for slot in fields['eg'] + fields['jets']):
        return 'slots not empty'
    return None


def recovery_after(env, serial):
    """First SYNC frame from serial on, the restart frame after it and the crossings lost.

    A fault on a leading lane is seen at the pop of a crossing up to eight crossings
    older, because that lane already holds the fault when the older crossing is popped.
    """
    serial -= LEAD_DEPTH
    frames = [frame for frame in env.frames
              if env.frame_serial(frame) is not None and env.frame_serial(frame) >= serial]
    for index, frame in enumerate(frames):
        if (decode_frame(frame['beats'])['flags'] >> SYNC) & 1:
            break
    else:
        return None
    for later_index in range(index + 1, len(frames)):
        flags = decode_frame(frames[later_index]['beats'])['flags']
        if (flags >> RESYNC) & 1 and not (flags >> SYNC) & 1:
            restart = frames[later_index]
            between = later_index - index - 1
            loss = env.frame_serial(restart) - env.frame_serial(frame) - 1 - between
            return {'sync': frame, 'restart': restart, 'loss': loss,
                    'sync_serial': env.frame_serial(frame),
                    'restart_serial': env.frame_serial(restart)}
    return {'sync': frame, 'restart': None, 'loss': None,
            'sync_serial': env.frame_serial(frame), 'restart_serial': None}


async def wait_recovery(env, serial, limit_crossings=300):
    for _ in range(limit_crossings):
        await env.cycles(CROSSING)
        found = recovery_after(env, serial)
        if found and found['restart'] is not None:
            return found
    return recovery_after(env, serial)


def judge(env, kind, role, lane, serial, found):
    """Checks one recovery and returns its line for the log."""
    name = '%s on %s lane %d at crossing %d (id %d)' % (kind, role, lane, serial,
                                                         env.front_end.fe_id(serial))
    if found is None:
        env.error('%s: no SYNC frame' % name)
        return name + ': no SYNC frame'
    sync = decode_frame(found['sync']['beats'])
    problem = sync_frame_problem(sync)
    if problem:
        env.error('%s: SYNC frame id %d has %s' % (name, sync['id'], problem))
    if kind in ('flip0', 'flip1') and found['sync_serial'] != serial:
        env.error('%s: SYNC reported in id %d' % (name, sync['id']))
    if found['restart'] is None:
        env.error('%s: no restart after SYNC id %d' % (name, sync['id']))
        return name + ': SYNC id %d, no restart' % sync['id']
    restart = decode_frame(found['restart']['beats'])
    if restart['id'] != env.front_end.restart_id:
        env.error('%s: restart frame id %d, RESTART_ID %d'
                  % (name, restart['id'], env.front_end.restart_id))
    if found['loss'] > LOSS_LIMIT:
        env.error('%s: recovery lost %d crossings' % (name, found['loss']))
    return name + ': SYNC id %d, restart id %d with RESYNC, %d crossings lost' % (
        sync['id'], restart['id'], found['loss'])


async def lead_and_lag(dut, seed, kind):
    phases, lead, lag = spread_phases(seed)
    env = await bring_up(dut, seed, latency=150, phases=phases,
                         plan=random_plan(full=0.01, empty=0.05))
    lines = []
    for role, lane in (('leading', lead), ('lagging', lag)):
        serial = env.lanes.next_serial + 5
        apply_fault(env, kind, lane, serial, role)
        found = await wait_recovery(env, serial)
        lines.append(judge(env, kind, role, lane, serial, found))
        await env.wait_frames(3)
    for line in lines:
        env.log.info(line)
    env.assert_clean()


@cocotb.test()
async def test_flag0_flip(dut):
    await lead_and_lag(dut, 4101, 'flip0')


@cocotb.test()
async def test_flag1_flip(dut):
    await lead_and_lag(dut, 4102, 'flip1')


@cocotb.test()
async def test_dropped_word(dut):
    await lead_and_lag(dut, 4103, 'drop')


@cocotb.test()
async def test_duplicated_word(dut):
    await lead_and_lag(dut, 4104, 'dup')


@cocotb.test()
async def test_overflow(dut):
    await lead_and_lag(dut, 4105, 'overflow')


@cocotb.test()
async def test_empty_lane_at_read(dut):
    await lead_and_lag(dut, 4106, 'empty')


# =============================================================================
# Restart at RESTART_ID
# =============================================================================

@cocotb.test()
async def test_restart_at_restart_id(dut):
    """The crossing before the marker fails, so the restart follows at once."""
    phases, lead, lag = spread_phases(4201)
    env = await bring_up(dut, 4201, latency=100, restart_id=77, phases=phases)
    lines = []
    for lane in (lead, lag, 20):
        marker = env.front_end.serial_of(77, env.lanes.next_serial + 3)
        apply_fault(env, 'flip0', lane, marker - 1, 'leading')
        found = await wait_recovery(env, marker - 1)
        lines.append(judge(env, 'flip0', 'the', lane, marker - 1, found))
        if found and found['loss'] is not None and found['loss'] != 0:
            env.error('restart right after the SYNC crossing lost %d crossings' % found['loss'])
    for line in lines:
        env.log.info(line)
    env.assert_clean()


@cocotb.test()
async def test_dup_before_marker_restart_loop(dut):
    """A duplicate ahead of the marker fails the restart pop, which must not keep markers."""
    seed = 4202
    restart_id = 45
    rng = random.Random(seed)

    # lane 0 leads lane 35 by the whole skew, so lane 0 holds 8 words at every pop
    phases = [0] + [rng.randint(1, MAX_SKEW - 1) for _ in range(NUM_LANES - 2)] + [MAX_SKEW]
    env = await bring_up(dut, seed, latency=100, restart_id=restart_id, phases=phases,
                         jitter=0)
    marker = env.front_end.serial_of(restart_id, env.lanes.next_serial + 3)
    env.lanes.add_fault(NUM_LANES - 1, marker - 1, ('burst', 1))
    found = await wait_recovery(env, marker - 1)
    line = judge(env, 'dup', 'lagging', NUM_LANES - 1, marker - 1, found)

    # the pop of the marker and the restart pop after it both fail in the model
    pops = [pop for pop in env.model.pops if pop['sync']]
    seen = [(pop['ident'], pop['restart']) for pop in pops[:2]]
    if seen != [(restart_id, False), (restart_id, True)]:
        env.error('model error pops %s, expected the marker pop and a failed restart pop'
                  % seen)

    # at most 128 crossings without a good frame, then clean frames
    if found and found['restart'] is not None:
        gap = found['restart_serial'] - found['sync_serial']
        if gap > LOSS_LIMIT:
            env.error('first frame without SYNC %d crossings after the first SYNC frame' % gap)
        restart = env.frames.index(found['restart'])
        await env.wait_frames(20)
        for frame in env.frames[restart:]:
            if (decode_frame(frame['beats'])['flags'] >> SYNC) & 1:
                env.error('SYNC frame id %d after the restart' % (frame['beats'][0] & 0x7F))
        line += ', first frame without SYNC %d crossings after the first SYNC frame' % gap
    env.log.info(line)
    env.assert_clean()


# =============================================================================
# Target: own-frame report and recovery bound
# =============================================================================

@cocotb.test()
async def test_target_recovery(dut):
    crossings = crossings_param(TARGET_CROSSINGS)
    seed = 4301
    rng = random.Random(seed)
    phases, lead, lag = spread_phases(seed)
    env = await bring_up(dut, seed, latency=120, phases=phases,
                         plan=random_plan(full=0.01, empty=0.03))
    start = env.lanes.next_serial + 5
    end = start + crossings
    faults = []
    serial = start
    # single faults only, since an outage of several words may swallow a marker
    while serial < end - 300:
        kind = rng.choice(('flip0', 'flip1', 'flip0', 'flip1', 'drop', 'dup', 'overflow'))
        role = rng.choice(('leading', 'lagging', 'other'))
        lane = {'leading': lead, 'lagging': lag}.get(role, rng.randrange(NUM_LANES))
        apply_fault(env, kind, lane, serial, 'leading' if role == 'leading' else 'lagging')
        faults.append((serial, kind, role, lane))
        serial += rng.randint(280, 420)
    await env.until(env.lanes.serial_time(end) + 300)

    losses = []
    flag_faults = own = 0
    for index, (serial, kind, role, lane) in enumerate(faults):
        found = recovery_after(env, serial)
        if found and index + 1 < len(faults) and found['sync_serial'] >= faults[index + 1][0]:
            found = None
        judge(env, kind, role, lane, serial, found)
        if found and found['loss'] is not None:
            losses.append(found['loss'])
        if kind in ('flip0', 'flip1'):
            flag_faults += 1
            own += int(bool(found) and found['sync_serial'] == serial)
    env.log.info('TARGET recovery: %d crossings, %d frames, %d faults, %d flag faults of which %d '
                 'reported in their own frame, crossings lost per recovery max %d mean %.1f'
                 % (crossings, len(env.frames), len(faults), flag_faults, own,
                    max(losses, default=-1), sum(losses) / max(len(losses), 1)))
    assert faults and flag_faults and own == flag_faults
    assert len(losses) == len(faults) and max(losses) <= LOSS_LIMIT
    env.assert_clean()
