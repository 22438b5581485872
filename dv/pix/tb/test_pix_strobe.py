# =============================================================================
# test_pix_strobe.py
# Early and late strobes against the model
# =============================================================================

import random

import cocotb

import pix_model as pm
from pix_env import XING, bring_up, design_traffic, random_triggers
from pix_traffic import Ready


async def read_err(env):
    await env.cycles(pm.SETTLE_CYCLES)
    return await env.read(pm.ERR)


@cocotb.test()
async def test_strobe_early_and_late(dut):
    seed = 7701
    latency = 20
    rng = random.Random(seed)
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed, clusters=4.0),
                         triggers=random_triggers(seed + 1, mean=1 / 6),
                         ready=Ready(seed + 2, duty=0.7, runs=True))
    await env.crossings(latency + 10)
    if (await read_err(env) or 0) & pm.ERR_STROBE:
        env.error('STROBE_ERR set before any strobe error')

    # an early strobe with trig, bcr, ecr and hits of its own, which must all
    # be ignored, then a clean stretch
    strobe = env.next_strobe + 2 * XING
    env.extra[strobe + 4] = (list(range(0, pm.PIX_PIXELS, 97)), 1, 1, 1)
    await env.crossings(6)
    err = await read_err(env)
    if not err or not err & pm.ERR_STROBE:
        env.error('ERR %s after an early strobe' % err)
    await env.write(pm.ERR, pm.ERR_STROBE)
    await env.crossings(latency)

    # a late strobe, applied
    env.gaps[env.strobe_index + 1] = XING + 3
    await env.crossings(4)
    err = await read_err(env)
    if not err or not err & pm.ERR_STROBE:
        env.error('ERR %s after a late strobe' % err)
    await env.write(pm.ERR, pm.ERR_STROBE)

    # random early and late strobes under traffic
    for _ in range(40):
        await env.crossings(rng.randint(3, 12))
        kind = rng.random()
        if kind < 0.4:
            offset = rng.randint(1, XING - 1)
            env.extra[env.next_strobe + offset] = ([], rng.randint(0, 1), rng.randint(0, 1),
                                                   rng.randint(0, 1))
        elif kind < 0.7:
            env.gaps[env.strobe_index + 1] = rng.randint(XING + 1, 2 * XING + 5)
        else:
            # a regular strobe that comes early, so the next one is late
            env.gaps[env.strobe_index + 1] = rng.randint(2, XING - 1)
    await env.crossings(latency + 5)
    await env.drain()
    await env.check_counters()

    kinds = [kind for cycle, kind in env.strobes]
    flagged = env.stats['flags'][3]
    env.log.info('PR-7: %d strobes, %d early, %d late, %d events, %d with STROBE_ERR, %d equal '
                 'bit for bit' % (len(kinds), kinds.count('early'), kinds.count('late'),
                                  env.stats['events'], flagged, env.stats['exact']))
    assert kinds.count('early') >= 10 and kinds.count('late') >= 10 and flagged >= 5
    assert env.stats['events'] == env.stats['exact'] + env.stats['bound']
    env.assert_clean()


@cocotb.test()
async def test_first_strobe_after_reset_unchecked(dut):
    seed = 7801
    latency = 16
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed),
                         triggers=random_triggers(seed + 1, mean=1 / 5),
                         ready=Ready(seed + 2, duty=0.8))
    for hold in (3, 7, 12):
        await env.crossings(latency + 12)
        env.assert_reset()
        await env.cycles(hold)

        # the strobe grid is shifted, and one strobe comes before the block
        # can sample it
        def shift(release, hold=hold):
            env.extra[release + 1] = ([5, 6, 7], 1, 1, 1)
            env.next_strobe = release + 2 + hold % 5
        env.release_hook = shift
        env.release_reset()
        await env.cycles(2)
        env.release_hook = None
        await env.configure(latency=latency)
        await env.crossings(latency + 12)
        err = await read_err(env)
        if (err or 0) & pm.ERR_STROBE:
            env.error('ERR %s after the first strobe after reset' % err)
    await env.drain()
    await env.check_counters()
    kinds = [kind for cycle, kind in env.strobes]
    env.log.info('PR-7: after three resets %d strobes, %d early, %d late, %d events, %d equal bit '
                 'for bit' % (len(kinds), kinds.count('early'), kinds.count('late'),
                              env.stats['events'], env.stats['exact']))
    assert kinds.count('early') == 0 and kinds.count('late') == 0
    assert env.stats['events'] > 10 and env.stats['flags'][3] == 0
    env.assert_clean()
