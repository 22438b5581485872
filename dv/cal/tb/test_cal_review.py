# =============================================================================
# test_cal_review.py
# Review findings CR-3 and CR-4, ties, edges, masks and lane enables
# =============================================================================

import random

import cocotb

from cal_env import (CROSSING, LANE_OFF, SATURATED, SYNC, bring_up, decode_frame,
                     frame_text)
from cal_towers import (CORE_LANES, HALO_LANES, NUM_LANES, cluster_tie,
                        edge_cluster, jet_tie, noise, put, random_plan,
                        single_tower_tie)

ALL_LANES = (1 << NUM_LANES) - 1


def frames_by_id(env):
    return {decode_frame(frame['beats'])['id']: frame for frame in env.frames}


def directed_plan(fills, every=3, quiet=None):
    """Crossing n with n % every == 0 takes the next fill in turn, the others are quiet."""
    quiet = quiet or {'empty': True}

    def plan(serial):
        if serial % every:
            return quiet
        return {'custom': fills[(serial // every) % len(fills)]}
    return plan


async def run_plan(env, crossings):
    start = env.stats['frames']
    await env.cycles(CROSSING * crossings)
    return env.stats['frames'] - start


# =============================================================================
# CR-3 column sums held while the multipliers read them
# =============================================================================

def column_profile(serial):
    """Energy in a few columns that change from crossing to crossing."""
    def fill(grid, rng):
        columns = rng.sample(range(4, 20), rng.randint(1, 4))
        for j in columns:
            for i in range(4, 20):
                if rng.random() < 0.7:
                    put(grid, i, j, rng.randint(0, 120), rng.randint(0, 120))
        if serial % 2:
            for i in range(4, 20):
                put(grid, i, 4 + (serial // 2) % 16, 200, 200)
    return fill


@cocotb.test()
async def test_cr3_back_to_back_phi_profiles(dut):
    env = await bring_up(dut, 3301, latency=120,
                         plan=lambda n: {'custom': column_profile(n)})
    frames = await run_plan(env, 400)
    sums = [(decode_frame(f['beats'])['ex'], decode_frame(f['beats'])['ey'])
            for f in env.frames]
    changes = sum(1 for a, b in zip(sums, sums[1:]) if a != b)
    env.log.info('CR-3: %d frames, ex or ey differs from the previous frame in %d'
                 % (frames, changes))
    assert frames >= 399
    assert changes >= frames * 9 // 10, 'too few changes of ex and ey between crossings'
    env.assert_clean()


# =============================================================================
# CR-4 saturation cases
# =============================================================================

def saturated_beside_400(grid, rng):
    put(grid, 11, 11, 255, 0)
    for i, j in ((10, 12), (10, 13), (11, 12), (11, 13)):
        put(grid, i, j, 100, 0)


def clipped_electron(grid, rng):
    # 400 GeV in one tower reads 255, and H = 40 fails H/E against the clipped sum
    put(grid, 14, 8, 255, 40)
    put(grid, 14, 9, 60, 0)
    put(grid, 15, 8, 30, 0)
    put(grid, 15, 9, 15, 0)


def hcal_saturated_under_small_cluster(grid, rng):
    put(grid, 6, 15, 10, 255)
    for i, j in ((6, 16), (7, 15), (7, 16)):
        put(grid, i, j, 10, 0)


def saturated_jet_beside_larger(grid, rng):
    put(grid, 9, 9, 0, 255)
    for i in range(6, 12):
        for j in range(10, 16):
            put(grid, i, j, 100, 100)


CR4_CASES = (
    ('E = 255 beside a 400 cluster', saturated_beside_400),
    ('400 GeV electron with H = 40', clipped_electron),
    ('H = 255 under a small ECAL cluster', hcal_saturated_under_small_cluster),
    ('saturated jet beside a larger one', saturated_jet_beside_larger),
)


def cr4_expectation(index, fields):
    """Outcome of each worked case as the datasheet states it, or None when it holds."""
    eg_ets = [slot['et'] for slot in fields['eg'] if slot['valid']]
    jet_ets = [slot['et'] for slot in fields['jets'] if slot['valid']]
    if not (fields['flags'] >> SATURATED) & 1:
        return 'SATURATED clear'
    if index == 0 and (eg_ets[:1] != [1023] or 400 in eg_ets):
        return 'e/g slots %s, expected 1023 first and no 400' % eg_ets
    if index == 1 and eg_ets[:1] != [1023]:
        return 'e/g slots %s, expected 1023 first' % eg_ets
    if index == 2 and 1023 in eg_ets:
        return 'e/g slots %s hold 1023' % eg_ets
    if index == 3 and (jet_ets[:1] != [32767] or 7200 in jet_ets):
        return 'jet slots %s, expected 32767 first and no 7200' % jet_ets
    return None


@cocotb.test()
async def test_cr4_saturation_cases(dut):
    fills = [fill for _, fill in CR4_CASES]
    every = 3
    env = await bring_up(dut, 3401, latency=100, plan=directed_plan(fills, every),
                         config={'EG_SEED': 8, 'EG_HOE': 2, 'EG_ISO': 8, 'JET_SEED': 10})
    await run_plan(env, every * len(fills) * 6)
    by_id = frames_by_id(env)
    seen = [0] * len(fills)
    first_serial = env.lanes.serial_at(env.frames[0]['pop'])
    for serial in range(first_serial, env.lanes.serial_at(env.cycle) - 30):
        if serial % every:
            continue
        index = (serial // every) % len(fills)
        frame = by_id.get(env.front_end.fe_id(serial))
        if frame is None or env.lanes.serial_at(frame['pop']) - serial > 10:
            continue
        fields = decode_frame(frame['beats'])
        if seen[index] == 0:
            env.log.info('CR-4 %s: %s, e/g %s, jets %s'
                         % (CR4_CASES[index][0], frame_text(frame['beats']),
                            [hex(b) for b in frame['beats'][2:4]],
                            [hex(b) for b in frame['beats'][4:6]]))
        seen[index] += 1
        problem = cr4_expectation(index, fields)
        if problem:
            env.error('CR-4 %s (id %d): %s' % (CR4_CASES[index][0], fields['id'], problem))
    env.log.info('CR-4 cases seen %s' % seen)
    assert all(count >= 3 for count in seen), 'cases seen %s' % seen
    env.assert_clean()


# =============================================================================
# Ties and edge clusters
# =============================================================================

def ties(grid, rng):
    for _ in range(rng.randint(1, 3)):
        rng.choice((cluster_tie, single_tower_tie))(grid, rng, rng.randint(3, 19),
                                                    rng.randint(3, 19))
    for _ in range(rng.randint(0, 2)):
        jet_tie(grid, rng, rng.randint(1, 8), rng.randint(1, 8))


def edges(grid, rng):
    for _ in range(rng.randint(1, 4)):
        edge_cluster(grid, rng)
    noise(grid, rng, 0.02)


@cocotb.test()
async def test_exact_ties(dut):
    env = await bring_up(dut, 3501, latency=90, plan=lambda n: {'custom': ties})
    frames = await run_plan(env, 500)
    candidates = sum(decode_frame(f['beats'])['eg_count'] for f in env.frames)
    env.log.info('ties: %d frames, %d e/g candidates' % (frames, candidates))
    assert frames >= 499 and candidates > frames
    env.assert_clean()


@cocotb.test()
async def test_edge_clusters_with_halo(dut):
    env = await bring_up(dut, 3502, latency=150, plan=lambda n: {'custom': edges})
    frames = await run_plan(env, 500)
    edge_slots = 0
    for frame in env.frames:
        for slot in decode_frame(frame['beats'])['eg']:
            if slot['valid'] and (slot['eta'] in (0, 15) or slot['phi'] in (0, 15)):
                edge_slots += 1
    env.log.info('edges: %d frames, %d e/g slots on the core edge' % (frames, edge_slots))
    assert frames >= 499 and edge_slots > 100
    env.assert_clean()


# =============================================================================
# Tower mask and lane enable
# =============================================================================

@cocotb.test()
async def test_tower_mask(dut):
    rng = random.Random(3601)
    mask = 0
    for index in range(576):
        if rng.random() < 0.1:
            mask |= 1 << index
    mask |= ((1 << 24) - 1) << (24 * 12)
    env = await bring_up(dut, 3601, latency=110, tower_mask=mask,
                         plan=random_plan(full=0.05, showers=(2, 6), jets=(1, 3), noise=0.1))
    frames = await run_plan(env, 500)
    env.log.info('tower mask: %d bits set, %d frames' % (bin(mask).count('1'), frames))
    assert frames >= 499
    env.assert_clean()


async def lane_enable_case(dut, seed, disabled, silent):
    mask = ALL_LANES
    for lane in disabled:
        mask &= ~(1 << lane)

    # a disabled lane either sends nothing or sends words with wrong flags
    def prepare(env):
        for lane in disabled:
            if silent:
                env.lanes.silent[lane] = (0, 1 << 30)
            else:
                for serial in range(800):
                    env.lanes.add_fault(lane, serial, 'flip0' if serial % 2 else 'flip1')

    env = await bring_up(dut, seed, latency=130, lane_enable=mask, prepare=prepare,
                         plan=random_plan(full=0.02))
    frames = await run_plan(env, 500)
    off = sum(1 for f in env.frames if (decode_frame(f['beats'])['flags'] >> LANE_OFF) & 1)
    sync = sum(1 for f in env.frames if (decode_frame(f['beats'])['flags'] >> SYNC) & 1)
    env.log.info('lanes %s off (%s): %d frames, %d with LANE_OFF, %d with SYNC'
                 % (disabled, 'silent' if silent else 'bad flags', frames, off, sync))
    assert frames >= 499 and sync == 0
    core = any(lane in CORE_LANES for lane in disabled)
    assert off == (len(env.frames) if core else 0)
    env.assert_clean()


@cocotb.test()
async def test_lane_enable_core_lane(dut):
    await lane_enable_case(dut, 3701, [CORE_LANES[5]], silent=True)


@cocotb.test()
async def test_lane_enable_halo_lanes(dut):
    await lane_enable_case(dut, 3702, [HALO_LANES[0], HALO_LANES[11], HALO_LANES[19]],
                           silent=False)


@cocotb.test()
async def test_lane_enable_core_and_halo(dut):
    await lane_enable_case(dut, 3703, [CORE_LANES[0], CORE_LANES[15], HALO_LANES[7]],
                           silent=False)
