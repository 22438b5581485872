# =============================================================================
# test_pix_smoke.py
# Short run at design occupancy against the model
# =============================================================================

import cocotb

from pix_env import bring_up, crossings_param, design_traffic, random_triggers
from pix_traffic import Ready

SMOKE_CROSSINGS = 400


@cocotb.test()
async def test_smoke(dut):
    seed = 4101
    crossings = crossings_param(SMOKE_CROSSINGS)
    env = await bring_up(dut, seed, latency=32, traffic=design_traffic(seed),
                         triggers=random_triggers(seed + 1, mean=1 / 8),
                         ready=Ready(seed + 2, duty=0.6, runs=True))
    await env.crossings(crossings)
    await env.drain()
    await env.check_counters()
    events = env.stats['events']
    env.log.info('smoke: %d crossings, %d events, %d records, %d words compared'
                 % (crossings, events, env.stats['records'], env.stats['words']))
    assert events >= crossings // 20, 'only %d events' % events
    assert env.stats['records'] > 0
    env.assert_clean()
