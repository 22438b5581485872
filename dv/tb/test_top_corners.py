# =============================================================================
# test_top_corners.py
# Corner cases of identification, dispatch, replies and modes
# =============================================================================

import random

import cocotb

import vmt_algo
import vmt_geometry
from vmt_env import bring_up, random_pt_table
from vmt_model import OVERFLOW, TIMEOUT, MISSING, LATE, RESYNC, SYNC
from vmt_scenarios import (two_far_neighbours, one_far_neighbour, m2_neighbours_hit, m2_tie,
                           find_m1_tie, m1_tie, seeds_with_far_neighbours, directed_plan,
                           central_seeds, flagged, released)

FOI_X_MAX = 31 | (31 << 8) | (31 << 16) | (31 << 24)
FOI_Y_MAX = 7 | (7 << 8) | (7 << 16) | (7 << 24)


# =============================================================================
# Identification
# =============================================================================

@cocotb.test()
async def test_boundary_seed_two_neighbours(dut):
    geom = vmt_geometry.generate(random.Random(401))
    boundary = [s for s in seeds_with_far_neighbours(geom, 2)
                if any(geom.geo[t][0] != geom.geo[s][0] for t in geom.nbr[s].mask_sectors()[:2])]
    seed = (boundary or seeds_with_far_neighbours(geom, 2))[0]
    fills = [two_far_neighbours(geom, seed), one_far_neighbour(geom, seed),
             m2_neighbours_hit(geom, seed, 2), m2_neighbours_hit(geom, seed, 1),
             m2_neighbours_hit(geom, seed, 0)]
    env = await bring_up(dut, 401, geometry=geom, traffic_plan=directed_plan(fills),
                         round_trip=20, spread=4)
    await env.cycles(10 * 4 * 15)
    await env.commit(mode=1)
    await env.wait_commit_applied()
    await env.cycles(10 * 4 * 15)

    # the intended cases were built
    counts = {(x.cfg.coinc, x.count) for x in released(env) if x.hits}
    env.log.info('seed %d (coinc, count) seen %s' % (seed, sorted(counts)))
    assert (0, 0) in counts and (0, 1) in counts and (1, 1) in counts
    env.assert_clean()


@cocotb.test()
async def test_cap_and_cap_plus_one(dut):
    fills = [central_seeds(4), central_seeds(5), central_seeds(12, 3), central_seeds(13, 3),
             central_seeds(1), central_seeds(2)]
    env = await bring_up(dut, 402, traffic_plan=directed_plan(fills, every=3),
                         bank={'cap': 4, 'mode': 0x10}, round_trip=20, spread=4)
    await env.cycles(10 * 3 * 24)
    await env.commit(cap=12)
    await env.wait_commit_applied()
    await env.cycles(10 * 3 * 24)
    await env.commit(cap=1)
    await env.wait_commit_applied()
    await env.cycles(10 * 3 * 12)
    checked, dispatched = await env.check_output_spy()
    env.log.info('spy rows checked %d, candidates dispatched %d' % (checked, dispatched))

    seen = {(x.cfg.cap, x.count, bool(flagged(x, OVERFLOW))) for x in released(env) if x.hits}
    env.log.info('(cap, count, overflow) seen %s' % sorted(seen))
    for case in ((4, 4, False), (4, 5, True), (12, 12, False), (12, 13, True), (1, 1, False),
                 (1, 2, True)):
        assert case in seen, 'case %s not reached' % (case,)
    assert checked > 40 and dispatched > 0
    env.assert_clean()


@cocotb.test()
async def test_seed_without_m1_window(dut):
    # central seeds whose M1 window lists no sector, beside seeds with a full window
    geom = vmt_geometry.generate(random.Random(408))
    bare = [17 * k for k in range(3)]
    for seed in bare:
        geom.m1win[seed] = [vmt_geometry.NO_SECTOR] * 4
    env = await bring_up(dut, 408, geometry=geom, traffic_plan=directed_plan([central_seeds(6)]),
                         round_trip=20, spread=4)
    await env.cycles(10 * 4 * 30)

    with_hits = [x for x in released(env) if x.hits]
    env.log.info('crossings with candidates %d' % len(with_hits))
    assert len(with_hits) > 20
    env.assert_clean()


