# =============================================================================
# test_cal_modes.py
# Latency changes, restarts, commits, enable and static writes
# =============================================================================

import random

import cocotb

from cal_env import RESYNC, SYNC, Regs, bring_up, decode_frame, random_config
from cal_towers import NUM_LANES, random_plan

BUSY = random_plan(full=0.02, empty=0.02, busy=0.5)


def frame_fields(env, frames=None):
    return [decode_frame(frame['beats']) for frame in (env.frames if frames is None else frames)]


def check_spacing(env):
    """Frames never overlap on the port."""
    starts = [frame['cycle'] for frame in env.frames]
    close = [(a, b) for a, b in zip(starts, starts[1:]) if b - a < 6]
    if close:
        env.error('frames %d cycles apart at %d' % (close[0][1] - close[0][0], close[0][1]))


async def commit_and_wait(env, config):
    await env.commit(config)
    await env.wait_commit(first=1)


def quiet_phases(seed, lead_jitter=None, lag_jitter=None):
    """Lead lane at 2, lag lane at 68 and every other lane well inside."""
    rng = random.Random(seed)
    phases = [rng.randint(4, 60) for _ in range(NUM_LANES)]
    lead, lag = rng.sample(range(NUM_LANES), 2)
    phases[lead] = 2
    phases[lag] = 68
    return phases, lead, lag


# =============================================================================
# CR-1 latency decreases and a restart in the discard window
# =============================================================================

DECREASES = ((200, 190), (200, 189), (200, 178), (200, 197), (200, 196), (200, 195),
             (80, 64), (200, 193), (200, 152), (200, 131), (200, 64), (511, 64))


