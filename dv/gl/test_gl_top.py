# =============================================================================
# test_gl_top.py
# Random traffic on the synthesized netlist
# =============================================================================

import time

import cocotb

from vmt_env import PERIOD_NS, Env, crossings_param

SEED = 811
LATENCY = 120
PROGRESS_CYCLES = 500

# Table programming ends near cycle 5,700. Reading starts at the first marker
# after ENABLE, so the restart identifier is placed on the crossing just
# after that instead of up to 128 crossings later, which would cost the slow
# netlist run another 1,280 cycles.
RESTART_ID = 70

# The run is ended, and fails, if it stalls well past its expected length.
CROSSINGS = crossings_param(50)
TIMEOUT_NS = PERIOD_NS * (12000 + 10 * CROSSINGS)


def light_plan(n):
    return {'muons': (0, 3), 'noise': 0.01}


def progress(env, started):
    def hook(cycle):
        if cycle % PROGRESS_CYCLES == 0:
            elapsed = time.monotonic() - started
            env.log.info('cycle %d, %d words, %.0f s, %.1f cycles/s'
                         % (cycle, env.stats['words'], elapsed, cycle / elapsed))
    return hook


@cocotb.test(timeout_time=TIMEOUT_NS, timeout_unit='ns')
async def test_gl_random(dut):
    # Traffic stays light enough that no crossing times out, so every word is
    # compared exactly with the model, pT and decision bit included.
    started = time.monotonic()
    env = Env(dut, SEED, traffic_plan=light_plan, restart_id=RESTART_ID, round_trip=20, spread=6,
              backpressure=0.1, reply_gap=0.05)
    env.cycle_hooks.append(progress(env, started))

    # bring-up
    await env.start()
    await env.setup(latency=LATENCY)
    await env.enable_when_quiet()
    await env.wait_first_word()
    setup_cycles = env.cycle

    # traffic, then drain
    await env.cycles(10 * CROSSINGS)
    await env.enable(False)
    await env.drain()
    await env.check_counters()

    elapsed = time.monotonic() - started
    env.log.info('gate level: %d cycles (%d of setup), %d words checked, %d candidates, '
                 '%d tracks, %d decisions, %d rejected, %.0f s, %.1f cycles/s'
                 % (env.cycle, setup_cycles, env.stats['words'], env.stats['candidates'],
                    env.stats['tracks'], env.stats['decisions'], env.stats['rejected'], elapsed,
                    env.cycle / elapsed))
    assert env.stats['words'] >= CROSSINGS
    assert env.stats['tracks'] > 0
    assert env.stats['decisions'] > 0
    env.assert_clean()
