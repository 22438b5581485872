# =============================================================================
# test_pix_regions.py
# Region slots, lost hits and ToT rules
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import (bring_up, datasheet_words, expect_words, keep_events, region_bits,
                     region_record)


def light(hits, bit, start, length):
    for index in range(start, start + length):
        hits.setdefault(index, []).append(bit)


@cocotb.test()
async def test_lost_hits_and_tot(dut):
    seed = 5201
    latency = 16
    env = await bring_up(dut, seed, latency, start_traffic=False)
    keep_events(env)
    hits, trig = {}, set()
    env.scripted(hits=hits, trig=trig, background=False)

    # expected events by triggered crossing: (flags, {pix_hit bit: ToT} per region)
    events = {}

    # ------------------------------------------------------------------------
    # ninth hit within L in region A, triggered
    # ------------------------------------------------------------------------
    first = 4
    a0, a1 = region_bits(3, 7, [0, 1])
    for k in range(pm.SLOTS):
        light(hits, a0 if k % 2 == 0 else a1, first + k, 1)

    # the ninth pixel stays high past the first expiry, so it starts nothing
    # until it has been low once
    light(hits, a0, first + 8, 10)
    light(hits, a0, first + 19, 1)
    other = region_bits(12, 12, [0])[0]
    light(hits, other, first + 8, 1)
    events[first] = (0, [{a0: 1}])
    events[first + 8] = (pm.HIT_LOST, [{other: 1}])
    events[first + 16] = (0, [])
    events[first + 19] = (0, [{a0: 1}])

    # ------------------------------------------------------------------------
    # two regions losing their ninth hit at one untriggered strobe
    # ------------------------------------------------------------------------
    second = 30
    pairs = [region_bits(20, 1, [2, 3]), region_bits(21, 30, [0, 3])]
    for k in range(pm.SLOTS + 1):
        for pair in pairs:
            light(hits, pair[k % 2], second + k, 1)
    events[second + 7] = (0, [{pair[1]: 1} for pair in pairs])

    # ------------------------------------------------------------------------
    # ToT cap, re-arm and hits that overlap in one region
    # ------------------------------------------------------------------------
    third = 60
    capped = region_bits(7, 20, [0])[0]
    exact = region_bits(8, 20, [3])[0]
    f0, f1, f2, f3 = region_bits(30, 14)
    light(hits, capped, third, 20)
    light(hits, capped, third + 21, 1)
    light(hits, exact, third, 15)
    light(hits, exact, third + 16, 1)
    light(hits, f0, third, 5)
    light(hits, f3, third, 1)
    light(hits, f1, third + 2, 2)
    light(hits, f2, third + 5, 2)
    light(hits, f2, third + 8, 2)
    events[third] = (0, [{capped: 15}, {exact: 15}, {f0: 5, f3: 1}])
    events[third + 2] = (0, [{f1: 2}])
    events[third + 5] = (0, [{f2: 2}])
    events[third + 8] = (0, [{f2: 2}])
    events[third + 15] = (0, [])
    events[third + 16] = (0, [{exact: 1}])
    events[third + 21] = (0, [{capped: 1}])

    trig.update(crossing + latency for crossing in events)
    env.start_strobes(env.cycle + 3)

    # the lost hit of region A alone, then both regions of the second case
    await env.crossings(second + 1)
    await env.cycles(pm.SETTLE_CYCLES)
    lost_first = await env.read(pm.CNT_HIT_LOST, check=False)
    await env.crossings(third + 1 - env.strobe_index)
    lost_second = await env.read(pm.CNT_HIT_LOST, check=False)
    env.log.info('CNT_HIT_LOST %s after one region lost a hit (expected 1), %s after two more '
                 'at one strobe (expected 3)' % (lost_first, lost_second))
    if lost_first != 1 or lost_second != 3:
        env.error('CNT_HIT_LOST %s then %s, expected 1 then 3' % (lost_first, lost_second))

    await env.crossings(max(events) + latency + 4 - env.strobe_index)
    await env.drain()
    values = await env.check_counters()
    if values.get(pm.ERR) != pm.ERR_HIT_LOST:
        env.error('ERR %s, expected HIT_LOST alone' % values.get(pm.ERR))

    # events as the datasheet gives them
    matched = 0
    for number, crossing in enumerate(sorted(events)):
        flags, regions = events[crossing]
        want = datasheet_words(number, number, crossing, flags,
                               [region_record(tots) for tots in regions])
        if number >= len(env.kept):
            env.error('event of crossing %d not received' % crossing)
            continue
        if expect_words(env, 'event of crossing %d' % crossing, env.kept[number][1], want):
            matched += 1
    if len(env.kept) != len(events):
        env.error('%d events received, %d expected' % (len(env.kept), len(events)))
    env.log.info('regions: %d of %d events as the datasheet gives, CNT_HIT_LOST %s, ERR %s, '
                 'HIT_LOST flags %d' % (matched, len(events), values.get(pm.CNT_HIT_LOST),
                                        values.get(pm.ERR), env.stats['flags'][0]))
    assert matched == len(events) == env.stats['exact']
    env.assert_clean()