# =============================================================================
# Replies and identifiers
# =============================================================================

@cocotb.test()
async def test_reply_around_deadline(dut):
    env = await bring_up(dut, 403, traffic_plan=directed_plan([central_seeds(1, 9)], every=6),
                         round_trip=20, spread=4, bank={'latency': 120})
    chosen = []
    wanted = [-1, 0, 1]

    def fault(lane, ident, sector, cycle):
        crossing = env.model.crossing_of(ident)
        if lane == 5 and wanted and crossing is not None and crossing.n:
            where = wanted.pop(0)
            chosen.append((where, crossing))
            return ('at', crossing.deadline + where)
        return None
    await env.cycles(10 * 20)
    env.responder.fault = fault
    await env.cycles(10 * 60)
    for where, crossing in chosen:
        later = [x for x in released(env) if x.t > crossing.t]
        env.log.info('reply at d%+d: %s' % (where, hex(crossing.word)))
        assert flagged(crossing, TIMEOUT)
        assert bool(flagged(crossing, MISSING)) == (where >= 0)
        assert bool(flagged(later[0], LATE)) == (where >= 0)
    assert len(chosen) == 3
    env.assert_clean()


@cocotb.test()
async def test_identifier_wrap_and_recovery(dut):
    env = await bring_up(dut, 404, restart_id=127, traffic_plan=lambda n: {'muons': (0, 2)},
                         round_trip=20, spread=4)
    await env.cycles(10 * 200)

    # flag error, then a restart on identifier 127 that wraps to 0
    serial = env.lanes.next_serial + 10
    env.lanes.faults[(33, serial)] = 'flip0'
    await env.cycles(10 * 300)
    words = released(env)
    restarts = [k for k, x in enumerate(words) if flagged(x, RESYNC)]
    assert len(restarts) >= 2 and any(flagged(x, SYNC) for x in words)
    for k in restarts:
        assert words[k].ident == 127 and words[k + 1].ident == 0
    env.assert_clean()


@cocotb.test()
async def test_decrease_gap_then_flag_error(dut):
    # 511 to 64 discards 44 crossings, and a flag error on the first kept one puts
    # SYNC and RESYNC into one word
    env = await bring_up(dut, 409, traffic_plan=lambda n: {'muons': (0, 2), 'noise': 0.01},
                         bank={'latency': 511}, round_trip=16, spread=4, margin=48)
    await env.cycles(10 * 80)
    await env.commit(latency=64)
    await env.wait_commit_applied()

    # The last kept crossing at L = 511 gives the serial of the gap's first pop.
    last = env.model.crossings[-1]
    near = env.lanes.serial_at(env.cycle)
    serial = next(s for s in range(near, near - 40, -1) if env.lanes.front_end.fe_id(s) == last.ident)
    assert serial + 45 >= env.lanes.next_serial
    env.lanes.faults[(45, serial + 45)] = 'flip0'
    await env.cycles(10 * 400)

    both = [x for x in released(env) if flagged(x, SYNC) and flagged(x, RESYNC)]
    env.log.info('discarded %d, SYNC and RESYNC words %d' % (env.model.counters['discarded'],
                                                            len(both)))
    assert env.model.counters['discarded'] == 44
    assert len(both) == 1 and both[0].ident == (last.ident + 45) % 128
    env.assert_clean()


# =============================================================================
# Tracking ties
# =============================================================================