@cocotb.test()
async def test_latency_decrease_every_digit(dut):
    env = await bring_up(dut, 5101, latency=200, plan=BUSY)
    digits = set()
    latency = 200
    for before, after in DECREASES:
        if latency != before:
            await commit_and_wait(env, {'LATENCY': before})
            await env.wait_frames(latency // 10 + 10)
        pops = len(env.model.pops)
        frames = len(env.frames)
        await commit_and_wait(env, {'LATENCY': after})
        await env.wait_frames(before // 10 + 10)
        latency = after
        new_pops = env.model.pops[pops:]
        discarded = sum(1 for pop in new_pops if not pop['kept'])
        resync = [fields['id'] for fields in frame_fields(env, env.frames[frames:])
                  if (fields['flags'] >> RESYNC) & 1]
        digits.add((before - after) % 10)
        env.log.info('latency %d to %d: %d crossings discarded, RESYNC on ids %s'
                     % (before, after, discarded, resync))
        if discarded > 45:
            env.error('latency %d to %d discarded %d crossings' % (before, after, discarded))
        if discarded and len(resync) != 1:
            env.error('latency %d to %d: %d RESYNC frames after the discards'
                      % (before, after, len(resync)))
    check_spacing(env)
    assert digits == set(range(10)), digits
    env.assert_clean()


@cocotb.test()
async def test_restart_in_discard_window(dut):
    restart_id = 40
    phases, lead, lag = quiet_phases(5102)
    env = await bring_up(dut, 5102, latency=511, restart_id=restart_id, phases=phases)

    # the marker comes ten crossings after the fault, inside the 45 discarded crossings
    while env.front_end.fe_id(env.lanes.next_serial + 12) != restart_id:
        await env.cycles(1)
    fault = env.lanes.next_serial + 1
    env.lanes.add_fault(lead, fault, 'flip0')
    pops = len(env.model.pops)
    await commit_and_wait(env, {'LATENCY': 64})
    await env.until(env.lanes.serial_time(fault + 80))
    new_pops = env.model.pops[pops:]
    restarts = [pop for pop in new_pops if pop['restart']]
    discarded = [pop for pop in new_pops if not pop['kept']]
    env.log.info('restart pops %s, %d discarded pops, sync pops %s'
                 % ([(pop['cycle'], pop['ident'], pop['kept']) for pop in restarts],
                    len(discarded), [pop['ident'] for pop in new_pops if pop['sync']]))
    assert restarts and not restarts[0]['kept'], 'the restart did not fall in the window'
    check_spacing(env)
    env.assert_clean()


# =============================================================================
# CR-2 restart at every offset of the slowest marker
# =============================================================================

# Offsets below five need the pop phase late and offsets above it early, and a
# restart only moves the phase later, so each group starts from a first start.
OFFSET_GROUPS = ((2, (1, 2, 3, 4)), (-2, (5, 6)), (-2, (7,)), (-2, (8,)), (-2, (9,)))


@cocotb.test()
async def test_restart_offsets(dut):
    restart_id = 90
    phases, lead, lag = quiet_phases(5201)
    marker_jitter = {}

    def lag_jitter(serial):
        value = marker_jitter.get(serial)
        return (value, value) if value is not None else (-2, 2)

    def prepare(env):
        marker_jitter[env.front_end.serial_of(restart_id, 0)] = OFFSET_GROUPS[0][0]
        env.lanes.lane_jitter[lag] = lag_jitter

    env = await bring_up(dut, 5201, latency=100, restart_id=restart_id, phases=phases,
                         prepare=prepare)
    seen = []
    for index, (start_jitter, offsets) in enumerate(OFFSET_GROUPS):
        if index:
            await env.enable(False)
            await env.wait_idle()
            marker = env.lanes.next_serial + 3
            env.front_end.restart(marker, restart_id)
            marker_jitter[marker] = start_jitter
            await env.enable(True)
            await env.wait_frames(3, limit=2000)
        phase_jitter = start_jitter
        for offset in offsets:
            jitter = phase_jitter + offset - 5

            # the front end restarts its counter, so the marker follows the failing crossing
            fault = env.lanes.next_serial + 2
            env.front_end.restart(fault, (restart_id - 1) % 128)
            env.lanes.add_fault(lead, fault, 'flip0')
            marker_jitter[fault + 1] = jitter
            pops = len(env.model.pops)
            await env.until(env.lanes.serial_time(fault + 1) + 68 + 250)
            new_pops = env.model.pops[pops:]
            sync = [pop for pop in new_pops if pop['sync']]
            restart = [pop for pop in new_pops if pop['restart']]
            if not sync or not restart:
                env.error('offset %d: sync pops %s, restart pops %s' % (offset, sync, restart))
                continue
            measured = env.lanes.arrival(fault + 1, lag) - sync[0]['cycle']
            gap = restart[0]['cycle'] - sync[0]['cycle']
            seen.append(measured)
            env.log.info('slowest marker %d cycles after the SYNC pop, restart pop %d cycles '
                         'after it' % (measured, gap))
            if gap < 10:
                env.error('restart pop %d cycles after the previous pop' % gap)
            if offset >= 5:
                phase_jitter = jitter
            await env.wait_frames(5)
    check_spacing(env)
    assert sorted(seen) == list(range(1, 10)), seen
    env.assert_clean()


# =============================================================================
# CR-8 restart at the largest skew
# =============================================================================

@cocotb.test()
async def test_restart_at_largest_skew(dut):
    phases, lead, lag = quiet_phases(5301)

    def prepare(env):
        env.lanes.lane_jitter[lead] = (-2, -2)
        env.lanes.lane_jitter[lag] = (2, 2)

    env = await bring_up(dut, 5301, latency=150, phases=phases, prepare=prepare)
    restarts = 1
    for fault_lane in (lag, lead):
        fault = env.lanes.next_serial + 3
        env.lanes.add_fault(fault_lane, fault, 'flip0')
        marker = env.front_end.serial_of(env.front_end.restart_id, fault + 1)
        await env.until(env.lanes.serial_time(marker) + 68 + 300)
        restarts += 1
    resync = [fields['id'] for fields in frame_fields(env) if (fields['flags'] >> RESYNC) & 1]
    sync = [fields['id'] for fields in frame_fields(env) if (fields['flags'] >> SYNC) & 1]
    spans = [env.lanes.arrival(serial, lag) - env.lanes.arrival(serial, lead)
             for serial in range(50, env.lanes.next_serial - 30)]
    env.log.info('skew %d to %d cycles, SYNC ids %s, RESYNC ids %s, hunting drops %d'
                 % (min(spans), max(spans), sync, resync, env.model.stats['markers_given_up']))
    assert max(spans) == 70 and min(spans) == 70
    assert len(resync) == restarts, 'restarts %s' % resync
    assert all(ident == env.front_end.restart_id for ident in resync)
    env.assert_clean()


# =============================================================================
# Commits, latency increase and identifier wrap
# =============================================================================

@cocotb.test()
async def test_commit_during_burst(dut):
    rng = random.Random(5401)
    env = await bring_up(dut, 5401, latency=160, plan=BUSY)
    commits = 6
    for _ in range(commits):
        await env.wait_frames(rng.randint(3, 12))
        config = random_config(rng, latency=160, restart_id=env.front_end.restart_id, wide=True)
        await commit_and_wait(env, config)
    await env.wait_frames(30)
    banks = [fields['bank'] for fields in frame_fields(env)]
    switches = sum(1 for a, b in zip(banks, banks[1:]) if a != b)
    env.log.info('%d commits, %d bank switches in %d frames' % (commits, switches, len(banks)))
    assert switches == commits
    env.assert_clean()


@cocotb.test()
async def test_latency_increase(dut):
    env = await bring_up(dut, 5501, latency=100, plan=BUSY)
    previous = 100
    for latency in (300, 64, 511):
        frames = len(env.frames)
        await commit_and_wait(env, {'LATENCY': latency})
        await env.wait_frames(previous // 10 + 20)
        previous = latency
        if latency == 64:
            continue
        resync = [fields['id'] for fields in frame_fields(env, env.frames[frames:])
                  if (fields['flags'] >> RESYNC) & 1]
        env.log.info('latency up to %d: %d frames, RESYNC on %s'
                     % (latency, len(env.frames) - frames, resync))
        assert not resync
    check_spacing(env)
    env.assert_clean()


@cocotb.test()
async def test_identifier_wrap(dut):
    env = await bring_up(dut, 5601, latency=80, restart_id=120)
    await env.wait_frames(20)
    ids = [fields['id'] for fields in frame_fields(env)]
    wraps = sum(1 for a, b in zip(ids, ids[1:]) if (a, b) == (127, 0))
    env.log.info('identifiers %s, %d wraps from 127 to 0' % (ids[:12], wraps))
    assert wraps == 1
    env.assert_clean()


# =============================================================================
# ENABLE cleared and static writes
# =============================================================================

@cocotb.test()
async def test_enable_cleared_in_flight(dut):
    """ENABLE cleared in every cycle of the pop rhythm, frames in flight still leave."""
    env = await bring_up(dut, 5701, latency=250, plan=BUSY)
    for offset in range(10):
        await env.wait_frames(3)
        pop = env.model.next_pop
        env.ctrl &= ~Regs.CTRL_ENABLE
        item = await env.access_at(pop + 10 + offset, True, Regs.CTRL, env.ctrl)
        access = item['cycle']
        last_pop = max(pop['cycle'] for pop in env.model.pops)
        in_flight = sum(1 for pop in env.model.pops if pop['kept'] and pop['cycle'] + 250 > access)
        await env.wait_idle()
        after = sum(1 for frame in env.frames if frame['cycle'] > access)
        late = [pop for pop in env.model.pops if pop['cycle'] > access]
        env.log.info('ENABLE cleared %d cycles after the last pop: %d crossings in flight, '
                     '%d frames after it' % (access - last_pop, in_flight, after))
        if late:
            env.error('pop at %d after ENABLE cleared at %d' % (late[0]['cycle'], access))
        if after != in_flight:
            env.error('%d frames after ENABLE cleared, %d in flight' % (after, in_flight))
        first = len(env.frames)
        await env.enable(True)
        await env.wait_frames(1, limit=3000)
        head = decode_frame(env.frames[first]['beats'])
        if not (head['flags'] >> RESYNC) & 1:
            env.error('first frame after ENABLE without RESYNC')
    env.assert_clean()


@cocotb.test()
async def test_static_write_while_busy(dut):
    env = await bring_up(dut, 5801, latency=120)
    for address in (Regs.LANE_EN0, Regs.LANE_EN1, Regs.MASK(0), Regs.MASK(9), Regs.MASK(17)):
        await env.write_expect(address, 0x5, slverr=True)
    lanes = await env.read(Regs.LANE_EN0)
    mask = await env.read(Regs.MASK(9))
    assert lanes == 0xFFFFFFFF and mask == 0, 'refused writes took effect'

    # still refused while frames are in flight after ENABLE is cleared
    await env.enable(False)
    await env.write_expect(Regs.MASK(3), 0x1, slverr=True)
    await env.wait_idle()
    await env.write_expect(Regs.MASK(3), 0x1, slverr=False)
    await env.write_expect(Regs.LANE_EN1, 0xF, slverr=False)
    assert await env.read(Regs.MASK(3)) == 1
    env.assert_clean()
