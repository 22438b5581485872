# =============================================================================
# test_pix_refusal.py
# Triggers refused with every tag held
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import (bring_up, datasheet_words, expect_words, keep_events, region_bits,
                     region_record, strobe_cycle)
from pix_traffic import Ready


@cocotb.test()
async def test_refused_trigger(dut):
    seed = 6601
    latency = 16
    ready = Ready(seed + 2, duty=0.0)
    env = await bring_up(dut, seed, latency, ready=ready, start_traffic=False)
    keep_events(env)
    hits, trig = {}, set()
    env.scripted(hits=hits, trig=trig, background=False)
    env.start_strobes(env.cycle + 3)

    # 32 triggers on consecutive strobes, one region hit in each crossing
    first = 20
    expected = []
    for k in range(pm.TAGS):
        bit = pm.pixel_bit(20, 2 * k)
        hits[first - latency + k] = [bit]
        trig.add(first + k)
        expected.append((k, k, first - latency + k, 0, [region_record({bit: 1})]))

    # two refused triggers, an early strobe between them, and the regions
    # hit in the refused crossings
    refused = [first + pm.TAGS, first + pm.TAGS + 1]
    trig.update(refused)
    region_r, region_q = (5, 25), (28, 3)
    for index in refused:
        hits[index - latency] = region_bits(*region_r, [0]) + region_bits(*region_q, [0])
    env.extra[strobe_cycle(env, refused[0]) + 5] = ([], 0, 0, 0)

    # the first trigger after a trailer reads a crossing close to them
    accepted = refused[-1] + 9
    near = region_bits(*region_r, [1]) + region_bits(*region_q, [1])
    hits[accepted - latency] = near
    trig.add(accepted)
    expected.append((0, pm.TAGS + 2, accepted - latency, pm.TRIG_LOST | pm.STROBE_ERR,
                     [region_record({near[0]: 1}), region_record({near[1]: 1})]))

    # counters, ERR and STATUS with every tag held
    await env.until(strobe_cycle(env, refused[-1]) + 21)
    seen = {}
    for name, addr in (('STATUS', pm.STATUS), ('CNT_TRIG', pm.CNT_TRIG),
                       ('CNT_REFUSED', pm.CNT_REFUSED), ('ERR', pm.ERR)):
        seen[name] = await env.read(addr, check=False)
    want = {'STATUS': pm.TAGS, 'CNT_TRIG': pm.TAGS + 2, 'CNT_REFUSED': 2,
            'ERR': pm.ERR_TRIG_REFUSED | pm.ERR_STROBE}
    env.log.info('with every tag held: %s, expected %s' % (seen, want))
    for name in want:
        if seen[name] != want[name]:
            env.error('%s reads %s with every tag held, expected 0x%x'
                      % (name, seen[name], want[name]))

    # one event out, then the accepted trigger
    ready.set(gate=lambda: env.trailers < 1)
    await env.wait_for(lambda: env.trailers >= 1, 200, 'first trailer')
    if env.cycle >= strobe_cycle(env, accepted) - pm.DECISION_MAX:
        env.error('the first trailer came too late for the trigger at strobe %d' % accepted)
    await env.crossings(accepted + 1 - env.strobe_index)
    ready.set(level=1)

    # eight hits in one region from the slot of a refused crossing on, so
    # the eighth is stored only if that slot was freed
    start = accepted + 30
    slot_bits = region_bits(*region_r, [2, 3])
    for k in range(pm.SLOTS):
        hits[start + k] = [slot_bits[k % 2]]
    trig.add(start + pm.SLOTS - 1 + latency)
    expected.append((1, pm.TAGS + 3, start + pm.SLOTS - 1, 0,
                     [region_record({slot_bits[1]: 1})]))
    await env.crossings(start + pm.SLOTS + latency + 4 - env.strobe_index)
    await env.drain()
    values = await env.check_counters()

    # events as the datasheet gives them
    matched = 0
    for number, (tag, l1id, bcid, flags, records) in enumerate(expected):
        if number >= len(env.kept):
            env.error('event %d not received' % number)
            continue
        words = env.kept[number][1]
        if expect_words(env, 'event %d' % number, words,
                        datasheet_words(tag, l1id, bcid, flags, records)):
            matched += 1
    l1ids = [(words[0] >> 41) & 0xFFFF for _, words, _ in env.kept]
    gap = l1ids[pm.TAGS] - l1ids[pm.TAGS - 1] if len(l1ids) > pm.TAGS else None
    env.log.info('refusal: %d of %d events as the datasheet gives, L1ID step across the refused '
                 'triggers %s (expected 3), CNT_REFUSED %s, CNT_HIT_LOST %s'
                 % (matched, len(expected), gap, values.get(pm.CNT_REFUSED),
                    values.get(pm.CNT_HIT_LOST)))
    if values.get(pm.CNT_HIT_LOST) != 0:
        env.error('CNT_HIT_LOST %s: a slot of a refused crossing was kept'
                  % values.get(pm.CNT_HIT_LOST))
    assert matched == len(expected) == env.stats['exact']
    env.assert_clean()
