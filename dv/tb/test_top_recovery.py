# =============================================================================
# test_top_recovery.py
# Sync recovery and first start at full lane skew
# =============================================================================

import cocotb

from vmt_env import Env
from vmt_links import JITTER, LEAD_LANE, LAG_LANE, outer_phases, hold_skew
from vmt_model import SYNC, RESYNC, NUM_IDS, START_WAIT
from vmt_scenarios import flagged

FULL_SKEW = 150
LOSS_BOUND = 128
RECOVERY_WINDOW = 300
FAULT_OFFSETS = (-1, 0, 1, 14)


def light(n):
    return {'muons': (0, 2), 'noise': 0.01}


# =============================================================================
# Skewed links
# =============================================================================

async def skewed_env(dut, seed, skew=FULL_SKEW, at_markers=True, enable=True):
    """Outer lanes skew cycles apart, other lanes jittering between them.

    With at_markers the outer lanes follow the marker jitter pattern. When the
    links are enabled here the start runs with steady jitter and the pattern
    applies from the first word on.
    """
    env = Env(dut, seed, traffic_plan=light, round_trip=20, spread=4,
              phases=outer_phases(seed, skew), skew=skew, jitter=JITTER)
    hold_skew(env.lanes, at_markers=at_markers and not enable)
    await env.start()
    await env.setup()
    if enable:
        await env.enable_when_quiet()
        await env.wait_first_word()
        hold_skew(env.lanes, at_markers=at_markers)
    return env


async def restart_links(env):
    await env.enable(False)
    await env.drain()
    await env.cycles(20)
    await env.enable_when_quiet()
    await env.wait_first_word()


def next_marker(env, ahead=20):
    restart_id = env.front_end.restart_id
    serial = env.lanes.next_serial + ahead
    return serial + (restart_id - env.front_end.fe_id(serial)) % NUM_IDS


# =============================================================================
# Loss from decision words
# =============================================================================

def crossings_between(earlier, later):
    """Front-end crossings with no word between two words.

    The identifiers give the count modulo 128 and the release cycles pick the
    wrap, since every word leaves L cycles after a pop ten cycles apart.
    """
    (cycle_a, word_a), (cycle_b, word_b) = earlier, later
    skipped = ((word_b & 0x7F) - (word_a & 0x7F) - 1) % NUM_IDS
    elapsed = cycle_b - cycle_a
    wraps = max(0, round((elapsed / 10 - 1 - skipped) / NUM_IDS))
    return skipped + NUM_IDS * wraps


def recoveries(words):
    """(SYNC word, restart word, crossings lost) for each recovery in a word list."""
    found = []
    start = None
    for index, (cycle, word) in enumerate(words):
        sync = (word >> (24 + SYNC)) & 1
        resync = (word >> (24 + RESYNC)) & 1
        if start is not None and resync and not sync:
            lost = sum(crossings_between(words[k], words[k + 1]) for k in range(start, index))
            found.append((words[start], (cycle, word), lost))
            start = None
        if sync and start is None:
            start = index
    if start is not None:
        found.append((words[start], None, None))
    return found


def loss_text(found):
    parts = []
    for (_, sync_word), restart, lost in found:
        if restart is None:
            parts.append('SYNC id %d, no restart' % (sync_word & 0x7F))
        else:
            parts.append('SYNC id %d, restart id %d, %d lost'
                         % (sync_word & 0x7F, restart[1] & 0x7F, lost))
    return '; '.join(parts) or 'no recovery'


# =============================================================================
# Faults on the outer lanes
# =============================================================================

async def fault_on_lane(dut, seed, kind, lane, at_markers=True):
    env = await skewed_env(dut, seed, at_markers=at_markers)
    failures = []
    losses = []
    for offset in FAULT_OFFSETS:
        marker = next_marker(env)
        serial = marker + offset
        env.lanes.faults[(lane, serial)] = kind
        first = len(env.words)
        await env.until(10 * (marker + RECOVERY_WINDOW))

        words = [(cycle, word) for cycle, word, _ in env.words[first:]]
        found = recoveries(words)
        case = '%s on lane %d at marker%+d' % (kind, lane, offset)
        env.log.info('%s: %s' % (case, loss_text(found)))
        if not found:
            failures.append('%s: no SYNC word' % case)
        elif found[-1][1] is None:
            failures.append('%s: no restart within %d crossings' % (case, RECOVERY_WINDOW))
        else:
            lost = sum(item[2] for item in found)
            if lost > LOSS_BOUND:
                losses.append('%s: %d crossings lost' % (case, lost))

        # a flag fault is reported in the word of its own crossing
        if kind in ('flip0', 'flip1') and found:
            ident = env.front_end.fe_id(serial)
            if found[0][0][1] & 0x7F != ident:
                failures.append('%s: first SYNC word id %d, fault in id %d'
                                % (case, found[0][0][1] & 0x7F, ident))

        # links that never restarted are brought back by ENABLE, so the next
        # fault starts from steady reading
        if env.model.state != 'read' or (found and found[-1][1] is None):
            env.log.info('%s: links restarted by ENABLE' % case)
            await restart_links(env)

    env.report()
    failures = env.errors[:3] + failures
    assert not failures, '; '.join(failures + losses)

    # The loss bound fails last and alone, as a plain AssertionError without
    # the assertion rewriter's detail, because dv/known_issues.txt excuses a
    # case only when its whole failure message matches the listed pattern.
    if losses:
        raise AssertionError('loss bound of %d crossings exceeded: %s'
                             % (LOSS_BOUND, '; '.join(losses)))


