# =============================================================================
# test_pix_modes.py
# Mode changes, masks and injection in mid-traffic
# =============================================================================

import random

import cocotb

import pix_model as pm
from pix_env import (XING, bring_up, datasheet_words, expect_words, keep_events, region_bits,
                     region_record, strobe_cycle, write_in)
from pix_traffic import Ready

ENABLED = pm.CTRL_ENABLE | pm.CTRL_TRIG_EN


def light(hits, bit, start, length):
    for index in range(start, start + length):
        hits.setdefault(index, []).append(bit)


class Expected:
    """Events by trigger strobe, with tags and L1IDs given in strobe order."""

    def __init__(self, latency):
        self.latency = latency
        self.events = {}

    def add(self, crossing, regions=(), flags=0, bcid=None):
        self.events[crossing + self.latency] = (crossing if bcid is None else bcid, flags,
                                                [region_record(tots) for tots in regions])

    def check(self, env, first_l1id=0, first_tag=0):
        matched = 0
        for number, index in enumerate(sorted(self.events)):
            bcid, flags, records = self.events[index]
            want = datasheet_words((first_tag + number) % pm.TAGS, first_l1id + number, bcid,
                                   flags, records)
            if number >= len(env.kept):
                env.error('event of the trigger at strobe %d not received' % index)
                continue
            if expect_words(env, 'event of the trigger at strobe %d' % index,
                            env.kept[number][1], want):
                matched += 1
        if len(env.kept) != len(self.events):
            env.error('%d events received, %d expected' % (len(env.kept), len(self.events)))
        return matched


async def scripted_start(dut, seed, latency, ready=None):
    env = await bring_up(dut, seed, latency, ready=ready, start_traffic=False)
    keep_events(env)
    hits, trig = {}, set()
    env.scripted(hits=hits, trig=trig, background=False)
    env.start_strobes(env.cycle + 3)
    return env, hits, trig


# =============================================================================
# CTRL.ENABLE and CTRL.TRIG_EN
# =============================================================================

@cocotb.test()
async def test_enable_and_trig_en(dut):
    seed = 4701
    latency = 16
    env, hits, trig = await scripted_start(dut, seed, latency)
    expected = Expected(latency)

    # ENABLE clear for strobes 34 to 37: an open hit closes, a hit in the gap
    # is not taken, and the trigger in the gap still reads its crossing out
    base = 30
    pixel_a = pm.pixel_bit(17, 40)
    pixel_b, pixel_c = pm.pixel_bit(50, 9), pm.pixel_bit(3, 60)
    light(hits, pixel_a, base, 12)
    light(hits, pixel_b, base + 5, 1)
    light(hits, pixel_c, base + 4 - latency, 1)
    expected.add(base + 4 - latency, [{pixel_c: 1}])
    expected.add(base, [{pixel_a: 4}])
    expected.add(base + 5)
    expected.add(base + 8, [{pixel_a: 4}])
    trig.update(expected.events)
    await env.crossings(base + 2)
    await write_in(env, pm.CTRL, pm.CTRL_TRIG_EN, strobe_cycle(env, base + 3) + 3)
    await env.crossings(base + 7 - env.strobe_index)
    await write_in(env, pm.CTRL, ENABLED, strobe_cycle(env, base + 7) + 6)

    # TRIG_EN clear from strobe 64: trig is ignored and the slot it would
    # have triggered expires, while the injection trigger still counts
    pixel_d = pm.pixel_bit(30, 30)
    light(hits, pixel_d, 50, 1)
    trig.update({50 + latency, 51 + latency})
    await env.crossings(62 - env.strobe_index)
    await env.write(pm.CTRL, pm.CTRL_ENABLE)
    if env.strobe_index > 64:
        env.error('TRIG_EN cleared only from strobe %d' % env.strobe_index)
    pixel_e = region_bits(25, 2, [3])[0]
    await env.inject([pixel_e], 3, trig=True)
    start = env.strobe_index
    expected.add(start, [{pixel_e: 3}], pm.INJECTED)
    await env.crossings(start + latency + 2 - env.strobe_index)
    await env.write(pm.CTRL, ENABLED)
    again = env.strobe_index + 2
    light(hits, pixel_d, again, 1)
    trig.add(again + latency)
    expected.add(again, [{pixel_d: 1}])
    await env.crossings(max(expected.events) + 4 - env.strobe_index)
    await env.drain()
    values = await env.check_counters()

    matched = expected.check(env)
    count = len(expected.events)
    env.log.info('ENABLE and TRIG_EN: %d of %d events as the datasheet gives, CNT_TRIG %s '
                 '(expected %d)' % (matched, count, values.get(pm.CNT_TRIG), count))
    if values.get(pm.CNT_TRIG) != count:
        env.error('CNT_TRIG %s, expected %d with trig ignored under TRIG_EN clear'
                  % (values.get(pm.CNT_TRIG), count))
    assert matched == count == env.stats['exact']
    env.assert_clean()


