# =============================================================================
# test_cal_targets.py
# Measured targets: exact latency and complete frames
# =============================================================================

import cocotb

from cal_env import CROSSING, RESYNC, bring_up, crossings_param, decode_frame
from cal_towers import random_plan

TARGET_CROSSINGS = 20000
FULL_SHARE       = 0.01
EMPTY_SHARE      = 0.03


def missing_outside_gaps(frames):
    missing = 0
    for previous, frame in zip(frames, frames[1:]):
        head = decode_frame(frame['beats'])
        if (head['flags'] >> RESYNC) & 1:
            continue
        missing += (head['id'] - decode_frame(previous['beats'])['id'] - 1) % 128
    return missing


async def targets(dut, seed, latency):
    crossings = crossings_param(TARGET_CROSSINGS)
    plan = random_plan(full=FULL_SHARE, empty=EMPTY_SHARE, seed=seed)
    env = await bring_up(dut, seed, latency=latency, plan=plan)
    first = len(env.frames) - 1
    pops_before = len(env.model.pops)
    await env.cycles(CROSSING * crossings)
    frames = env.frames[first:]

    # latency of every frame against the model's pop cycle
    latencies = env.latencies(frames)
    off = [value for value in latencies if value != latency]
    spread = max(latencies) - min(latencies) if latencies else -1
    env.log.info('TARGET latency L=%d: %d crossings, %d frames, latency %s to %s, '
                 'spread %d cycles, %d frames off L'
                 % (latency, crossings, len(frames), min(latencies, default=None),
                    max(latencies, default=None), spread, len(off)))

    # frames bit for bit, none missing
    pops = env.model.pops[pops_before:]
    cycles = [pop['cycle'] for pop in pops]
    intervals = [b - a for a, b in zip(cycles, cycles[1:])]
    missing = missing_outside_gaps(frames)
    full = sum(1 for frame in frames if frame_plan(env, frame, plan) == 'full')
    empty = sum(1 for frame in frames if frame_plan(env, frame, plan) == 'empty')
    env.log.info('TARGET frames L=%d: %d crossings, %d frames compared bit for bit, %d differing, '
                 '%d missing outside declared gaps, %d full-scale and %d empty crossings, '
                 'pop interval %s to %s cycles'
                 % (latency, crossings, len(frames), env.stats['bad_frames'], missing, full, empty,
                    min(intervals, default=None), max(intervals, default=None)))

    assert len(latencies) == len(frames) and not off and spread == 0
    assert len(frames) >= crossings - 1 and missing == 0
    assert intervals and min(intervals) == max(intervals) == 10
    assert full > 0 and empty > 0
    env.assert_clean()


def frame_plan(env, frame, plan):
    """Plan of the crossing a frame came from, found by the front end's identifier."""
    ident = frame['beats'][0] & 0x7F
    serial = env.lanes.serial_at(frame['pop'] if frame['pop'] is not None else frame['cycle'])
    for candidate in range(serial - 10, serial + 2):
        if env.front_end.fe_id(candidate) == ident:
            knobs = plan(candidate)
            return 'full' if knobs.get('full') else 'empty' if knobs.get('empty') else 'random'
    return None


@cocotb.test()
async def test_targets_l64(dut):
    await targets(dut, 6401, 64)


@cocotb.test()
async def test_targets_l200(dut):
    await targets(dut, 20001, 200)
