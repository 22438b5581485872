# =============================================================================
# test_pix_dense.py
# Full regions, lost hits and backpressure against the model
# =============================================================================

import cocotb

from pix_env import bring_up, crossings_param, design_traffic, random_triggers
from pix_traffic import Ready

DENSE_CROSSINGS = 400
DENSE_REGIONS   = ((0, 0), (3, 4), (4, 4), (7, 31), (8, 15), (19, 0), (27, 27), (31, 31))


@cocotb.test()
async def test_dense_regions(dut):
    seed = 6601
    latency = 40
    crossings = crossings_param(DENSE_CROSSINGS)
    traffic = design_traffic(seed, dense_regions=DENSE_REGIONS)
    env = await bring_up(dut, seed, latency, traffic=traffic,
                         triggers=random_triggers(seed + 1, mean=1 / 5),
                         ready=Ready(seed + 2, duty=0.3, runs=True))
    await env.crossings(crossings)
    await env.drain()
    await env.check_counters()

    # events where the two slot-hold bounds differ are accepted on either, and
    # counted
    totals = env.model.late.totals
    stats = env.stats
    env.log.info('dense: %d crossings, %d dense hits, %d pixel hits, %d lost in %d regions, '
                 '%d events, %d with HIT_LOST, %d equal bit for bit, %d within the slot-hold '
                 'bounds (%d as the late bound, %d as the early one), %d differing'
                 % (crossings, traffic.counts['dense'], totals['pixel_hits'],
                    totals['lost_pixels'], totals['lost_regions'], stats['events'],
                    stats['flags'][0], stats['exact'], stats['bound'], stats['bound_late'],
                    stats['bound_early'], stats['bad']))
    assert totals['lost_regions'] > 0 and stats['flags'][0] > 0
    assert stats['lost_flagged'] == stats['lost_in_triggered']
    assert stats['events'] == totals['accepted'] == stats['exact'] + stats['bound']
    env.assert_clean()
