# =============================================================================
# test_cal_gl_top.py
# Random crossings on the synthesized calorimeter netlist
# =============================================================================

import time

import cocotb

from cal_env import CROSSING, PERIOD_NS, bring_up, crossings_param
from cal_towers import random_plan

SEED = 9301
LATENCY = 64
PROGRESS_CYCLES = 200

# Bring-up ends near cycle 200. The restart marker is placed on the crossing
# just after that instead of up to 128 crossings later, which would cost the
# slow netlist run another 1,280 cycles.
MARKER_SERIAL = 24

# The run is ended, and fails, if it stalls well past its expected length.
CROSSINGS = crossings_param(50)
TIMEOUT_NS = PERIOD_NS * (3000 + 2 * CROSSING * CROSSINGS)


def progress(env, started):
    def hook(cycle):
        if cycle % PROGRESS_CYCLES == 0:
            elapsed = time.monotonic() - started
            env.log.info('cycle %d, %d frames, %.0f s, %.1f cycles/s'
                         % (cycle, env.stats['frames'], elapsed, cycle / elapsed))
    return hook


@cocotb.test(timeout_time=TIMEOUT_NS, timeout_unit='ns')
async def test_gl_random(dut):
    # Every beat of every frame is compared with the model as it leaves.
    started = time.monotonic()
    plan = random_plan(full=0.05, empty=0.05, busy=0.3)
    env = await bring_up(dut, SEED, latency=LATENCY, plan=plan, restart_id=0,
                         marker_serial=MARKER_SERIAL,
                         prepare=lambda env: env.cycle_hooks.append(progress(env, started)))
    setup_cycles = env.cycle
    first = env.stats['frames']

    # traffic, then the frames still in flight
    await env.cycles(CROSSING * CROSSINGS)
    await env.enable(False)
    await env.wait_idle()
    await env.cycles(LATENCY + 2 * CROSSING)

    frames = env.stats['frames'] - first
    elapsed = time.monotonic() - started
    env.log.info('gate level: %d crossings, %d frames (%d before traffic), %d differing, '
                 '%d cycles (%d of bring-up), %.0f s, %.1f cycles/s'
                 % (CROSSINGS, env.stats['frames'], first, env.stats['bad_frames'], env.cycle,
                    setup_cycles, elapsed, env.cycle / elapsed))
    assert frames >= CROSSINGS, '%d frames for %d crossings' % (frames, CROSSINGS)
    assert env.stats['beats'] == 6 * env.stats['frames']
    env.assert_clean()
