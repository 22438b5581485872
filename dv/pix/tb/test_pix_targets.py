# =============================================================================
# test_pix_targets.py
# Measured targets over 20,000 random crossings
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import (WATCHDOG_BASE, WATCHDOG_XING, XING, bring_up, crossings_param,
                     design_traffic, random_triggers)
from pix_traffic import Ready

TARGET_CROSSINGS = 20000
TRIGGER_MEAN     = 1 / 40
LOSS_LIMIT       = 0.001
BUSY_TARGET      = 0.90
BACKLOG_RUNS     = 4


def start_runs(env, crossings):
    env.cycle_limit = env.cycle + WATCHDOG_BASE + WATCHDOG_XING * crossings


# =============================================================================
# Every event equal to the model
# =============================================================================

async def exact_target(dut, seed, latency):
    crossings = crossings_param(TARGET_CROSSINGS)
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed, long_share=0.05),
                         triggers=random_triggers(seed + 1, TRIGGER_MEAN),
                         ready=Ready(seed + 2, duty=0.5))
    start_runs(env, crossings)
    cocotb.start_soon(env.injections(seed + 5, 400))
    await env.crossings(crossings)

    # the last injection trigger comes L crossings after its start
    env.injecting = False
    await env.crossings(latency + 4)
    await env.drain()
    await env.check_counters()

    totals = env.model.late.totals
    stats = env.stats
    rate, _, cpu_rate = env.speed()
    env.log.info('target: L=%d, %d crossings, %d triggers, %d accepted, %d refused, %d events '
                 'received, %d equal bit for bit, %d within the slot-hold bounds, %d differing, '
                 '%d records, %d injections, %d pixel hits, %d lost, %.0f cycles/s '
                 '(%.0f per processor second)'
                 % (latency, crossings, totals['triggers'], totals['accepted'],
                    totals['refused'], stats['events'], stats['exact'], stats['bound'],
                    stats['bad'], stats['records'], stats['injections'], totals['pixel_hits'],
                    totals['lost_pixels'], rate, cpu_rate))
    assert stats['events'] == totals['accepted'], 'events and accepted triggers differ'
    assert stats['exact'] + stats['bound'] == stats['events'] and stats['bad'] == 0
    assert totals['accepted'] >= crossings // 60, 'too few triggers for the target'
    env.assert_clean()


@cocotb.test()
async def test_target_l16(dut):
    await exact_target(dut, 1601, 16)


@cocotb.test()
async def test_target_l500(dut):
    await exact_target(dut, 50001, 500)


# =============================================================================
# Hit loss at L = 500
# =============================================================================

@cocotb.test()
async def test_target_loss_l500(dut):
    seed = 50501
    crossings = crossings_param(TARGET_CROSSINGS)
    env = await bring_up(dut, seed, 500, traffic=design_traffic(seed, long_share=0.05),
                         triggers=random_triggers(seed + 1, TRIGGER_MEAN),
                         ready=Ready(seed + 2, duty=1.0))
    start_runs(env, crossings)
    await env.crossings(crossings)
    await env.drain()
    await env.check_counters()

    totals = env.model.late.totals
    stats = env.stats
    hits = totals['pixel_hits']
    lost = totals['lost_pixels']
    share = lost / hits if hits else 1.0
    env.log.info('target: loss L=500, %d crossings, %d triggers, %d refused, %d pixel hits, '
                 '%d lost (%.4f %%, limit %.1f %%), %d regions lost, %d events with lost hits '
                 'of their crossing, %d of them flagged HIT_LOST, %d events equal bit for bit'
                 % (crossings, totals['triggers'], totals['refused'], hits, lost, 100 * share,
                    100 * LOSS_LIMIT, totals['lost_regions'], stats['lost_in_triggered'],
                    stats['lost_flagged'], stats['exact']))
    assert totals['refused'] == 0, '%d triggers refused' % totals['refused']
    assert hits > 0 and share <= LOSS_LIMIT
    assert stats['lost_flagged'] == stats['lost_in_triggered']
    assert stats['events'] == totals['accepted'] and stats['bad'] == 0
    env.assert_clean()


# =============================================================================
# Output use with a backlog
# =============================================================================

@cocotb.test()
async def test_target_backlog(dut):
    seed = 3201
    latency = 100
    ready = Ready(seed + 2, duty=1.0)
    env = await bring_up(dut, seed, latency, traffic=design_traffic(seed), ready=ready)
    start_runs(env, BACKLOG_RUNS * (latency + 200))
    await env.crossings(latency + 20)
    shares = []
    words_total = 0
    for run in range(BACKLOG_RUNS):
        ready.set(level=0)
        first = len(env.model.events)
        burst = {env.strobe_index + 2 + k for k in range(pm.TAGS)}
        source = env.source

        def with_burst(index, source=source, burst=burst):
            hits, _, bcr, ecr = source(index)
            return hits, int(index in burst), bcr, ecr
        env.source = with_burst
        await env.crossings(pm.TAGS + 3)
        env.source = source

        # every tag held, seen in STATUS
        held = 0
        for _ in range(50):
            held = (await env.read(pm.STATUS, check=False) or 0) & 0x3F
            if held == pm.TAGS:
                break
            await env.cycles(XING)
        if held != pm.TAGS:
            env.error('STATUS.HELD %d with out_ready low after %d triggers' % (held, pm.TAGS))
        await env.cycles(3 * XING)

        # busy share from the rise of out_ready to the last trailer
        events_before = env.stats['events']
        ready.set(level=1)
        rise_log = len(env.ready_log)
        await env.wait_for(lambda: env.stats['events'] - events_before >= pm.TAGS
                           and not env.done, 20000, 'backlog drained')
        rises = [cycle for cycle, level in env.ready_log[rise_log:] if level]
        rise = rises[0] if rises else None
        last = max(end for index, start, end, words in env.event_log
                   if index >= first) if env.event_log else None
        if rise is None or last is None:
            env.error('no rise of out_ready or no trailer in backlog run %d' % run)
            continue
        taken = sum(1 for cycle in env.word_cycles if rise <= cycle <= last)
        span = last - rise + 1
        shares.append(taken / span)
        words_total += taken
        env.log.info('backlog run %d: %d words in %d cycles from cycle %d' % (run, taken, span,
                                                                            rise))
        await env.crossings(latency // 2)

    await env.drain()
    await env.check_counters()
    env.log.info('target: backlog, %d runs of %d triggers on consecutive crossings, %d words, '
                 'output busy on %s of the cycles from out_ready rising to the last trailer '
                 '(target %.0f %%), lowest %.1f %%'
                 % (len(shares), pm.TAGS, words_total,
                    ', '.join('%.1f %%' % (100 * share) for share in shares),
                    100 * BUSY_TARGET, 100 * min(shares) if shares else 0.0))
    assert len(shares) == BACKLOG_RUNS and min(shares) >= BUSY_TARGET
    assert env.stats['bad'] == 0 and env.model.late.totals['refused'] == 0
    env.assert_clean()
