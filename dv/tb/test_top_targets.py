# =============================================================================
# test_top_targets.py
# The three measured targets
# =============================================================================

import random

import cocotb

from test_top_recovery import recoveries, loss_text
from vmt_env import Env, bring_up, crossings_param
from vmt_links import outer_phases, hold_skew

TARGET_CROSSINGS = 20000


def random_plan(n):
    return {'muons': (0, 4), 'noise': 0.02}


def target2_plan(n):
    """Worst-case crossings alone or in pairs, six or twelve empty crossings after."""
    block = n // 20
    pair = random.Random(block).random() < 0.5
    phase = n % 20
    if phase == 0 or (pair and phase == 1):
        return {'worst': 12}
    if phase >= (14 if pair else 8):
        return {'muons': (0, 2), 'noise': 0.01}
    return {'empty': True}


# =============================================================================
# Target 1: exact latency
# =============================================================================

async def exact_latency(dut, seed, latency):
    crossings = crossings_param(TARGET_CROSSINGS)

    # TIMEOUT and BUSY may occur in this traffic, since engine timing is not modelled;
    # every word still has to leave at exactly t + L in identifier order
    env = await bring_up(dut, seed, bank={'latency': latency}, traffic_plan=random_plan,
                         round_trip=12 if latency < 100 else 24, spread=6, backpressure=0.1,
                         reply_gap=0.05, loose=True)
    start = env.stats['words']
    late_or_early = []

    def hook(cycle, word, expected):
        if cycle != expected.release:
            late_or_early.append(cycle - expected.release)
    env.word_hooks.append(hook)
    await env.cycles(10 * crossings)
    words = env.stats['words'] - start
    timing_errors = sum(1 for e in env.errors if 'missing word' in e or 'unexpected word' in e)
    env.log.info('TARGET 1 L=%d: %d crossings, %d words, spread %d cycles, %d timing errors, '
                 '%d rejected (%d TIMEOUT, %d BUSY)'
                 % (latency, crossings, words, max(map(abs, late_or_early), default=0),
                    timing_errors, env.stats['rejected'], env.stats['timeout'], env.stats['busy']))
    assert words >= crossings - latency // 10 - 2
    assert timing_errors == 0 and not late_or_early
    env.assert_clean()


@cocotb.test()
async def test_target1_latency_80(dut):
    await exact_latency(dut, 901, 80)


@cocotb.test()
async def test_target1_latency_200(dut):
    await exact_latency(dut, 902, 200)


# =============================================================================
# Target 2: no timeout with worst-case crossings
# =============================================================================

@cocotb.test()
async def test_target2_no_timeout(dut):
    crossings = crossings_param(TARGET_CROSSINGS)
    env = await bring_up(dut, 903, bank={'latency': 200}, traffic_plan=target2_plan,
                         round_trip=24, spread=0)
    await env.cycles(10 * crossings)
    worst = sum(1 for _, _, x in env.words if x.n == 12)
    env.log.info('TARGET 2: %d crossings, %d worst-case crossings of 12 candidates, '
                 '%d TIMEOUT, %d BUSY words'
                 % (crossings, worst, env.stats['timeout'], env.stats['busy']))
    assert worst >= crossings // 20
    assert env.stats['timeout'] == 0 and env.stats['busy'] == 0
    env.assert_clean()


# =============================================================================
# Target 3: flag mismatch in its own word, recovery bound
# =============================================================================

async def flag_mismatch_and_recovery(dut, seed, skew):
    crossings = crossings_param(TARGET_CROSSINGS)
    rng = random.Random(seed)
    env = Env(dut, seed, traffic_plan=lambda n: {'muons': (0, 2), 'noise': 0.01},
              round_trip=20, spread=4, phases=outer_phases(seed, skew), skew=skew)
    hold_skew(env.lanes, at_markers=False)
    await env.start()
    await env.setup()
    await env.enable_when_quiet()
    await env.wait_first_word()
    hold_skew(env.lanes)

    faults = []
    serial = env.lanes.next_serial + 20
    end = env.lanes.serial_at(env.cycle) + crossings
    while serial < max(end - 300, env.lanes.next_serial + 21):
        kind = rng.choice(('flip0', 'flip1', 'flip0', 'flip1', 'drop', 'dup'))
        lane = rng.randrange(56)
        env.lanes.faults[(lane, serial)] = kind
        faults.append((serial, kind, lane))
        serial += rng.randint(280, 420)

    await env.cycles(10 * crossings)

    # each fault owns the words from 20 crossings before it to the next fault
    words = [(c, w) for c, w, _ in env.words]
    own = flags = 0
    losses = []
    for index, (serial, kind, lane) in enumerate(faults):
        first = 10 * (serial - 20)
        last = 10 * (faults[index + 1][0] - 20) if index + 1 < len(faults) else env.cycle
        window = [(c, w) for c, w in words if first <= c - 200 < last]
        found = recoveries(window)
        if not found:
            env.error('%s on lane %d at crossing %d: no SYNC word' % (kind, lane, serial))
            continue
        if found[-1][1] is None:
            env.error('%s on lane %d at crossing %d: %s' % (kind, lane, serial, loss_text(found)))
            continue
        losses.append(sum(item[2] for item in found))
        if kind in ('flip0', 'flip1'):
            flags += 1
            ident = env.front_end.fe_id(serial)
            if found[0][0][1] & 0x7F == ident:
                own += 1
            else:
                env.error('%s on lane %d at crossing %d (id %d): %s'
                          % (kind, lane, serial, ident, loss_text(found)))
    env.log.info('TARGET 3 skew %d: %d faults, %d flag faults, %d reported in their own word, '
                 'crossings lost per fault max %d mean %.1f'
                 % (skew, len(faults), flags, own, max(losses, default=-1),
                    sum(losses) / max(len(losses), 1)))
    env.report()
    failures = env.errors[:3]
    if not (faults and flags and own == flags):
        failures.append('%d of %d flag faults in their own word' % (own, flags))
    if not losses or max(losses) > 128:
        failures.append('recovery lost up to %d crossings' % max(losses, default=-1))
    assert not failures, '; '.join(failures)


@cocotb.test()
async def test_target3_flag_mismatch_and_recovery(dut):
    await flag_mismatch_and_recovery(dut, 904, 140)


@cocotb.test()
async def test_target3_full_skew(dut):
    await flag_mismatch_and_recovery(dut, 905, 150)
