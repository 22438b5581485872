# =============================================================================
# test_top_reset.py
# Reset and enable under traffic
# =============================================================================

import cocotb

from vmt_env import Env, bring_up, crossings_param
from vmt_model import ID_VALUE, SYNC, RESYNC

LIGHT = {'muons': (0, 2), 'noise': 0.01}


def light_plan(n):
    return LIGHT


async def first_access_after_release(env):
    # the first transfer is set up in the first cycle after rst_n rises
    env.release_reset()
    first_write = env.apb.submit(True, env.regs.GEO(0), env.geom.geo_word(0), check=False)
    first_read = env.apb.submit(False, env.regs.ID, check=False)
    await env.cycles(1)
    release_cycle = env.cycle
    await first_write['done'].wait()
    await first_read['done'].wait()
    env.log.info('first write done %d cycles after release' % (first_write['cycle'] - release_cycle))
    if first_read['rdata'] != ID_VALUE or first_read['slverr']:
        env.error('ID read right after reset: 0x%x pslverr %s' % (first_read['rdata'] or 0,
                                                                first_read['slverr']))
    if first_write['slverr']:
        env.error('static table write right after reset refused with PSLVERR')


@cocotb.test()
async def test_first_access_after_reset(dut):
    env = Env(dut, 300)
    await env.start(reset_cycles=8, settle=0)
    env.assert_reset()
    await env.cycles(4)
    await first_access_after_release(env)
    env.assert_clean()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = await bring_up(dut, 301, traffic_plan=light_plan, round_trip=20, spread=6,
                         backpressure=0.1)
    await env.cycles(10 * 150 + 3)
    assert env.model.outstanding() > 0 and any(env.responder.queues)

    # reset with words, requests and replies in flight
    env.assert_reset()
    await env.cycles(6)
    while not env.lanes.schedule.get(env.cycle + 2):
        await env.cycles(1)
    await first_access_after_release(env)

    # reset values
    for name, value in (('CAP', 12), ('LATENCY', 200), ('PT_THRESHOLD', 0), ('RESTART_ID', 0),
                        ('FOI_X', 0x05030510), ('FOI_Y', 0x01010101), ('MODE', 0)):
        read = await env.read(getattr(env.regs, name), check=False)
        assert read == value, '%s reads 0x%x after reset' % (name, read or 0)
    status = await env.read(env.regs.STATUS, check=False)
    assert status & env.regs.STATUS_IDLE and not status & env.regs.STATUS_READING

    # traffic again after reprogramming
    await env.setup(latency=120)
    await env.enable_when_quiet()
    await env.wait_first_word()
    words = env.stats['words']
    crossings = crossings_param(200)
    await env.cycles(10 * crossings)
    assert env.stats['words'] - words >= crossings - 25
    env.assert_clean()


@cocotb.test()
async def test_enable_disable_under_traffic(dut):
    env = await bring_up(dut, 302, traffic_plan=light_plan, round_trip=20, spread=6)
    for round_index in range(3):
        await env.cycles(10 * 60)
        pop = env.model.next_pop
        await env.until(pop + 3)
        access = (await env.enable(False))['cycle']
        await env.drain()
        after = [pop for pop in env.model.pops if pop[0] > access]
        assert len(after) == 1, 'pops after disable %s' % after
        await env.cycles(20)
        status = await env.read(env.regs.STATUS, check=False)
        assert status & env.regs.STATUS_IDLE, 'not IDLE after the last word'
        assert env.model.outstanding() == 0
        if round_index == 1:
            await env.commit(latency=90)
            await env.wait_commit_applied()
        await env.enable_when_quiet()
        await env.wait_first_word()
    await env.cycles(10 * 50)
    await env.enable(False)
    await env.drain()
    await env.check_counters()
    env.assert_clean()


# =============================================================================
# Register access
# =============================================================================

@cocotb.test()
async def test_register_access(dut):
    env = Env(dut, 303)
    await env.start()
    regs = env.regs
    assert await env.read(regs.ID) == regs.ID_VALUE

    # accesses that end with PSLVERR and leave no trace
    refused = [(True, 0x0FF0, 1), (False, 0x0FF0, 0), (True, regs.CAP + 2, 5), (True, regs.ID, 1),
               (True, regs.STATUS, 1), (False, regs.GEO(3), 0), (False, regs.PT(5), 0),
               (True, regs.CAP, 0), (True, regs.CAP, 13), (True, regs.LATENCY, 63),
               (True, regs.LATENCY, 512), (True, regs.MODE, 0x30)]
    for write, addr, data in refused:
        item = env.apb.submit(write, addr, data, check=False)
        await item['done'].wait()
        if not item['slverr']:
            env.error('%s 0x%04x not refused' % ('write' if write else 'read', addr))
    item = env.apb.submit(True, regs.CAP, 7, check=False, strb=0x3)
    await item['done'].wait()
    if not item['slverr']:
        env.error('write with pstrb 0x3 not refused')

    # values kept and accepted writes
    assert await env.read(regs.CAP) == 12 and await env.read(regs.LATENCY) == 200
    for name, value in (('CAP', 1), ('LATENCY', 511), ('MODE', 0x11), ('RESTART_ID', 0x7F),
                        ('FOI_X', 0x1F1F1F1F), ('FOI_Y', 0x07070707), ('PT_THRESHOLD', 0xFF)):
        await env.write(getattr(regs, name), value)
        assert await env.read(getattr(regs, name)) == value, name
    await env.write(regs.CTRL, regs.CTRL_COMMIT)
    await env.cycles(4)
    status = await env.read(regs.STATUS, check=False)
    assert status & regs.STATUS_IDLE and not status & regs.STATUS_COMMIT_PENDING
    assert bool(status & regs.STATUS_ACTIVE_BANK) == bool(env.model.active)
    env.assert_clean()


