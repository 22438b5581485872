# =============================================================================
# test_pix_reset.py
# Resets in mid-traffic and mid-event
# =============================================================================

import random

import cocotb

import pix_model as pm
from pix_env import bring_up, design_traffic, random_triggers
from pix_traffic import Ready


@cocotb.test()
async def test_reset_mid_traffic_and_event(dut):
    seed = 9901
    latency = 20
    rng = random.Random(seed)
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed, clusters=12.0),
                         triggers=random_triggers(seed + 1, mean=1 / 4),
                         ready=Ready(seed + 2, duty=0.4, runs=True))
    first_cycle = {}
    for number, where in enumerate(('event', 'traffic', 'event', 'access')):
        await env.crossings(latency + rng.randint(10, 40))

        # cut an event after its header, or an APB access in flight
        if where == 'event':
            await env.wait_for(lambda: env.current is not None, 3000, 'an event under way')
        elif where == 'access':
            env.apb.submit(False, pm.MASK_DATA, check=False)
            await env.wait_for(lambda: env.apb.phase == 'access', 200, 'an access phase')
        env.assert_reset()
        await env.cycles(rng.randint(3, 9))

        # in the first cycles after release: an APB access set up in cycle r,
        # and a strobe with a trigger in cycle r + 2, the first one sampled
        def first_requests(release):
            first_cycle['release'] = release
            first_cycle['item'] = env.apb.submit(False, pm.ID, at=release)
            env.extra[release + 2] = ([pm.pixel_bit(1, 1)], 1, 0, 0)
            env.next_strobe = release + 2 + 10
        env.release_hook = first_requests
        env.release_reset()
        await env.wait_for(lambda: first_cycle.get('item', {}).get('cycle') is not None, 60,
                           'the first access after reset')
        env.release_hook = None
        item = first_cycle.pop('item', None)
        release = first_cycle.pop('release', None)
        if item is not None and item.get('cycle') is not None:
            env.log.info('reset %d (%s): access set up in %d completed in %d, release %d'
                         % (number, where, item['setup'], item['cycle'], release))
            if (item['rdata'] != pm.ID_VALUE or item['setup'] != release
                    or item['cycle'] < release + 3):
                env.error('ID read after reset: 0x%x in cycle %d' % (item['rdata'] or 0,
                                                                      item['cycle']))
        await env.configure(latency=latency)
    await env.crossings(latency + 30)
    await env.drain()
    await env.check_counters()
    env.log.info('PR-9: %d resets, %d events cut short, %d events, %d equal bit for bit'
                 % (4, env.stats['cut_short'], env.stats['events'], env.stats['exact']))
    assert env.stats['cut_short'] >= 2
    assert env.stats['events'] > 20 and env.stats['events'] == env.stats['exact']
    env.assert_clean()
