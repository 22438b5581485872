# =============================================================================
# test_pix_kill_reset.py
# out_last in reset and with the first events after it
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import Env, level_log, region_bits
from pix_traffic import Ready


@cocotb.test()
async def test_out_last_trailer_only(dut):
    seed = 7301
    latency = 16
    env = Env(dut, seed, ready=Ready(seed + 2, duty=0.5, runs=True))
    last = level_log(env, 'out_last')
    valid = level_log(env, 'out_valid')
    data = level_log(env, 'out_data')
    await env.start()
    release = env.release_cycle
    await env.configure(latency=latency)

    # two events with records and an empty one between them
    hits = {2: region_bits(3, 4, [0, 3]), 5: region_bits(20, 11, [1])}
    env.scripted(hits=hits, trig={2 + latency, 3 + latency, 5 + latency}, background=False)
    env.start_strobes(env.cycle + 3)
    await env.crossings(8 + latency)
    await env.drain()

    # The first two cycles come before any clock edge, as in the in-reset
    # check of the environment.
    trailers = 0
    for cycle in sorted(last):
        if cycle <= 2:
            continue
        trailer = valid.get(cycle) == 1 and (data.get(cycle) or 0) >> 62 == pm.TRAILER
        trailers += trailer and last[cycle] == 1
        if last[cycle] != int(trailer):
            where = 'in reset' if cycle <= release else 'after reset'
            env.error('out_last %s in cycle %d %s, with out_valid %s and word 0x%016x'
                      % (last[cycle], cycle, where, valid.get(cycle), data.get(cycle) or 0))
    env.log.info('out_last: %d reset cycles and %d cycles after release checked, %d with a '
                 'trailer, %d events' % (release - 2, max(last) - release, trailers,
                                        env.stats['events']))
    assert env.stats['events'] == 3 and env.stats['exact'] == 3
    assert trailers >= 3
    env.assert_clean()