# =============================================================================
# Spy freeze and lost crossings
# =============================================================================

def flag_fault_before_marker(env, lane):
    # a flag error on the word before the marker keeps the recovery short
    marker = (env.lanes.next_serial // 128 + 1) * 128
    env.lanes.faults[(lane, marker - 1)] = 'flip0'
    return marker


async def spy_state(env):
    ctrl = await env.read(env.regs.CTRL)
    status = await env.read(env.regs.STATUS, check=False)
    return bool(ctrl & env.regs.CTRL_FREEZE), bool(status & env.regs.STATUS_SPY_FROZEN)


@cocotb.test()
async def test_spy_freeze_by_mask(dut):
    env = await bring_up(dut, 304, traffic_plan=light_plan, round_trip=20, spread=4,
                         bank={'mode': 0x10, 'latency': 205})
    regs = env.regs
    model = env.model

    # SYNC and RESYNC words with a zero mask, then with every other flag masked
    for round_index, mask in enumerate((0, 0xFF & ~((1 << SYNC) | (1 << RESYNC)))):
        await env.write(regs.FREEZE_MASK, mask)
        marker = flag_fault_before_marker(env, 20)
        await env.until(10 * (marker + 45))
        assert env.stats['sync'] == round_index + 1 and env.stats['resync'] == round_index + 2
        assert await spy_state(env) == (False, False), 'spy frozen with mask 0x%02x' % mask

    # a SYNC word freezes the spy
    await env.write(regs.FREEZE_MASK, 1 << SYNC)
    marker = flag_fault_before_marker(env, 20)
    await env.until(10 * marker)
    while model.frozen_at is None and env.cycle < 10 * (marker + 60):
        await env.cycles(1)
    error = [x for x in model.crossings if x.sync][-1]
    assert model.frozen_at == error.release
    recorded = [x for x in model.crossings if x.spy and x.t > error.t]
    last = recorded[-1]
    env.log.info('error pop %d, freeze %d, last recorded pop %d, next pop %d'
                 % (error.t, model.frozen_at, last.t, model.next_pop))
    assert len(recorded) >= 10

    # FREEZE at once, SPY_FROZEN only after the last recorded word
    await env.until(model.frozen_at + 30)
    assert await spy_state(env) == (True, False)
    await env.until(last.release + 30)
    assert await spy_state(env) == (True, True)
    later = [x for x in model.crossings if x.t > model.frozen_at]
    assert len(later) >= 15 and not any(x.spy for x in later)

    # rows of the last recorded crossings pair up, later identifiers keep older rows
    checked, dispatched = await env.check_output_spy()
    kept = [(last.ident + k) % 128 for k in range(1, 5)]
    rows = [error.ident] + [x.ident for x in recorded[:2] + recorded[-4:]] + kept
    assert all(model.spy_out[x.ident] is model.spy_in_rows[x.ident] is x
               for x in recorded[-4:] + [error])
    first_kept = next(x for x in later if x.ident == kept[0])
    assert first_kept.hits != model.spy_in_rows[kept[0]].hits
    inputs = await env.check_input_spy(rows)
    env.log.info('output rows %d, dispatched %d, input rows %d' % (checked, dispatched, inputs))
    assert checked == 128 and inputs == len(rows)
    env.assert_clean()


@cocotb.test()
async def test_lost_and_recovery_counters(dut):
    env = await bring_up(dut, 305, traffic_plan=light_plan, round_trip=20, spread=4,
                         bank={'latency': 120})
    model = env.model

    async def compare(stage):
        await env.cycles(20)
        for name, key in (('CNT_LOST', 'lost'), ('CNT_RECOVERY', 'recovery')):
            read = await env.read(getattr(env.regs, name), check=False)
            if read != model.counters[key]:
                env.error('%s after %s reads %s, expected %d'
                          % (name, stage, read, model.counters[key]))
        env.log.info('after %s: %s' % (stage, model.counters))

    # short recovery at the marker, then a long one from a dropped word
    marker = flag_fault_before_marker(env, 20)
    await env.until(10 * (marker + 40))
    assert model.counters['recovery'] == 1 and model.state == 'read'
    await compare('flag fault before the marker')
    marker = (env.lanes.next_serial // 128 + 1) * 128
    env.lanes.faults[(33, marker + 40)] = 'drop'
    await env.until(10 * (marker + 128 + 40))
    assert model.counters['recovery'] == 2 and model.counters['lost'] > 60
    await compare('dropped word')

    # latency decrease of 45 cycles
    lost = model.counters['lost']
    await env.commit(latency=75)
    await env.wait_commit_applied()
    await env.cycles(10 * 30)
    assert model.counters['lost'] - lost == model.counters['discarded'] == 4
    await compare('latency decrease')

    # flag error inside the gap of a 511 to 90 decrease
    await env.commit(latency=511)
    await env.wait_commit_applied()
    await env.cycles(10 * 60)
    sync_words = env.stats['sync']
    serial = env.lanes.next_serial
    env.lanes.faults[(44, serial)] = 'flip0'
    await env.commit(latency=90)
    await env.wait_commit_applied()
    await env.until(10 * ((serial // 128 + 1) * 128 + 60))
    assert model.counters['recovery'] == 3 and env.stats['sync'] == sync_words
    assert model.counters['discarded'] > 4 and model.state == 'read'
    await compare('flag error in a latency gap')

    await env.enable(False)
    await env.drain()
    await env.check_counters()
    env.assert_clean()