@cocotb.test()
async def test_flip0_lead_lane(dut):
    await fault_on_lane(dut, 601, 'flip0', LEAD_LANE)


@cocotb.test()
async def test_flip0_lag_lane(dut):
    await fault_on_lane(dut, 602, 'flip0', LAG_LANE)


@cocotb.test()
async def test_flip1_lead_lane(dut):
    await fault_on_lane(dut, 603, 'flip1', LEAD_LANE)


@cocotb.test()
async def test_flip1_lag_lane(dut):
    await fault_on_lane(dut, 604, 'flip1', LAG_LANE)


@cocotb.test()
async def test_drop_lead_lane(dut):
    await fault_on_lane(dut, 605, 'drop', LEAD_LANE)


@cocotb.test()
async def test_drop_lag_lane(dut):
    await fault_on_lane(dut, 606, 'drop', LAG_LANE)


@cocotb.test()
async def test_dup_lead_lane(dut):
    await fault_on_lane(dut, 607, 'dup', LEAD_LANE)


@cocotb.test()
async def test_dup_lag_lane(dut):
    await fault_on_lane(dut, 608, 'dup', LAG_LANE)


# With steady jitter the lead lane holds 16 words at every pop, so a duplicate
# of crossing R - 1 there pushes marker R out of the FIFO in reading.
@cocotb.test()
async def test_dup_lead_lane_steady_jitter(dut):
    await fault_on_lane(dut, 610, 'dup', LEAD_LANE, at_markers=False)


@cocotb.test()
async def test_dup_lag_lane_steady_jitter(dut):
    await fault_on_lane(dut, 611, 'dup', LAG_LANE, at_markers=False)


# =============================================================================
# First start
# =============================================================================

def marker_sets(events):
    """Marker arrivals (cycle, lane) grouped by marker crossing."""
    sets = []
    for cycle, lane in sorted(events):
        if not sets or cycle - sets[-1][-1][0] > 10 * NUM_IDS // 2:
            sets.append([])
        sets[-1].append((cycle, lane))
    return sets


async def first_start(dut, seed, at_markers):
    env = await skewed_env(dut, seed, at_markers=at_markers, enable=False)
    restart_id = env.front_end.restart_id
    events = []

    def watch(cycle):
        for lane, word in env.lanes.schedule.get(cycle, {}).items():
            if (word >> 17) & 1 and (word >> 16) & 1 == restart_id & 1:
                events.append((cycle, lane))
    env.cycle_hooks.append(watch)

    await env.enable_when_quiet()
    enabled = env.cycle
    await env.wait_first_word()
    await env.cycles(10 * 300)

    assert env.words, 'no word in %d cycles after ENABLE; %s' % (env.cycle - enabled,
                                                                 '; '.join(env.errors[:3]))
    cycle, word, expected = env.words[0]
    first_pop = cycle - expected.cfg.latency
    env.log.info('ENABLE at %d, first pop at %d, id %d' % (enabled, first_pop, word & 0x7F))
    assert word & 0x7F == restart_id and flagged(expected, RESYNC)

    # the lanes meet at the first marker crossing taken wholly after ENABLE,
    # START_WAIT cycles after its last marker
    complete = [group for group in marker_sets(events)
                if group[0][0] > enabled + 1 and len({lane for _, lane in group}) == 56]
    assert complete, 'no marker crossing after ENABLE'
    group = complete[0]
    arrivals = dict((lane, c) for c, lane in group)
    env.log.info('first marker set from %d to %d' % (group[0][0], group[-1][0]))
    assert arrivals[LAG_LANE] - arrivals[LEAD_LANE] == FULL_SKEW
    assert first_pop == group[-1][0] + START_WAIT, \
        'first pop at %d, last marker of the set at %d' % (first_pop, group[-1][0])

    assert env.stats['sync'] == 0 and env.stats['words'] >= 250
    env.assert_clean()


@cocotb.test()
async def test_first_start_full_skew(dut):
    await first_start(dut, 609, at_markers=True)


@cocotb.test()
async def test_first_start_full_skew_steady_jitter(dut):
    await first_start(dut, 612, at_markers=False)