# =============================================================================
# LATENCY writes
# =============================================================================

@cocotb.test()
async def test_latency_writes(dut):
    seed = 4801
    latency = 20
    ready = Ready(seed + 2, duty=1.0)
    env, hits, trig = await scripted_start(dut, seed, latency, ready)
    expected = Expected(latency)

    # refused while enabled
    await env.crossings(4)
    await env.write_expect(pm.LATENCY, 16, 1)

    # refused with ENABLE clear while a slot waits
    pixel = pm.pixel_bit(40, 41)
    index = env.strobe_index + 1
    light(hits, pixel, index, 1)
    trig.add(index + latency)
    expected.add(index, [{pixel: 1}])
    await env.crossings(3)
    await env.write(pm.CTRL, pm.CTRL_TRIG_EN)
    await env.cycles(3 * XING)
    status = await env.read(pm.STATUS, check=False)
    if (status or 0) & pm.STATUS_IDLE:
        env.error('STATUS.IDLE set with a slot waiting: 0x%x' % status)
    await env.write_expect(pm.LATENCY, 16, 1)

    # refused with a tag held behind out_ready
    ready.set(level=0)
    await env.crossings(index + latency + 3 - env.strobe_index)
    status = await env.read(pm.STATUS, check=False)
    env.log.info('STATUS 0x%x with one event held and ENABLE clear' % (status or 0))
    if (status or 0) & pm.STATUS_IDLE or (status or 0) & 0x3F != 1:
        env.error('STATUS 0x%x with one tag held, expected 0x001' % (status or 0))
    await env.write_expect(pm.LATENCY, 16, 1)

    # accepted once IDLE reads set, within 20 cycles of the tag release in
    # the cycle after the last trailer
    ready.set(level=1)
    await env.wait_for(lambda: env.trailers >= 1, 400, 'held event')
    trailer = env.model.late.trailers[-1]
    idle_cycle = None
    for _ in range(40):
        item = await env.access(False, pm.STATUS, check=False)
        if (item['rdata'] or 0) & pm.STATUS_IDLE:
            idle_cycle = item['setup']
            break
    delay = idle_cycle - trailer if idle_cycle is not None else None
    env.log.info('STATUS.IDLE set %s cycles after the last trailer (limit 21)' % delay)
    if delay is None or delay > 21:
        env.error('STATUS.IDLE set %s cycles after the last trailer' % delay)
    await env.cycles(pm.SETTLE_CYCLES)
    await env.write_expect(pm.LATENCY, 16, 0)
    seen = await env.read(pm.LATENCY)
    if seen != 16:
        env.error('LATENCY reads %s after an accepted write of 16' % seen)

    # refused again while enabled, and the new latency in use
    await env.write(pm.CTRL, ENABLED)
    await env.write_expect(pm.LATENCY, 30, 1)
    expected.latency = 16
    index = env.strobe_index + 2
    light(hits, pixel, index, 2)
    trig.add(index + 16)
    expected.add(index, [{pixel: 2}])
    await env.crossings(index + 16 + 4 - env.strobe_index)
    await env.drain()
    await env.check_counters()

    matched = expected.check(env)
    env.log.info('LATENCY: %d of %d events as the datasheet gives, final LATENCY %s'
                 % (matched, len(expected.events), seen))
    assert matched == len(expected.events) == env.stats['exact']
    env.assert_clean()


# =============================================================================
# Writes between bx_strobe and the regions' strobe, and during a burst
# =============================================================================

