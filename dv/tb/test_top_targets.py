# =============================================================================
# test_top_targets.py
# The three measured targets
# =============================================================================

import random

import cocotb

from vmt_env import bring_up, crossings_param
from vmt_model import SYNC, RESYNC, TIMEOUT, BUSY
from vmt_scenarios import flagged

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

@cocotb.test()
async def test_target3_flag_mismatch_and_recovery(dut):
    crossings = crossings_param(TARGET_CROSSINGS)
    rng = random.Random(904)
    env = await bring_up(dut, 904, traffic_plan=lambda n: {'muons': (0, 2), 'noise': 0.01},
                         round_trip=20, spread=4)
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

    # every fault must give a SYNC word for the crossing where it occurs
    words = [(c, x) for c, _, x in env.words]
    errors = [(c, x) for c, x in words if flagged(x, SYNC)]
    restarts = [(c, x) for c, x in words if flagged(x, RESYNC)]
    own = 0
    losses = []
    for serial, kind, lane in faults:
        ident = env.front_end.fe_id(serial + (1 if kind == 'dup' else 0))
        window = 10 * serial
        match = [(c, x) for c, x in errors if abs(x.t - window - 150) < 400]
        if match and match[0][1].ident == ident:
            own += 1
        else:
            env.error('%s on lane %d at crossing %d: SYNC words %s'
                      % (kind, lane, ident, [x.ident for _, x in match]))
        if match:
            after = [c for c, _ in restarts if c > match[0][0]]
            if after:
                losses.append((after[0] - match[0][0]) // 10 - 1)
    env.log.info('TARGET 3: %d faults, %d reported in their own word, crossings lost per '
                 'recovery max %d mean %.1f'
                 % (len(faults), own, max(losses, default=-1),
                    sum(losses) / max(len(losses), 1)))
    assert faults and own == len(faults)
    assert losses and max(losses) <= 128
    env.assert_clean()
