# =============================================================================
# test_cal_random.py
# Random crossings at L = 200
# =============================================================================

import cocotb

from cal_env import CROSSING, bring_up, crossings_param
from cal_towers import random_plan


@cocotb.test()
async def test_random_l200(dut):
    crossings = crossings_param(3000)
    env = await bring_up(dut, 1201, latency=200, plan=random_plan(full=0.01, empty=0.05))
    start = env.stats['frames']
    await env.cycles(CROSSING * crossings)
    frames = env.stats['frames'] - start
    env.log.info('random L=200: %d crossings, %d frames, %d differing'
                 % (crossings, frames, env.stats['bad_frames']))
    assert frames >= crossings - 1, '%d frames for %d crossings' % (frames, crossings)
    env.assert_clean()
