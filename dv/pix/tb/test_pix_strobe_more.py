# =============================================================================
# test_pix_strobe_more.py
# Directed early, late and first strobes
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import (XING, bring_up, datasheet_words, expect_words, keep_events, region_record,
                     strobe_cycle)


async def read_settled(env, addr):
    await env.cycles(pm.SETTLE_CYCLES)
    return await env.read(addr, check=False)


def check_events(env, expected):
    """Received events against (what, tag, l1id, bcid, flags, records) in order."""
    matched = 0
    for number, (what, tag, l1id, bcid, flags, records) in enumerate(expected):
        if number >= len(env.kept):
            env.error('%s: no event received' % what)
            continue
        words = env.kept[number][1]
        if expect_words(env, what, words, datasheet_words(tag, l1id, bcid, flags, records)):
            matched += 1
    if len(env.kept) != len(expected):
        env.error('%d events received, %d expected' % (len(env.kept), len(expected)))
    return matched


@cocotb.test()
async def test_early_late_and_first_strobes(dut):
    seed = 7901
    latency = 16
    env = await bring_up(dut, seed, latency, start_traffic=False)
    keep_events(env)
    hits, trig, bcr, ecr = {}, set(), set(), set()
    env.scripted(hits=hits, trig=trig, bcr=bcr, ecr=ecr, background=False)
    env.start_strobes(env.cycle + 3)
    expected = []
    tag = 0

    # ------------------------------------------------------------------------
    # early strobe with trig, bcr, ecr and samples of its own
    # ------------------------------------------------------------------------
    early = 20
    pixel_p, pixel_q = pm.pixel_bit(10, 21), pm.pixel_bit(40, 3)
    early_cycle = strobe_cycle(env, early) + 4
    env.extra[early_cycle] = ([pixel_p, pixel_q], 1, 1, 1)
    hits[early + 1] = hits[early + 2] = [pixel_p]
    trig.update({early - 1, early, early + 1})
    trig.update({early + latency, early + latency + 1, early + latency + 2})

    # the early strobe is no crossing, so strobe index and crossing agree
    for l1id, index in enumerate(sorted(trig)):
        crossing = index - latency
        flags = pm.STROBE_ERR if index == early + 1 else 0
        records = [region_record({pixel_p: 2})] if crossing == early + 1 else []
        expected.append(('early case, trigger at strobe %d' % index, tag, l1id, crossing,
                         flags, records))
        tag += 1

    # ------------------------------------------------------------------------
    # late strobe, applied with its trig, bcr, ecr and samples
    # ------------------------------------------------------------------------
    late = 46
    pixel_r = pm.pixel_bit(33, 50)
    env.gaps[late - 1] = XING + 3
    hits[late] = [pixel_r]
    trig.update({late, late + latency, late + latency + 1})
    bcr.add(late)
    ecr.add(late)
    expected.append(('late strobe trigger', tag, 0, late - latency, pm.STROBE_ERR, []))
    expected.append(('trigger of the late crossing', tag + 1, 1, 0, 0,
                     [region_record({pixel_r: 1})]))
    expected.append(('trigger after the late crossing', tag + 2, 2, 1, 0, []))
    tag += 3

    # ------------------------------------------------------------------------
    # a strobe seven cycles early, and the next one 17 cycles after the last
    # applied strobe, so late
    # ------------------------------------------------------------------------
    shifted = 70
    pixel_t = pm.pixel_bit(60, 2)
    env.gaps[shifted] = 7
    hits[shifted + 1] = hits[shifted + 2] = [pixel_t]
    trig.update({shifted + 1, shifted + 2, shifted + 2 + latency})

    # strobe index i is crossing i - 1 from index 72 on, and BCID 0 is crossing 46
    expected.append(('trigger on the late strobe after an early one', tag, 3,
                     shifted + 1 - latency - late, pm.STROBE_ERR, []))
    expected.append(('trigger of the crossing after the early strobe', tag + 1, 4,
                     shifted + 1 - late, 0, [region_record({pixel_t: 1})]))
    tag += 2

    await env.crossings(shifted + latency + 6)
    await env.drain()
    kinds = [kind for cycle, kind in env.strobes]
    env.log.info('early, late and shifted strobes: %d strobes, %d early, %d late'
                 % (len(kinds), kinds.count('early'), kinds.count('late')))
    if kinds.count('early') != 2 or kinds.count('late') != 2:
        env.error('strobe kinds %s in the model, 2 early and 2 late placed'
                  % {kind: kinds.count(kind) for kind in set(kinds)})
    err = await read_settled(env, pm.ERR)
    if err != pm.ERR_STROBE:
        env.error('ERR 0x%x after early and late strobes, expected 0x%x' % (err or 0,
                                                                            pm.ERR_STROBE))
    count = await env.read(pm.CNT_TRIG)
    env.log.info('CNT_TRIG %s, expected 11, ERR 0x%x' % (count, err or 0))
    if count != 11:
        env.error('CNT_TRIG %s, expected 11 with the early strobes\' triggers ignored' % count)

    # a pending STROBE_ERR with no trigger after it, which reset must clear
    env.extra[env.next_strobe + 3] = ([], 0, 0, 0)
    await env.crossings(3)

    # ------------------------------------------------------------------------
    # first strobe after reset, a few cycles after the last one before it
    # ------------------------------------------------------------------------
    firsts = {}
    for number, early_second in enumerate((False, True)):
        await env.until(env.next_strobe)
        env.assert_reset()
        await env.cycles(2)

        def first_strobes(release, number=number, early_second=early_second):
            # strobes in cycles r and r + 1 are not sampled
            env.extra[release] = ([pixel_q], 1, 1, 1)
            env.extra[release + 1] = ([pixel_q], 1, 1, 1)
            env.next_strobe = release + 2
            firsts[number] = env.strobe_index
            if early_second:
                env.extra[release + 5] = ([pixel_q], 1, 1, 1)
        env.release_hook = first_strobes
        env.release_reset()
        await env.cycles(2)
        env.release_hook = None
        await env.configure(latency=latency)
        first = firsts[number]
        pixel_v = pm.pixel_bit(2 + number, 44)
        hits[first + 2] = [pixel_v]
        trig.update({first + latency + 2, first + latency + 3})
        flags = pm.STROBE_ERR if early_second else 0
        expected.append(('reset %d, first trigger' % number, 0, 0, 2, flags,
                         [region_record({pixel_v: 1})]))
        expected.append(('reset %d, second trigger' % number, 1, 1, 3, 0, []))
        await env.crossings(first + latency + 6 - env.strobe_index)
        await env.drain()
        err = await read_settled(env, pm.ERR)
        want = pm.ERR_STROBE if early_second else 0
        env.log.info('reset %d: ERR 0x%x, expected 0x%x' % (number, err or 0, want))
        if err != want:
            env.error('ERR 0x%x after reset %d, expected 0x%x' % (err or 0, number, want))

    await env.check_counters()
    matched = check_events(env, expected)
    kinds = [kind for cycle, kind in env.strobes]
    env.log.info('PR-7: %d of %d events as the datasheet gives, %d equal to the model, '
                 'strobes %d applied, %d early, %d late'
                 % (matched, len(expected), env.stats['exact'], len(kinds) - kinds.count('early'),
                    kinds.count('early'), kinds.count('late')))
    assert matched == len(expected) == env.stats['exact']
    env.assert_clean()
