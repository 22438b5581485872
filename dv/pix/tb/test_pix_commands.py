# =============================================================================
# test_pix_commands.py
# Bunch and event counter resets with triggers
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import bring_up, datasheet_words, expect_words, keep_events
from pix_traffic import Ready


def datasheet_events(count, trig, bcr, ecr, disabled, latency):
    """(strobe, L1ID, BCID) of every trigger, with every strobe applied."""
    bcids, events, l1id = [], [], 0
    for index in range(count):
        if index in bcr or not bcids:
            bcids.append(0)
        else:
            bcids.append((bcids[-1] + 1) % pm.BCIDS)
        if index in ecr:
            l1id = 0
        if index in trig and index not in disabled:
            events.append((index, l1id, bcids[index - latency]))
            l1id = (l1id + 1) % pm.L1IDS
    return events


@cocotb.test()
async def test_bcr_ecr_with_triggers(dut):
    seed = 3101
    latency = 16
    ready = Ready(seed + 2, duty=0.0)
    env = await bring_up(dut, seed, latency, ready=ready, start_traffic=False)
    keep_events(env)
    trig, bcr, ecr = set(), set(), set()
    disabled = set()
    env.scripted(trig=trig, bcr=bcr, ecr=ecr, background=False)
    env.start_strobes(env.cycle + 3)

    # ecr and bcr with a trigger, then triggers of the bcr crossing, all held
    # behind out_ready, and a second pair while those wait
    trig.update({18, 19, 20, 21, 22, 37, 38, 39})
    ecr.update({21, 40})
    bcr.update({21, 40})
    trig.add(40)
    await env.crossings(45)
    held = await env.read(pm.STATUS, check=False)
    env.log.info('STATUS 0x%x with 9 events held behind out_ready' % (held or 0))
    if (held or 0) & 0x3F != 9:
        env.error('STATUS.HELD %s, expected 9' % ((held or 0) & 0x3F))
    ready.set(level=1)

    # ecr and bcr alone, then triggers after them
    ecr.add(50)
    bcr.add(52)
    trig.update({51, 53, 52 + latency, 53 + latency})
    await env.crossings(53 + latency + 2 - env.strobe_index)

    # ecr and bcr with CTRL clear, where trig is ignored
    await env.write(pm.CTRL, 0)
    start = env.strobe_index + 1
    disabled.update(range(start, start + 4))
    trig.update({start + 1, start + 2})
    ecr.add(start + 1)
    bcr.add(start + 2)
    await env.crossings(4)
    await env.write(pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_TRIG_EN)
    resume = env.strobe_index + 1
    trig.update({resume + 1, start + 2 + latency})
    await env.crossings(start + 2 + latency + 4 - env.strobe_index)
    await env.drain()
    await env.check_counters()

    # events as the datasheet gives them
    expected = datasheet_events(env.strobe_index, trig, bcr, ecr, disabled, latency)
    matched = 0
    for number, (index, l1id, bcid) in enumerate(expected):
        if number >= len(env.kept):
            env.error('event of the trigger at strobe %d not received' % index)
            continue
        want = datasheet_words(number % pm.TAGS, l1id, bcid, 0)
        if expect_words(env, 'event of the trigger at strobe %d' % index, env.kept[number][1],
                        want):
            matched += 1
    if len(env.kept) != len(expected):
        env.error('%d events received, %d expected' % (len(env.kept), len(expected)))
    summary = ['%d:%d/%d' % (index, l1id, bcid) for index, l1id, bcid in expected]
    env.log.info('PR-8: strobe:L1ID/BCID of the triggers %s' % ' '.join(summary))
    env.log.info('commands: %d of %d events as the datasheet gives, %d equal to the model'
                 % (matched, len(expected), env.stats['exact']))
    assert matched == len(expected) == env.stats['exact']
    env.assert_clean()
