# =============================================================================
# test_pix_reset_more.py
# First cycles after reset and state cleared by reset
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import (Env, bring_up, datasheet_words, expect_words, keep_events, region_record,
                     strobe_cycle, write_in)
from pix_traffic import Ready

RESET_VALUES = (
    (pm.ID,           pm.ID_VALUE),
    (pm.CTRL,         0x00000000),
    (pm.LATENCY,      0x00000064),
    (pm.STATUS,       0x00000100),
    (pm.FIFO_LEVEL0,  0x00000000),
    (pm.FIFO_LEVEL1,  0x00000000),
    (pm.ERR,          0x00000000),
    (pm.IRQ_EN,       0x00000000),
    (pm.INJ_CTRL,     0x00000001),
    (pm.MASK_ADDR,    0x00000000),
    (pm.CNT_TRIG,     0x00000000),
    (pm.CNT_REFUSED,  0x00000000),
    (pm.CNT_EVENTS,   0x00000000),
    (pm.CNT_HIT_LOST, 0x00000000),
)


def check_kept(env, expected, since, what):
    """Events received since index `since` against (tag, l1id, bcid, flags, records)."""
    matched = 0
    kept = env.kept[since:]
    for number, (tag, l1id, bcid, flags, records) in enumerate(expected):
        if number >= len(kept):
            env.error('%s: event %d not received' % (what, number))
            continue
        if expect_words(env, '%s, event %d' % (what, number), kept[number][1],
                        datasheet_words(tag, l1id, bcid, flags, records)):
            matched += 1
    if len(kept) != len(expected):
        env.error('%s: %d events received, %d expected' % (what, len(kept), len(expected)))
    return matched


# =============================================================================
# An access, strobes and triggers in the first cycles after reset
# =============================================================================

@cocotb.test()
async def test_first_cycles_after_reset(dut):
    seed = 9101
    latency = 16
    env = Env(dut, seed, apb_gaps=0.0)
    keep_events(env)
    hits, trig = {}, set()
    env.scripted(hits=hits, trig=trig, background=False)
    marks = {}
    pixel = pm.pixel_bit(26, 37)

    def first_cycles(release):
        # strobes with trig in cycles r and r + 1 are not sampled, and the
        # strobe in r + 2 is crossing 0
        marks['release'] = release
        marks['item'] = env.apb.submit(False, pm.ID, check=False, at=release + marks['offset'])
        marks['first'] = env.strobe_index
        env.extra[release] = ([pixel], 1, 1, 1)
        env.extra[release + 1] = ([pixel], 1, 1, 1)
        env.start_strobes(release + 2)
        trig.add(env.strobe_index)
        hits[env.strobe_index] = [pixel]

    env.release_hook = first_cycles
    matched, total, waits = 0, 0, {}
    for offset in (0, 1, 2):
        marks['offset'] = offset
        if offset == 0:
            # the run starts from a random state, under this first reset
            await env.start()
        else:
            await env.crossings(env.rng.randint(3, 9))
            env.assert_reset()
            await env.cycles(env.rng.randint(2, 6))
            env.release_reset()
        await env.wait_for(lambda: marks.get('item', {}).get('cycle') is not None, 40,
                           'the access after reset')
        item = marks.pop('item')
        release, first = marks['release'], marks['first']
        waits[offset] = item['waits']
        if item['waits'] != 2 - offset or item['cycle'] != release + 3:
            env.error('ID read set up in r + %d: %s wait states, completed in r + %s'
                      % (offset, item['waits'], item['cycle'] - release))
        if item['rdata'] != pm.ID_VALUE or item['slverr']:
            env.error('ID read after reset: 0x%x, pslverr %s' % (item['rdata'] or 0,
                                                                 item['slverr']))
        await env.configure(latency=latency)
        enabled = env.strobe_index - first

        # a trigger at every crossing from here to the one that reads the hit,
        # those before 16 reading ring entries not written since reset
        since = len(env.kept)
        hit_crossing = enabled + 1
        hits[first + hit_crossing] = [pixel]
        last = hit_crossing + latency
        expected = []
        for crossing in range(enabled, last + 1):
            trig.add(first + crossing)
            read = crossing - latency
            records = [region_record({pixel: 1})] if read == hit_crossing else []
            expected.append((len(expected), len(expected), max(read, 0), 0, records))
        await env.crossings(first + last + 2 - env.strobe_index)
        await env.drain()
        err = await env.read(pm.ERR, check=False)
        if err:
            env.error('ERR 0x%x after reset %d' % (err, offset))
        matched += check_kept(env, expected, since, 'reset with the access in r + %d' % offset)
        total += len(expected)
        env.log.info('PR-4: reset %d, triggers from crossing %d, %d events, %d of them reading '
                     'unwritten entries, access wait states %d'
                     % (offset, enabled, len(expected), latency - enabled, item['waits']))
    await env.check_counters()
    env.log.info('first cycles after reset: wait states by setup cycle r + k %s (expected 2, 1, '
                 '0), %d of %d events as the datasheet gives' % (waits, matched, total))
    assert matched == total == env.stats['exact']
    env.assert_clean()


