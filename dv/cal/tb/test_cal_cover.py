# =============================================================================
# test_cal_cover.py
# Sum saturation and injection from idle
# =============================================================================

import random

import cocotb

from cal_env import (CROSSING, INJECTED, RESYNC, SUM_OVF, Regs, bring_up, decode_frame,
                     random_config)
from cal_towers import FULL_SCALE, NUM_LANES, Towers, lane_words, put, random_plan

SUM_MAX  = 0xFFFF
MISS_MAX = 32767
MISS_MIN = -32768


# =============================================================================
# Sum saturation
# =============================================================================

def saturated_jets(grid, rng):
    """Four saturated towers four blocks apart, so each gives its own jet."""
    for i in (6, 14):
        for j in (6, 14):
            put(grid, i, j, FULL_SCALE, rng.randint(0, FULL_SCALE))


def saturation_plan(serial):
    kind = serial % 4
    if kind == 0:
        return {'full': True}
    if kind == 1:
        return {'custom': saturated_jets}
    if kind == 2:
        return {}
    return {'empty': True}


@cocotb.test()
async def test_sum_saturation(dut):
    """et, ht, ex and ey saturate at both ends with the largest coefficients."""
    env = await bring_up(dut, 9101, latency=90, plan=saturation_plan,
                         config={'HT_THR': 1, 'COS': [1023] * 16, 'SIN': [-1024] * 16})
    await env.wait_frames(12)
    await env.commit({'COS': [-1024] * 16, 'SIN': [1023] * 16})
    await env.wait_commit(first=1)
    await env.wait_frames(24)

    fields = [decode_frame(frame['beats']) for frame in env.frames]
    seen = {'et': any(f['et'] == SUM_MAX for f in fields),
            'ht': any(f['ht'] == SUM_MAX for f in fields),
            'ex high': any(f['ex'] == MISS_MAX for f in fields),
            'ex low': any(f['ex'] == MISS_MIN for f in fields),
            'ey high': any(f['ey'] == MISS_MAX for f in fields),
            'ey low': any(f['ey'] == MISS_MIN for f in fields),
            'in range': any(f['ex'] not in (MISS_MAX, MISS_MIN, 0) for f in fields)}
    overflows = sum(1 for f in fields if (f['flags'] >> SUM_OVF) & 1)
    env.log.info('%d frames, %d with SUM_OVF, saturation seen %s'
                 % (len(fields), overflows, seen))
    assert all(seen.values()), ', '.join(name for name, hit in seen.items() if not hit)
    env.assert_clean()


# =============================================================================
# Injection from idle
# =============================================================================

async def spy_command(env, value):
    item = await env.write(Regs.SPY_CMD, value, check=False)
    if item['slverr']:
        env.error('spy command 0x%05x refused' % value)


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
            await spy_command(env, Regs.SPY_WRITE | row | (lane << 8))


@cocotb.test()
async def test_injection_from_idle(dut):
    """OPMODE inject committed while idle, then ENABLE set."""
    rng = random.Random(9301)
    env = await bring_up(dut, 9301, latency=120)
    await env.enable(False)
    await env.wait_idle()
    await fill_input_rows(env, 9302)

    config = random_config(rng, latency=120, restart_id=env.front_end.restart_id)
    config['MODE'] = Regs.OP_INJECT
    await env.commit(config)
    await env.wait_commit(first=1)
    first = len(env.frames)
    await env.enable(True)
    await env.wait_frames(40)

    fields = [decode_frame(frame['beats']) for frame in env.frames[first:]]
    injected = [f for f in fields if (f['flags'] >> INJECTED) & 1]
    env.log.info('%d frames after ENABLE, %d injected, first id %s flags 0x%02x'
                 % (len(fields), len(injected), fields[0]['id'] if fields else None,
                    fields[0]['flags'] if fields else 0))
    assert fields and len(injected) == len(fields)
    assert (fields[0]['flags'] >> RESYNC) & 1
    assert fields[0]['id'] == env.front_end.restart_id
    await env.cycles(CROSSING)
    env.assert_clean()