@cocotb.test()
async def test_m1_and_m2_ties(dut):
    geom = None
    tie = None
    for index in range(40):
        geom = vmt_geometry.generate(random.Random(405 + index))
        tie = find_m1_tie(geom)
        if tie:
            break
    assert tie, 'no geometry with an M1 tie'
    seed, side, m2, bit3, bit2, pads = tie

    # make the two tied pads give different pT values
    table = random_pt_table(random.Random(405))
    cand = vmt_algo.Cand(seed, m2, seed, seed, side)
    r3 = geom.geo[seed][0]
    x2 = vmt_algo.pad_centre(geom.geo[m2], bit2, True)[0]
    indices = [vmt_algo.pt_index(geom.geo[sector][0], x, x2, r3) for x, sector, _ in pads]
    table[indices[0]] = 200
    table[indices[1]] = 50
    env = await bring_up(dut, 405, geometry=geom, pt_table=table,
                         traffic_plan=directed_plan([m1_tie(geom, tie), m2_tie(geom, 40),
                                                     m2_tie(geom, 100, 13)], every=3),
                         bank={'foi_x': FOI_X_MAX, 'foi_y': FOI_Y_MAX}, round_trip=20, spread=4)
    await env.cycles(10 * 3 * 30)
    tied = [x for x in released(env) if x.cands and x.cands[0].seed == seed]
    assert tied and all(x.ntracks for x in tied)
    smaller = min(pads)[0]
    assert all((x.word >> 7) & 0xFF == table[indices[[p[0] for p in pads].index(smaller)]]
               for x in tied), 'model did not take the smaller x'
    env.assert_clean()


# =============================================================================
# Mode writes during a burst
# =============================================================================

@cocotb.test()
async def test_mode_write_during_burst(dut):
    env = await bring_up(dut, 406, traffic_plan=lambda n: {'muons': (1, 5), 'noise': 0.01},
                         round_trip=16, spread=4, bank={'latency': 200})
    steps = [{'cap': 3}, {'foi_x': 0x02010408, 'foi_y': 0x02020202}, {'mode': 1},
             {'latency': 260}, {'latency': 120}, {'pt_threshold': 100}, {'cap': 12, 'mode': 0,
                                                                          'foi_x': FOI_X_MAX}]
    refused = 0
    for fields in steps:
        await env.cycles(10 * 25)
        await env.commit(**fields)
        pending = env.model.commit_at is not None
        item = await env.write(env.regs.PT_THRESHOLD, fields.get('pt_threshold', 0))
        refused += int(bool(item['slverr']) and pending)
        await env.wait_commit_applied()

    # pT table swap in the middle of traffic
    await env.cycles(10 * 30)
    await env.drain_standby_lut()
    await env.program_pt(random_pt_table(random.Random(4061)))
    await env.lut_swap()
    await env.wait_commit_applied()
    await env.cycles(10 * 40)
    banks = {(x.cfg.cap, x.cfg.latency, x.lut_bank) for x in released(env)}
    env.log.info('banks seen %s, refused writes %d' % (sorted(banks), refused))
    assert env.model.counters['discarded'] == 14 and refused > 0
    assert len({b[2] for b in banks}) == 2
    env.assert_clean()


# =============================================================================
# Reply faults
# =============================================================================

@cocotb.test()
async def test_reply_faults(dut):
    env = await bring_up(dut, 407, traffic_plan=lambda n: {'muons': (1, 3), 'noise': 0.01},
                         round_trip=20, spread=6, backpressure=0.1)
    rng = random.Random(4070)
    kinds = ('drop', 'dup', 'sector', 'id', 'split', 'late')

    def fault(lane, ident, sector, cycle):
        if rng.random() > 0.06:
            return None
        kind = rng.choice(kinds)
        if kind == 'sector':
            return ('sector', sector ^ 0x21)
        if kind == 'id':
            return ('id', (ident + 1) % 128)
        if kind == 'late':
            return ('delay', 300)
        return kind
    env.responder.fault = fault
    await env.cycles(10 * 400)
    applied = {}
    for *_, action in env.responder.faults_applied:
        name = action if isinstance(action, str) else action[0]
        applied[name] = applied.get(name, 0) + 1
    env.log.info('reply faults applied %s' % applied)
    for name in ('drop', 'dup', 'sector', 'id', 'split', 'delay'):
        assert applied.get(name), 'no %s fault applied' % name
    assert env.stats['mismatch'] and env.stats['missing'] and env.stats['late']
    await env.enable(False)
    await env.drain()
    await env.check_counters()
    env.assert_clean()