# =============================================================================
# Reset in mid-event with pending flags, an armed injection and irq
# =============================================================================

@cocotb.test()
async def test_reset_clears_state(dut):
    seed = 9201
    latency = 16
    ready = Ready(seed + 2, duty=0.0)
    env = await bring_up(dut, seed, latency, ready=ready, start_traffic=False)
    keep_events(env)
    hits, trig = {}, set()
    env.scripted(hits=hits, trig=trig, background=False)
    env.start_strobes(env.cycle + 3)

    # 33 triggers behind out_ready, the last refused, then an early strobe,
    # so TRIG_LOST and STROBE_ERR are pending
    first = 17
    for k in range(pm.TAGS + 1):
        hits[first - latency + k] = [pm.pixel_bit(2 * (k % 32) + 1, 3 + k % 50),
                                     pm.pixel_bit(40, k + 10)]
        trig.add(first + k)
    last = first + pm.TAGS
    env.extra[strobe_cycle(env, last) + 4] = ([], 1, 1, 1)

    # masks and IRQ_EN away from their reset values
    masked = pm.pixel_bit(7, 7)
    await env.write(pm.MASK_ADDR, masked // 32)
    await env.write(pm.MASK_DATA, 0)
    await env.set_inject_pixels([pm.pixel_bit(9, 9)])
    await env.write(pm.INJ_CTRL, 3 | pm.INJ_TRIG_BIT)
    await env.crossings(last + 3 - env.strobe_index)
    await env.write(pm.IRQ_EN, 0x7)
    await env.cycles(pm.SETTLE_CYCLES)
    irq = env.h['irq'].value
    before = {addr: await env.read(addr, check=False) for addr in (pm.ERR, pm.CNT_REFUSED,
                                                                   pm.STATUS)}
    env.log.info('before reset: irq %s, ERR 0x%x, CNT_REFUSED %s, STATUS 0x%x'
                 % (irq, before[pm.ERR] or 0, before[pm.CNT_REFUSED], before[pm.STATUS] or 0))
    if int(irq) != 1 or before[pm.CNT_REFUSED] != 1:
        env.error('irq %s and CNT_REFUSED %s before reset, expected 1 and 1'
                  % (irq, before[pm.CNT_REFUSED]))

    # two words of an event taken, then an injection armed after a strobe
    # and reset before the next, with trig and hits at the strobes in reset
    ready.set(gate=lambda: env.current is None or len(env.current[0]) < 2)
    await env.wait_for(lambda: env.current is not None and len(env.current[0]) >= 2, 400,
                       'two words of an event')
    index = env.strobe_index + 1
    await write_in(env, pm.INJ_CMD, 1, strobe_cycle(env, index) + 1)
    for k in range(index + 1, index + 4):
        trig.add(k)
        hits[k] = [pm.pixel_bit(9, 9), pm.pixel_bit(50, 50)]
    marks = {}

    def restart(release):
        marks['first'] = env.strobe_index
        env.start_strobes(release + 2)
    env.release_hook = restart
    env.assert_reset()
    valid = env.h['out_valid'].value
    await env.cycles(25)
    env.release_reset()
    await env.cycles(3)
    env.release_hook = None
    ready.set(level=1)

    # every register and both masks at reset values
    wrong = 0
    for addr, value in RESET_VALUES:
        seen = await env.read(addr, check=False)
        if seen != value:
            wrong += 1
            env.error('register 0x%02x reads %s after reset, expected 0x%08x'
                      % (addr, seen, value))
    for select, word, value in ((0, masked // 32, 0xFFFFFFFF), (1, pm.pixel_bit(9, 9) // 32, 0)):
        await env.write(pm.MASK_ADDR, (select << 8) | word)
        seen = await env.read(pm.MASK_DATA)
        if seen != value:
            wrong += 1
            env.error('mask %d word %d reads %s after reset' % (select, word, seen))

    # tag 0, L1ID 0, no flags, no injection from before the reset
    await env.configure(latency=latency)
    base = marks['first']
    hit_crossing = env.strobe_index - base + 1
    hits[base + hit_crossing] = [masked]
    since = len(env.kept)
    expected = []
    for crossing in (latency, latency + 1, hit_crossing + latency):
        trig.add(base + crossing)
        records = ([region_record({masked: 1})] if crossing == hit_crossing + latency else [])
        expected.append((len(expected), len(expected), crossing - latency, 0, records))
    await env.crossings(base + hit_crossing + latency + 3 - env.strobe_index)
    await env.drain()
    values = await env.check_counters()
    matched = check_kept(env, expected, since, 'after reset')
    env.log.info('PR-9: out_valid %s when reset cut the event, %d event cut short, %d of %d '
                 'events after reset as the datasheet gives, %d registers or mask words off '
                 'their reset value, CNT_TRIG %s' % (valid, env.stats['cut_short'], matched,
                                                    len(expected), wrong,
                                                    values.get(pm.CNT_TRIG)))
    if int(valid) != 1 or env.stats['cut_short'] != 1:
        env.error('reset did not cut an event short')
    assert matched == len(expected) and wrong == 0
    assert env.stats['events'] == env.stats['exact']
    env.assert_clean()
