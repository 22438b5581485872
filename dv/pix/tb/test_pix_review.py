# =============================================================================
# test_pix_review.py
# Cases of the plan review findings
# =============================================================================

import random

import cocotb

import pix_model as pm
from pix_env import XING, bring_up, design_traffic, region_bits, strobe_cycle
from pix_traffic import Ready


def core_region(column, core_row, index):
    """Region column and row of region index of a core."""
    return 4 * column + index % 4, 4 * core_row + index // 4


def some_pixels(rng):
    return rng.sample(range(4), rng.randint(1, 4))


async def status_held(env):
    value = await env.read(pm.STATUS, check=False)
    return (value or 0) & 0x3F


# =============================================================================
# PR-2: column FIFOs under backpressure
# =============================================================================

@cocotb.test()
async def test_pr2_backpressure_many_records(dut):
    seed = 2201
    latency = 48
    rng = random.Random(seed)
    ready = Ready(seed + 2, duty=0.0, runs=True)
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed), ready=ready,
                         start_traffic=False)

    # six crossings with 40 regions hit in every column, none hit again while
    # their records wait, so a region never fills and both slot-hold bounds agree
    frames = [6 + 3 * k for k in range(6)]
    hits = {}
    for frame in frames:
        bits, longer = [], []
        for column in range(pm.PIX_COLS // 8):
            for index in rng.sample(range(128), 40):
                col, row = 4 * column + index % 4, index // 4
                chosen = region_bits(col, row, some_pixels(rng))
                bits += chosen
                longer += [bit for bit in chosen if rng.random() < 0.3]
        hits[frame] = bits
        hits[frame + 1] = longer
    env.scripted(hits=hits, trig={frame + latency for frame in frames}, background=False)
    env.start_strobes(env.cycle + 3)
    await env.crossings(frames[-1] + latency + 4)
    await env.cycles(600)

    # every column FIFO full behind the stopped output
    level_words = [await env.read(pm.FIFO_LEVEL0, check=False),
                   await env.read(pm.FIFO_LEVEL1, check=False)]
    levels = [((level_words[column // 4] or 0) >> (8 * (column % 4))) & 0xFF
              for column in range(8)]
    held = await status_held(env)
    waiting = [sum(1 for event in env.model.events
                   for region in event.regions if pm.region_coords(region)[0] // 4 == column)
               for column in range(8)]
    env.log.info('PR-2: records waiting per column %s, FIFO levels %s, %d tags held'
                 % (waiting, levels, held))
    if levels != [pm.FIFO_DEPTH] * 8:
        env.error('FIFO levels %s with out_ready low and more records waiting' % levels)
    if held != len(frames):
        env.error('STATUS.HELD %d, expected %d' % (held, len(frames)))

    ready.set(duty=0.4)
    await env.drain()
    await env.check_counters()
    env.log.info('PR-2: %d events, %d records, %d equal bit for bit, %d within the bounds'
                 % (env.stats['events'], env.stats['records'], env.stats['exact'],
                    env.stats['bound']))
    assert env.stats['events'] == len(frames) == env.stats['exact']
    assert min(waiting) > 6 * 16
    env.assert_clean()


# =============================================================================
# PR-3: every tag held, then one reused
# =============================================================================

@cocotb.test()
async def test_pr3_all_tags_held_then_reuse(dut):
    seed = 3301
    latency = 32
    rng = random.Random(seed)
    ready = Ready(seed + 2, duty=0.0)
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed), ready=ready,
                         start_traffic=False)

    start = latency + 8
    reuse = start + 75
    triggers = set(range(start, start + pm.TAGS + 1)) | {reuse, reuse + 1}
    hits = {}
    for index in sorted(triggers):
        crossing = index - latency
        hits[crossing] = [bit for column in range(8)
                          for bit in region_bits(4 * column + rng.randrange(4),
                                                 rng.randrange(32), some_pixels(rng))]
    env.scripted(hits=hits, trig=triggers)
    env.start_strobes(env.cycle + 3)
    await env.crossings(start + pm.TAGS + 4)
    held = await status_held(env)
    if held != pm.TAGS:
        env.error('STATUS.HELD %d after %d triggers, expected %d' % (held, pm.TAGS + 1, pm.TAGS))

    # one event out, the other 31 wait
    ready.set(gate=lambda: env.trailers < 1)
    await env.wait_for(lambda: env.trailers >= 1, 2000, 'first trailer')
    await env.cycles(3 * XING)
    held = await status_held(env)
    if held != pm.TAGS - 1:
        env.error('STATUS.HELD %d after one trailer, expected %d' % (held, pm.TAGS - 1))
    if env.strobe_index >= reuse - 2:
        env.error('the reuse trigger came before the first trailer')
    await env.crossings(reuse + 4 - env.strobe_index)
    held = await status_held(env)
    if held != pm.TAGS:
        env.error('STATUS.HELD %d after the reuse, expected %d' % (held, pm.TAGS))

    model = env.model.late
    reused = model.events[pm.TAGS] if len(model.events) > pm.TAGS else None
    if reused is None or reused.tag != 0 or not reused.flags & pm.TRIG_LOST:
        env.error('the model does not reuse tag 0 with TRIG_LOST: %s'
                  % (reused.text() if reused else 'no event'))
    ready.set(duty=0.5)
    await env.drain()
    await env.check_counters()
    env.log.info('PR-3: %d events, %d refused, reused tag %s'
                 % (env.stats['events'], model.totals['refused'],
                    reused.tag if reused else None))
    assert env.stats['events'] == pm.TAGS + 1 == env.stats['exact']
    assert model.totals['refused'] == 2
    env.assert_clean()


# =============================================================================
# PR-4: triggers that read ring entries not written since reset
# =============================================================================

def first_index_after(env, cycle):
    """Strobe index of the first regular strobe in cycle or later."""
    return env.strobe_index + max(0, -(-(cycle - env.next_strobe) // XING))


@cocotb.test()
async def test_pr4_triggers_after_reset(dut):
    seed = 4401
    latency = 500
    rng = random.Random(seed)
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed),
                         ready=Ready(seed + 2, duty=0.5), start_traffic=False)

    # from the random start state: triggers in the first L crossings, and some
    # after, with lost hits and injections written into the ring for later
    dense = {}
    for index in range(400, 500):
        dense[index] = [bit for col, row in ((3, 3), (17, 9), (30, 30))
                        for bit in region_bits(col, row, (0, 1) if index % 2 else (2, 3))]
    trig = {3, 50, 200, 399, 499, 500, 501, 650}
    env.scripted(hits=dense, trig=trig, bcr={7})
    env.start_strobes(env.cycle + 3)
    for index in (430, 455, 480):
        await env.crossings(index - env.strobe_index)
        await env.inject(region_bits(rng.randrange(32), rng.randrange(32)), rng.randint(1, 4),
                         trig=False)
    await env.crossings(700 - env.strobe_index)

    # ring entries that reset leaves behind with flags set
    ring = env.model.late.ring
    stale = [tick for tick in range(pm.TICKS - 100, pm.TICKS)
             if ring[tick] is not None and (ring[tick][1] or ring[tick][2])]
    env.log.info('PR-4: %d stale ring entries with flags in ticks 412 to 511' % len(stale))

    # reset in mid-traffic, L back to 100
    env.assert_reset()
    await env.cycles(6)
    env.release_reset()
    await env.cycles(1)
    first = first_index_after(env, env.sample_from)
    chosen = sorted({tick - (pm.TICKS - 100) for tick in stale if tick - 412 >= 3}
                    | {3, 20, 60, 99})
    for crossing in chosen + [100, 101, 150]:
        trig.add(first + crossing)
    await env.write(pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_TRIG_EN)
    await env.crossings(first + 160 - env.strobe_index)
    await env.drain()
    await env.check_counters()

    # events of entries not written since the second reset
    model = env.model.late
    unwritten = [event for event in model.events[model.first_event:] if event.crossing is None]
    for event in unwritten:
        if event.bcid or event.flags & (pm.HIT_LOST | pm.INJECTED) or event.records:
            env.error('model event %d of an unwritten entry: %s' % (event.index, event.text()))
    env.log.info('PR-4: %d events after the reset read unwritten entries, %d stale flagged '
                 'entries among them, %d events in all, %d equal bit for bit'
                 % (len(unwritten), len([c for c in chosen if c + 412 in stale]),
                    env.stats['events'], env.stats['exact']))
    assert len(unwritten) >= len(chosen)
    assert env.stats['events'] == env.stats['exact'] + env.stats['bound']
    env.assert_clean()


# =============================================================================
# PR-5: records of two cores of one column
# =============================================================================

@cocotb.test()
async def test_pr5_two_cores_one_column(dut):
    seed = 5501
    latency = 20
    rng = random.Random(seed)
    env = await bring_up(dut, seed, latency, ready=Ready(seed + 2, duty=0.7, runs=True),
                         start_traffic=False)
    hits, trig = {}, set()
    env.scripted(hits=hits, trig=trig, background=False)
    env.start_strobes(env.cycle + 3)
    await env.crossings(5)

    # the finding's case first, then random pairs of cores
    cases = [(0, 0, 1, [2, 7], [0])]
    for _ in range(15):
        column = rng.randrange(8)
        low, high = sorted(rng.sample(range(8), 2))
        if rng.random() < 0.4 and low < 7:
            high = low + 1
        cases.append((column, low, high, rng.sample(range(16), rng.randint(1, 6)),
                      rng.sample(range(16), rng.randint(1, 6))))
    previous = None
    for number, (column, low, high, first, second) in enumerate(cases):
        bits = []
        for core_row, indices in ((low, first), (high, second)):
            for index in indices:
                bits += region_bits(*core_region(column, core_row, index), some_pixels(rng))
        if number % 2 == 0:
            previous = await env.inject(bits, rng.randint(1, 5), previous=previous)
        else:
            index = env.strobe_index + 2
            hits[index] = bits
            trig.add(index + latency)
        await env.crossings(latency + 6)
    await env.drain()
    await env.check_counters()

    # records of every event in core row, then region index order
    for index, event in enumerate(env.model.events):
        keys = [pm.readout_key(region) for region in event.regions]
        if keys != sorted(keys):
            env.error('model event %d out of readout order' % index)
    records = sum(len(event.records) for event in env.model.events)
    env.log.info('PR-5: %d cases, %d events, %d records, %d equal bit for bit'
                 % (len(cases), env.stats['events'], records, env.stats['exact']))
    assert env.stats['events'] == len(cases) == env.stats['exact']
    env.assert_clean()


# =============================================================================
# PR-8: requests that meet in one cycle
# =============================================================================

async def measure_writes(env, writes):
    """Cycles from setup to completion of a write to each address."""
    durations = {}
    for addr, value in writes:
        item = await env.write(addr, value)
        durations[addr] = item['cycle'] - item['setup']
    return durations


async def write_in_cycle(env, addr, data, cycle, durations):
    """A write whose transfer completes in the given cycle."""
    item = await env.write(addr, data, at=cycle - durations[addr])
    if item.get('cycle') != cycle:
        env.error('write 0x%02x completed in cycle %s, not %d' % (addr, item.get('cycle'),
                                                                   cycle))
    return item


@cocotb.test()
async def test_pr8_collisions(dut):
    seed = 8801
    latency = 24
    ready = Ready(seed + 2, duty=0.8)
    env = await bring_up(dut, seed, latency, ready=ready, start_traffic=False)
    hits, trig, ecr = {}, set(), set()
    env.scripted(hits=hits, trig=trig, ecr=ecr, background=False)
    env.start_strobes(env.cycle + 3)
    await env.crossings(4)
    durations = await measure_writes(env, ((pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_TRIG_EN),
                                           (pm.MASK_ADDR, 0), (pm.MASK_DATA, 0xFFFFFFFF),
                                           (pm.INJ_CMD, 0)))
    env.log.info('PR-8: write durations from setup %s' % durations)

    # ecr with trig, then plain triggers
    base = env.strobe_index + 2
    for offset in range(4):
        trig.add(base + offset)
    ecr.add(base + 2)
    ecr.add(base + 6)
    trig.add(base + 7)
    await env.crossings(12)
    l1ids = [event.l1id for event in env.model.events]
    env.log.info('PR-8: L1IDs with ecr %s' % l1ids)

    # external and injection trigger at one strobe
    bit = pm.pixel_bit(9, 9)
    await env.set_inject_pixels([bit])
    await env.write(pm.INJ_CTRL, 2 | pm.INJ_TRIG_BIT)
    counted = env.model.late.counters['trig']
    await env.write(pm.INJ_CMD, 1)
    started = env.strobe_index
    trig.add(started + latency)
    await env.crossings(latency + 4)
    both = env.model.late.counters['trig'] - counted
    if both != 1:
        env.error('external and injection trigger counted %d times by the model' % both)

    # CTRL, MASK_DATA and INJ_CMD writes completing in a strobe cycle and the one after
    await write_in_cycle(env, pm.CTRL, pm.CTRL_TRIG_EN, strobe_cycle(env, env.strobe_index + 3),
                         durations)
    await env.crossings(2)
    placements = []
    pixel = pm.pixel_bit(20, 21)
    for offset, enable in ((0, True), (1, False), (1, True), (0, False)):
        index = env.strobe_index + 3
        cycle = strobe_cycle(env, index) + offset
        hits[index] = hits[index + 1] = [pixel]
        trig.update({index + latency, index + 1 + latency})
        await write_in_cycle(env, pm.CTRL, pm.CTRL_TRIG_EN | (pm.CTRL_ENABLE if enable else 0),
                             cycle, durations)
        placements.append(('CTRL', offset))
        await env.crossings(3)
    await env.write(pm.CTRL, pm.CTRL_TRIG_EN | pm.CTRL_ENABLE)
    for offset in (0, 1):
        index = env.strobe_index + 3
        word = pixel // 32
        hits[index] = hits[index + 1] = [pixel]
        trig.update({index + latency, index + 1 + latency})
        await env.write(pm.MASK_ADDR, word)
        await write_in_cycle(env, pm.MASK_DATA, 0xFFFFFFFF & ~(1 << (pixel % 32)),
                             strobe_cycle(env, index) + offset, durations)
        placements.append(('MASK_DATA', offset))
        await env.crossings(3)
        await env.write(pm.MASK_ADDR, word)
        await env.write(pm.MASK_DATA, 0xFFFFFFFF)
    for offset in (0, 1):
        index = env.strobe_index + 3
        await write_in_cycle(env, pm.INJ_CMD, 1, strobe_cycle(env, index) + offset, durations)
        placements.append(('INJ_CMD', offset))
        await env.crossings(3)
    await env.crossings(latency + 4)
    await env.drain()

    # trailer against the tag limit
    await tag_limit_trials(env, ready, trig)
    await env.drain()
    await env.check_counters()
    env.log.info('PR-8: writes placed %s, %d events, %d equal bit for bit'
                 % (placements, env.stats['events'], env.stats['exact']))
    assert l1ids[:5] == [0, 1, 0, 1, 0]
    assert env.stats['events'] == env.stats['exact']
    env.assert_clean()


async def tag_limit_trials(env, ready, trig):
    """Every tag held, then the oldest trailer taken a few cycles before, in
    or after the strobe of a new trigger."""
    ready.set(level=0)
    base = env.strobe_index + 3
    trig.update(range(base, base + pm.TAGS))
    await env.crossings(pm.TAGS + 5)

    state = {}

    def gate():
        # the oldest event's words up to its trailer, the trailer in the
        # target cycle only, then nothing
        if state.get('done') or not int(env.h['out_valid'].value):
            return 0
        if int(env.h['out_data'].value) >> 62 != pm.TRAILER:
            return 1
        state['presented'] = True
        if env.cycle == state.get('target'):
            state['done'] = True
            return 1
        return 0

    outcomes = {}
    for offset in (-3, -1, 0, 1, 4, -2):
        refused = await env.read(pm.CNT_REFUSED, check=False)
        state.clear()
        ready.set(gate=gate)
        await env.wait_for(lambda: state.get('presented'), 500, 'a trailer at the output')
        index = env.strobe_index + 2
        state['target'] = strobe_cycle(env, index) + offset
        trig.add(index)
        await env.crossings(5)
        after = await env.read(pm.CNT_REFUSED, check=False)
        outcomes[offset] = 'refused' if after != refused else 'accepted'
        if (outcomes[offset] == 'refused') != (offset >= 0):
            env.error('trailer taken %d cycles from the strobe: trigger %s'
                      % (offset, outcomes[offset]))
        if outcomes[offset] == 'refused':
            trig.add(env.strobe_index + 2)
            await env.crossings(5)
    env.log.info('PR-8: trailer offset from the trigger strobe and outcome %s' % outcomes)
    ready.set(level=1)
