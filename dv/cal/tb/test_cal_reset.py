# =============================================================================
# test_cal_reset.py
# Reset from random state, in mid-traffic and the first cycle after
# =============================================================================

import cocotb

from cal_env import (CROSSING, ID_VALUE, RESYNC, Env, Regs, bring_up, decode_frame,
                     random_config)
from cal_towers import random_plan

REGISTERS = ((Regs.CTRL, 0), (Regs.STATUS, Regs.STATUS_IDLE), (Regs.ERR, 0), (Regs.IRQ_EN, 0),
             (Regs.FREEZE_MASK, 0), (Regs.LANE_EN0, 0xFFFFFFFF), (Regs.LANE_EN1, 0xF),
             (Regs.LATENCY, 200), (Regs.RESTART_ID, 0), (Regs.MODE, 0), (Regs.EG_SEED, 8),
             (Regs.CNT_FRAMES, 0), (Regs.CNT_SYNC, 0), (Regs.MASK(4), 0))


async def check_reset_values(env):
    for address, value in REGISTERS:
        read = await env.read(address)
        if read != value:
            env.error('register 0x%03x reads %s after reset, expected 0x%x'
                      % (address, read, value))


async def release_with_access(env):
    """Releases rst_n in a cycle with a lane word, with a read set up in that cycle."""
    holder = {}

    def release(now):
        if env.lanes.schedule.get(now):
            env.release_reset()
            holder['item'] = env.apb.submit(False, Regs.ID, check=False)
            holder['words'] = len(env.lanes.schedule[now])
            env.cycle_hooks.remove(release)
    env.cycle_hooks.append(release)
    while 'item' not in holder:
        await env.cycles(1)
    item = holder['item']
    await item['done'].wait()
    env.log.info('rst_n high from %d with %d lane words, read set up at %d completed at %d '
                 'with 0x%08x' % (env.release_cycle, holder['words'], item['setup'],
                                  item['cycle'], item['rdata'] or 0))
    if item['setup'] != env.release_cycle:
        env.error('first read set up at r + %d' % (item['setup'] - env.release_cycle))
    if item['cycle'] != env.release_cycle + 3:
        env.error('first access completed at r + %d' % (item['cycle'] - env.release_cycle))
    if item['rdata'] != ID_VALUE or item['slverr']:
        env.error('ID read after reset: 0x%x pslverr %s' % (item['rdata'] or 0, item['slverr']))


@cocotb.test()
async def test_reset_from_random_state(dut):
    # first in the module, so the flops still hold the random values of time zero
    env = Env(dut, 8101)
    await env.start(reset_cycles=6, settle=0)
    await check_reset_values(env)
    await env.commit(random_config(env.rng, latency=140, restart_id=0))
    await env.wait_commit()
    await env.enable()
    await env.wait_frames(1, limit=2500)
    await env.wait_frames(100)
    env.assert_clean()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = await bring_up(dut, 8201, latency=200, plan=random_plan(busy=0.5))
    for round_index in range(3):
        await env.wait_frames(30)

        # reset two beats into a frame, with lane words and a read held in reset
        while not (env.current is not None and len(env.current['beats']) == 2 + round_index):
            await env.cycles(1)
        cut = env.current
        env.assert_reset()
        await env.cycles(5 + 3 * round_index)
        await release_with_access(env)
        env.log.info('frame id %d cut after %d beats'
                     % (cut['beats'][0] & 0x7F, len(cut['beats'])))
        await check_reset_values(env)

        # traffic again after reprogramming
        first = len(env.frames)
        restart_id = env.front_end.fe_id(env.lanes.next_serial + 10)
        env.front_end.restart_id = restart_id
        await env.commit(random_config(env.rng, latency=120 + 40 * round_index,
                                       restart_id=restart_id))
        await env.wait_commit()
        await env.enable()
        await env.wait_frames(1, limit=2500)
        head = decode_frame(env.frames[first]['beats'])
        if not (head['flags'] >> RESYNC) & 1 or head['id'] != restart_id:
            env.error('first frame after reset: id %d flags 0x%02x' % (head['id'], head['flags']))
        await env.wait_frames(40)
    env.assert_clean()


@cocotb.test()
async def test_reset_short_pulses(dut):
    """One-cycle and two-cycle resets between accesses and lane words."""
    env = await bring_up(dut, 8301, latency=64)
    for width in (1, 2, 1, 3):
        await env.cycles(CROSSING * 7 + width)
        env.assert_reset()
        await env.cycles(width)
        await release_with_access(env)
        await check_reset_values(env)
    restart_id = env.front_end.fe_id(env.lanes.next_serial + 10)
    env.front_end.restart_id = restart_id
    await env.commit(random_config(env.rng, latency=64, restart_id=restart_id))
    await env.wait_commit()
    await env.enable()
    await env.wait_frames(30, limit=3000)
    env.assert_clean()