@cocotb.test()
async def test_writes_between_strobes(dut):
    seed = 4901
    latency = 16
    rng = random.Random(seed)
    env, hits, trig = await scripted_start(dut, seed, latency)
    expected = Expected(latency)
    await env.crossings(4)

    # a pixel high at strobes i and i + 1, and a write completing o cycles
    # after strobe i that stops its samples: ToT 1 at every o
    placed = []
    for kind in ('CTRL', 'MASK_DATA'):
        for offset in range(XING):
            index = env.strobe_index + 2
            bit = pm.pixel_bit(4 + 6 * offset + (kind == 'MASK_DATA') * 3,
                               (5 + 7 * offset) % pm.PIX_COLS)
            light(hits, bit, index, 2)
            trig.add(index + latency)
            expected.add(index, [{bit: 1}])
            cycle = strobe_cycle(env, index) + offset
            if kind == 'CTRL':
                await write_in(env, pm.CTRL, pm.CTRL_TRIG_EN, cycle)
                await env.crossings(index + 2 - env.strobe_index)
                await env.write(pm.CTRL, ENABLED)
            else:
                word = bit // 32
                await env.write(pm.MASK_ADDR, word)
                await write_in(env, pm.MASK_DATA, 0xFFFFFFFF ^ (1 << (bit % 32)), cycle)
                await env.crossings(index + 2 - env.strobe_index)
                await env.write(pm.MASK_ADDR, word)
                await env.write(pm.MASK_DATA, 0xFFFFFFFF)
            placed.append((kind, offset))

    # INJ_CMD completing o cycles after strobe i starts at strobe i + 1
    target = pm.pixel_bit(33, 12)
    await env.set_inject_pixels([target])
    await env.write(pm.INJ_CTRL, 1 | pm.INJ_TRIG_BIT)
    for offset in range(XING):
        index = env.strobe_index + 2
        await write_in(env, pm.INJ_CMD, 1, strobe_cycle(env, index) + offset)
        expected.add(index + 1, [{target: 1}], pm.INJECTED)
        await env.crossings(index + 3 - env.strobe_index)

    # a trigger burst with a mask write and an injection in it, over pixels
    # that start a hit every third crossing
    await env.crossings(max(expected.events) + 1 - env.strobe_index)
    burst = env.strobe_index + 4
    block = region_bits(9, 18) + region_bits(10, 18)
    for bit in block:
        for index in range(burst - 2, burst + 24, 3):
            light(hits, bit, index, 2)
    injected = region_bits(2, 29, [0, 3])
    await env.set_inject_pixels(injected)
    await env.write(pm.INJ_CTRL, 4 | pm.INJ_TRIG_BIT)
    for index in range(burst, burst + 40):
        trig.add(index)
    await env.crossings(burst + 4 - env.strobe_index)
    await env.write(pm.MASK_ADDR, block[0] // 32)
    await env.write(pm.MASK_DATA, 0xFFFFFFFF ^ sum(1 << (bit % 32) for bit in block
                                                   if bit // 32 == block[0] // 32))
    masked = env.strobe_index
    await env.crossings(rng.randint(2, 5))
    await env.write(pm.INJ_CMD, 1)
    injection = env.strobe_index
    await env.crossings(burst + 40 + 4 - env.strobe_index)
    await env.drain()
    values = await env.check_counters()

    # the burst events come from the model, checked bit for bit above
    directed = len(expected.events)
    matched = 0
    for number, index in enumerate(sorted(expected.events)):
        bcid, flags, records = expected.events[index]
        if number < len(env.kept):
            want = datasheet_words(number % pm.TAGS, number, bcid, flags, records)
            matched += expect_words(env, 'event of the trigger at strobe %d' % index,
                                    env.kept[number][1], want)
    burst_events = len(env.kept) - directed
    env.log.info('PR-8: writes placed at offsets %s, %d of %d directed events as the datasheet '
                 'gives, burst of %d events with the mask write acting at strobe %d and the '
                 'injection starting at strobe %d, CNT_TRIG %s'
                 % (placed, matched, directed, burst_events, masked, injection,
                    values.get(pm.CNT_TRIG)))
    if burst_events != 40:
        env.error('%d events of the burst, expected 40 with the injection trigger merged'
                  % burst_events)
    assert matched == directed and env.stats['events'] == env.stats['exact']
    env.assert_clean()


# =============================================================================
# Mask window
# =============================================================================

@cocotb.test()
async def test_mask_window(dut):
    seed = 5001
    rng = random.Random(seed)
    env = await bring_up(dut, seed, 16, start_traffic=False)
    waits = []

    async def read_word():
        item = await env.access(False, pm.MASK_DATA)
        waits.append(item['waits'])
        return item['rdata'], item['slverr']

    # reset values, and the address advance wrapping to word 0
    bad = 0
    for select, reset in ((0, 0xFFFFFFFF), (1, 0)):
        await env.write(pm.MASK_ADDR, select << 8)
        for word in range(pm.MASK_WORDS):
            data, slverr = await read_word()
            if data != reset or slverr:
                bad += 1
                env.error('mask %d word %d reads %s after reset, expected 0x%08x'
                          % (select, word, data, reset))
        address = await env.read(pm.MASK_ADDR)
        if address != select << 8:
            env.error('MASK_ADDR 0x%x after 128 reads, expected 0x%x' % (address or 0,
                                                                       select << 8))

    # every word of both masks written, then read back
    written = {}
    for select in (0, 1):
        await env.write(pm.MASK_ADDR, select << 8)
        for word in range(pm.MASK_WORDS):
            value = rng.getrandbits(32)
            written[select, word] = value
            await env.write(pm.MASK_DATA, value)
    for select in (0, 1):
        await env.write(pm.MASK_ADDR, (select << 8) | 5)
        for step in range(pm.MASK_WORDS):
            word = (5 + step) % pm.MASK_WORDS
            data, slverr = await read_word()
            if data != written[select, word] or slverr:
                bad += 1
                env.error('mask %d word %d reads %s, written 0x%08x'
                          % (select, word, data, written[select, word]))

    # a read straight after the write of its word
    for _ in range(8):
        select, word = rng.randrange(2), rng.randrange(pm.MASK_WORDS)
        value = rng.getrandbits(32)
        await env.write(pm.MASK_ADDR, (select << 8) | word)
        await env.write(pm.MASK_DATA, value)
        await env.write(pm.MASK_ADDR, (select << 8) | word)
        data, slverr = await read_word()
        if data != value:
            bad += 1
            env.error('mask %d word %d reads %s straight after a write of 0x%08x'
                      % (select, word, data, value))
    address = await env.read(pm.MASK_ADDR)
    env.log.info('mask window: %d reads, %d wrong, wait states %d to %d (limit 16), '
                 'MASK_ADDR 0x%x at the end' % (len(waits), bad, min(waits), max(waits),
                                                address or 0))
    if max(waits) > 16:
        env.error('%d wait states on a MASK_DATA read' % max(waits))
    assert len(waits) == 4 * pm.MASK_WORDS + 8
    env.assert_clean()


# =============================================================================
# Mask writes in traffic
# =============================================================================

@cocotb.test()
async def test_mask_in_traffic(dut):
    seed = 5101
    latency = 16
    env, hits, trig = await scripted_start(dut, seed, latency)
    expected = Expected(latency)
    await env.crossings(4)

    # two whole words high for 12 strobes, each masked after a few strobes
    # and unmasked later, each write acting from the next strobe
    words = {0: 3, 127: 5}
    start = env.strobe_index + 2
    for word in words:
        for bit in range(32 * word, 32 * word + 32):
            light(hits, bit, start, 12)
    masked, reopen = {}, {}
    for word, strobes in sorted(words.items(), key=lambda item: item[1]):
        await env.crossings(start + strobes - env.strobe_index)
        await env.write(pm.MASK_ADDR, word)
        await env.write(pm.MASK_DATA, 0)
        masked[word] = env.strobe_index
    await env.crossings(start + 7 - env.strobe_index)
    for word in words:
        await env.write(pm.MASK_ADDR, word)
        await env.write(pm.MASK_DATA, 0xFFFFFFFF)
        reopen[word] = env.strobe_index

    # every region of a word closes at one strobe and keeps its slot, and
    # starts again when unmasked with the pixels still high
    crossings = {}
    for word in words:
        for bit in range(32 * word, 32 * word + 32):
            for crossing, tot in ((start, masked[word] - start),
                                  (reopen[word], start + 12 - reopen[word])):
                regions = crossings.setdefault(crossing, {})
                regions.setdefault(pm.PLACE[bit][0], {})[bit] = tot
    for crossing, regions in crossings.items():
        expected.add(crossing, list(regions.values()))
    env.log.info('mask words %s written to act from strobes %s, unmasked from %s, pixels high '
                 'from %d to %d' % (sorted(words), masked, reopen, start, start + 11))
    trig.update(expected.events)
    await env.crossings(max(expected.events) + 4 - env.strobe_index)
    await env.drain()
    await env.check_counters()

    matched = expected.check(env)
    env.log.info('mask in traffic: %d of %d events as the datasheet gives, %d records'
                 % (matched, len(expected.events), env.stats['records']))
    assert matched == len(expected.events) == env.stats['exact']
    env.assert_clean()


# =============================================================================
# Digital injection
# =============================================================================

@cocotb.test()
async def test_injection(dut):
    seed = 5301
    latency = 16
    env, hits, trig = await scripted_start(dut, seed, latency)
    expected = Expected(latency)
    await env.crossings(2)

    # one pixel in each of three column readers, and one whose enable bit
    # is clear, which the pulse must not reach
    targets = [pm.pixel_bit(5, 3), pm.pixel_bit(22, 30), pm.pixel_bit(61, 62)]
    blocked = pm.pixel_bit(40, 20)
    await env.set_inject_pixels(targets + [blocked])
    await env.write(pm.MASK_ADDR, blocked // 32)
    await env.write(pm.MASK_DATA, 0xFFFFFFFF ^ (1 << (blocked % 32)))

    # widths 1 to 15 with INJ_TRIG, an external trigger on the same strobe
    # for every third
    starts = {}
    for width in range(1, 16):
        await env.write(pm.INJ_CTRL, width | pm.INJ_TRIG_BIT)
        await env.write(pm.INJ_CMD, 1)
        start = env.strobe_index
        starts[width] = start
        expected.add(start, [{bit: width} for bit in targets], pm.INJECTED)
        if width % 3 == 0:
            trig.add(start + latency)
        await env.crossings(start + width + 1 - env.strobe_index)

    # INJ_TRIG clear: marked, read out by an external trigger only
    await env.write(pm.INJ_CTRL, 2)
    await env.write(pm.INJ_CMD, 1)
    start = env.strobe_index
    expected.add(start, [{bit: 2} for bit in targets], pm.INJECTED)
    trig.add(start + latency)
    await env.crossings(4)

    # a restart while the pulse runs, then a start with ENABLE clear
    await env.write(pm.INJ_CTRL, 10 | pm.INJ_TRIG_BIT)
    await env.write(pm.INJ_CMD, 1)
    first = env.strobe_index
    await env.crossings(3)
    await env.write(pm.INJ_CTRL, 3 | pm.INJ_TRIG_BIT)
    await env.write(pm.INJ_CMD, 1)
    second = env.strobe_index
    expected.add(first, [{bit: second + 3 - first} for bit in targets], pm.INJECTED)
    expected.add(second, [], pm.INJECTED)
    await env.crossings(second + 5 - env.strobe_index)
    await env.write(pm.CTRL, pm.CTRL_TRIG_EN)
    await env.write(pm.INJ_CTRL, 5 | pm.INJ_TRIG_BIT)
    await env.write(pm.INJ_CMD, 1)
    dark = env.strobe_index
    expected.add(dark, [], pm.INJECTED)
    await env.crossings(dark + latency + 4 - env.strobe_index)
    await env.drain()
    values = await env.check_counters()

    matched = expected.check(env)
    requested = len(expected.events)
    env.log.info('injection: starts at strobes %s, %d of %d events as the datasheet gives, '
                 'CNT_TRIG %s (expected %d, external triggers merged)'
                 % (starts, matched, requested, values.get(pm.CNT_TRIG), requested))
    if values.get(pm.CNT_TRIG) != requested:
        env.error('CNT_TRIG %s, expected %d' % (values.get(pm.CNT_TRIG), requested))
    assert matched == requested == env.stats['exact']
    env.assert_clean()
