# =============================================================================
# test_cal_points.py
# Directed crossings for the cover points of the test plan
# =============================================================================

import random

import cocotb

from cal_env import (CROSSING, EG_LOST, INJECTED, JET_LOST, LANE_OFF, Regs, bring_up,
                     decode_frame, random_config)
from cal_towers import CORE_LANES, NUM_LANES, Towers, lane_words, put, random_plan

QUIET = {'empty': True}
SEEDS = {'EG_SEED': 8, 'EG_HOE': 16, 'EG_ISO': 100, 'JET_SEED': 10}


def directed_plan(fills, every=2):
    """Crossing n with n % every == 0 takes the next fill in turn, the others are quiet."""
    def plan(serial):
        if serial % every:
            return QUIET
        return {'custom': fills[(serial // every) % len(fills)]}
    return plan


def decoded(env, frames=None):
    return [decode_frame(frame['beats']) for frame in (env.frames if frames is None else frames)]


# =============================================================================
# Tie directions
# =============================================================================

# Each e/gamma pattern makes anchor A equal to its neighbour B and larger than
# every other neighbour of either, so the tie rule alone picks A, the earlier of
# the two in raster order. Entries: towers (i, j, E), anchor A, its ET.
EG_TIES = (
    # B right of A
    (((6, 7, 30), (7, 7, 30)), (6, 6), 60),
    # B below A
    (((7, 14, 35), (7, 15, 35)), (6, 14), 70),
    # B below and right of A, sharing one tower
    (((14, 7, 45), (13, 6, 20), (15, 8, 20)), (13, 6), 65),
    # B below and left of A, sharing one tower
    (((14, 15, 50), (13, 16, 25), (15, 14, 25)), (13, 15), 75),
)

# Each jet pattern puts equal energy in one tower of block C and of its
# neighbour N, with every other block empty, so C, the earlier, is the jet.
# Entries: towers (i, j, E), block C, jet ET.
JET_TIES = (
    # N right of C
    (((6, 6, 30), (6, 8, 30)), (3, 3), 60),
    # N below C
    (((6, 14, 40), (8, 14, 40)), (3, 7), 80),
    # N below and right of C
    (((14, 6, 50), (16, 8, 50)), (7, 3), 100),
    # N below and left of C
    (((14, 14, 60), (16, 12, 60)), (7, 7), 120),
)


def tie_fill(patterns):
    def fill(grid, rng):
        for towers, _, _ in patterns:
            for i, j, energy in towers:
                put(grid, i, j, energy, 0)
    return fill


@cocotb.test()
async def test_tie_directions(dut):
    """Equal neighbours in all eight positions of both finders."""
    env = await bring_up(dut, 8101, latency=90,
                         plan=directed_plan((tie_fill(EG_TIES), tie_fill(JET_TIES))),
                         config=SEEDS)
    await env.wait_frames(24)

    eg_expected = sorted((et, a - 4, b - 4) for _, (a, b), et in EG_TIES)
    jet_expected = sorted((et, a - 2, b - 2) for _, (a, b), et in JET_TIES)
    eg_seen = jet_seen = 0
    for fields in decoded(env):
        eg = sorted((s['et'], s['eta'], s['phi']) for s in fields['eg'] if s['valid'])
        jets = sorted((s['et'], s['eta'], s['phi']) for s in fields['jets'] if s['valid'])
        if fields['eg_count'] == 4 and eg == eg_expected:
            eg_seen += 1
        if fields['jet_cnt'] == 4 and jets == jet_expected:
            jet_seen += 1
    env.log.info('ties: %d frames, e/g pattern won by the earlier anchor %d times, '
                 'jet pattern by the earlier block %d times' % (len(env.frames), eg_seen, jet_seen))
    assert eg_seen >= 4 and jet_seen >= 4, 'e/g %d, jets %d' % (eg_seen, jet_seen)
    env.assert_clean()


# =============================================================================
# Four and five candidates
# =============================================================================

# single towers three tower blocks apart: one e/gamma anchor and one jet each
LONE_TOWERS = ((5, 5, 20), (5, 11, 30), (5, 17, 40), (11, 5, 50), (11, 11, 60))


def lone_fill(count):
    def fill(grid, rng):
        for i, j, energy in LONE_TOWERS[:count]:
            put(grid, i, j, energy, 0)
    return fill


@cocotb.test()
async def test_lost_at_five(dut):
    """EG_LOST and JET_LOST set at five candidates and clear at four."""
    env = await bring_up(dut, 8201, latency=110,
                         plan=directed_plan((lone_fill(5), lone_fill(4))), config=SEEDS)
    await env.wait_frames(24)

    counts = {}
    for fields in decoded(env):
        key = (fields['eg_count'], fields['jet_cnt'],
               (fields['flags'] >> EG_LOST) & 1, (fields['flags'] >> JET_LOST) & 1)
        counts[key] = counts.get(key, 0) + 1
    env.log.info('counts and flags seen %s' % counts)
    assert counts.get((5, 5, 1, 1), 0) >= 4, 'five candidates with both flags too rare'
    assert counts.get((4, 4, 0, 0), 0) >= 4, 'four candidates without flags too rare'
    env.assert_clean()


# =============================================================================
# Operating modes
# =============================================================================

async def fill_input_rows(env, seed):
    rng = random.Random(seed)
    towers = Towers(seed, random_plan(full=0.1, empty=0.1, busy=0.4))
    for row in range(16):
        words = lane_words(towers.grid(row))
        for lane in range(NUM_LANES):
            word = words[lane] | (rng.getrandbits(2) << 256)
            for k in range(8):
                await env.write(Regs.SPY_BUF(k), (word >> (32 * k)) & 0xFFFFFFFF)
            await env.write(Regs.SPY_BUF(8), word >> 256)
            item = await env.write(Regs.SPY_CMD, Regs.SPY_WRITE | row | (lane << 8), check=False)
            if item['slverr']:
                env.error('input row %d lane %d write refused' % (row, lane))


async def switch_mode(env, config, mode):
    config['MODE'] = mode
    start = len(env.frames)
    await env.commit(config)
    await env.wait_commit(first=1)
    return start


async def leave_injection(env, config, mode):
    """Commit a mode other than inject, then send the marker for the restart."""
    start = await switch_mode(env, config, mode)
    env.front_end.restart(env.lanes.next_serial + 2, env.front_end.restart_id)
    for _ in range(300):
        if any(not (fields['flags'] >> INJECTED) & 1 for fields in decoded(env, env.frames[start:])):
            break
        await env.cycles(CROSSING)
    return start


@cocotb.test()
async def test_mode_switches(dut):
    """Normal, spy and inject, each entered from both of the others."""
    rng = random.Random(8301)
    env = await bring_up(dut, 8301, latency=120)
    restart_id = env.front_end.restart_id
    config = random_config(rng, latency=120, restart_id=restart_id)
    await fill_input_rows(env, 8302)

    segments = []
    for mode, leaving in ((Regs.OP_SPY, False), (Regs.OP_INJECT, False), (Regs.OP_SPY, True),
                          (Regs.OP_NORMAL, False), (Regs.OP_INJECT, False),
                          (Regs.OP_NORMAL, True)):
        if leaving:
            start = await leave_injection(env, config, mode)
        else:
            start = await switch_mode(env, config, mode)
        await env.wait_frames(40 if mode == Regs.OP_INJECT else 20)
        fields = decoded(env, env.frames[start:])
        injected = sum(1 for f in fields if (f['flags'] >> INJECTED) & 1)
        segments.append((mode >> 4, len(fields), injected))

    env.log.info('mode segments (opmode, frames, injected) %s' % segments)
    for opmode, frames, injected in segments:
        if opmode == 2:
            assert injected >= 15, 'too few injected frames after entering inject'
        else:
            assert frames - injected >= 15, 'too few link frames after leaving inject'
    env.assert_clean()


# =============================================================================
# LANE_OFF cleared
# =============================================================================

@cocotb.test()
async def test_lane_off_cleared(dut):
    """A core lane enabled again while idle, so LANE_OFF clears."""
    all_lanes = (1 << NUM_LANES) - 1
    env = await bring_up(dut, 8401, latency=100, lane_enable=all_lanes & ~(1 << CORE_LANES[7]))
    await env.wait_frames(10)
    await env.enable(False)
    await env.wait_idle()
    before = decoded(env)
    await env.set_lane_enable(all_lanes)
    await env.enable(True)
    await env.wait_frames(10, limit=CROSSING * 140 + 2000)
    after = decoded(env, env.frames[len(before):])
    off_before = sum(1 for f in before if (f['flags'] >> LANE_OFF) & 1)
    off_after = sum(1 for f in after if (f['flags'] >> LANE_OFF) & 1)
    env.log.info('LANE_OFF on %d of %d frames with the lane off, %d of %d after'
                 % (off_before, len(before), off_after, len(after)))
    assert before and off_before == len(before)
    assert len(after) >= 10 and off_after == 0
    env.assert_clean()
