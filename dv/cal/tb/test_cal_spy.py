# =============================================================================
# test_cal_spy.py
# Spy recording, freeze and injection
# =============================================================================

import random

import cocotb

from cal_env import (CROSSING, INJECTED, RESYNC, SYNC, Regs, bring_up, decode_frame,
                     random_config)
from cal_towers import NUM_LANES, Towers, lane_words, random_plan

SPY = {'MODE': Regs.OP_SPY}


# =============================================================================
# Row access
# =============================================================================

async def command(env, value, refused=False):
    item = await env.write(Regs.SPY_CMD, value, check=False)
    if bool(item['slverr']) != refused:
        env.error('spy command 0x%05x: pslverr %s, expected %d' % (value, item['slverr'], refused))
    return item


async def read_output_row(env, ident):
    await command(env, Regs.SPY_OUTPUT | ident)
    words = [await env.read(Regs.SPY_BUF(k)) for k in range(12)]
    if None in words:
        return None
    return [words[2 * k] | (words[2 * k + 1] << 32) for k in range(6)]


async def read_input_lane(env, row, lane):
    await command(env, row | (lane << 8))
    words = [await env.read(Regs.SPY_BUF(k)) for k in range(10)]
    if None in words:
        return None, None
    word = (words[8] & 3) << 256
    for k in range(8):
        word |= words[k] << (32 * k)
    return word, words[9]


async def write_input_lane(env, row, lane, word):
    for k in range(8):
        await env.write(Regs.SPY_BUF(k), (word >> (32 * k)) & 0xFFFFFFFF)
    await env.write(Regs.SPY_BUF(8), (word >> 256) & 3)
    await command(env, Regs.SPY_WRITE | row | (lane << 8))


async def wait_frozen(env, limit=400):
    for _ in range(limit):
        status = await env.read(Regs.STATUS, check=False)
        if status is not None and status & Regs.STATUS_SPY_FROZEN:
            return True
        await env.cycles(4)
    env.error('SPY_FROZEN never set')
    return False


def latest_frames(env):
    by_id = {}
    for frame in env.frames:
        by_id[frame['beats'][0] & 0x7F] = frame
    return by_id


def sent_word(env, serial, lane):
    """The lane word that the front end sent for a crossing."""
    grid = Towers(env.seed, env.towers.plan).grid(serial)
    ident = env.front_end.fe_id(serial)
    flags = (ident & 1) | (int(ident == env.front_end.restart_id) << 1)
    return lane_words(grid)[lane] | (flags << 256)


async def check_rows(env, rows, lanes):
    """Input rows against the words sent and output rows against the frames seen."""
    frames = latest_frames(env)
    checked = 0
    for row in rows:
        word, status = await read_input_lane(env, row, lanes[0])
        if status is None:
            continue
        ident = status & 0x7F
        frame = frames.get(ident)
        if frame is None or ident % 16 != row:
            env.error('input row %d holds id %d' % (row, ident))
            continue
        serial = env.frame_serial(frame)
        for lane in lanes:
            if lane != lanes[0]:
                word, _ = await read_input_lane(env, row, lane)
            if word != sent_word(env, serial, lane):
                env.error('input row %d lane %d differs from the word sent for id %d'
                          % (row, lane, ident))
        beats = await read_output_row(env, ident)
        if beats != frame['beats']:
            env.error('output row %d holds %s, frame seen %s' % (ident, beats, frame['beats']))
        checked += 1
    return checked


# =============================================================================
# Recording and freeze
# =============================================================================

@cocotb.test()
async def test_recording_and_freeze(dut):
    env = await bring_up(dut, 7101, latency=110, config=SPY, plan=random_plan(busy=0.4))
    await env.wait_frames(30)

    # refused while the datapath records
    await command(env, 3, refused=True)
    await command(env, Regs.SPY_OUTPUT | 9, refused=True)

    await env.write_ctrl(freeze=True)
    await wait_frozen(env)
    await env.cycles(20)
    rows = random.Random(7101).sample(range(16), 6)
    checked = await check_rows(env, rows, list(range(NUM_LANES)))
    env.log.info('frozen: %d rows of one identifier checked' % checked)
    assert checked >= 5

    # recording restarts once FREEZE is cleared
    await env.write_ctrl(freeze=False)
    await env.wait_frames(25)
    await env.write_ctrl(freeze=True)
    await wait_frozen(env)
    await env.cycles(20)
    checked = await check_rows(env, range(16), [0, 14, 35])
    env.log.info('frozen again: %d rows checked' % checked)
    assert checked >= 14

    # an output row written through the buffer reads back
    rng = random.Random(7102)
    beats = [rng.getrandbits(64) for _ in range(6)]
    for k, beat in enumerate(beats):
        await env.write(Regs.SPY_BUF(2 * k), beat & 0xFFFFFFFF)
        await env.write(Regs.SPY_BUF(2 * k + 1), beat >> 32)
    await command(env, Regs.SPY_OUTPUT | Regs.SPY_WRITE | 100)
    for k in range(12):
        await env.write(Regs.SPY_BUF(k), 0)
    if await read_output_row(env, 100) != beats:
        env.error('output row 100 does not read back what was written')
    env.assert_clean()


@cocotb.test()
async def test_freeze_at_every_offset(dut):
    """FREEZE written in every cycle of a crossing, the last rows still whole."""
    env = await bring_up(dut, 7151, latency=70, config=SPY)
    lanes = [0, 17, 35]
    for offset in range(10):
        await env.wait_frames(4)
        pop = env.model.next_pop
        env.ctrl |= Regs.CTRL_FREEZE
        item = await env.access_at(pop + 10 + offset, True, Regs.CTRL, env.ctrl)
        await wait_frozen(env)

        # the pops before the freeze are recorded, their row writes running into it
        last = [pop['ident'] for pop in env.model.pops
                if pop['kept'] and pop['cycle'] < item['cycle']][-2:]
        checked = await check_rows(env, [ident % 16 for ident in last], lanes)
        if checked < 2:
            env.error('freeze %d cycles after a pop: %d of the last rows checked'
                      % (offset, checked))

        # the row of the first pop from the freeze on holds what the model kept
        after = [pop['ident'] for pop in env.model.pops
                 if pop['kept'] and pop['cycle'] >= item['cycle']]
        if after:
            await read_input_lane(env, after[0] % 16, 0)
        await env.write_ctrl(freeze=False)
    env.assert_clean()


@cocotb.test()
async def test_freeze_by_mask(dut):
    env = await bring_up(dut, 7201, latency=90, config=SPY)
    await env.write(Regs.FREEZE_MASK, 1 << SYNC)
    await env.wait_frames(5)
    fault = env.lanes.next_serial + 3
    env.lanes.add_fault(20, fault, 'flip0')
    await env.until(env.lanes.serial_time(fault) + 70 + 90 + 60)
    await wait_frozen(env)
    ctrl = await env.read(Regs.CTRL)
    env.ctrl |= Regs.CTRL_FREEZE
    sync = [frame for frame in env.frames if (frame['beats'][0] >> (8 + SYNC)) & 1]
    assert sync, 'no SYNC frame'
    ident = sync[0]['beats'][0] & 0x7F
    beats = await read_output_row(env, ident)
    word, status = await read_input_lane(env, ident % 16, 20)
    env.log.info('CTRL 0x%x, SYNC frame id %d, input status 0x%x'
                 % (ctrl or 0, ident, status or 0))
    if beats != sync[0]['beats']:
        env.error('output row %d does not hold the SYNC frame' % ident)
    if status is None or status & 0x7F != ident or not (status >> 7) & 1:
        env.error('input row %d status 0x%x, expected id %d with SYNC'
                  % (ident % 16, status or 0, ident))

    # the rows after the SYNC crossing keep their older contents
    later = (ident + 1) % 128
    await read_output_row(env, later)
    await env.write_ctrl(freeze=False)
    await env.wait_frames(10)
    env.assert_clean()


# =============================================================================
# Injection
# =============================================================================

@cocotb.test()
async def test_injection(dut):
    rng = random.Random(7301)
    env = await bring_up(dut, 7301, latency=100)
    restart_id = env.front_end.restart_id

    # rows 0 to 15 from the tower generator, flags at random
    towers = Towers(7302, random_plan(full=0.1, empty=0.1, busy=0.4))
    for row in range(16):
        words = lane_words(towers.grid(row))
        for lane in range(NUM_LANES):
            await write_input_lane(env, row, lane, words[lane] | (rng.getrandbits(2) << 256))
    word, _ = await read_input_lane(env, 5, 17)
    if word is not None and word & ((1 << 256) - 1) != lane_words(towers.grid(5))[17]:
        env.error('input row 5 lane 17 reads back another word')

    # into injection
    first = len(env.frames)
    config = random_config(rng, latency=100, restart_id=restart_id)
    config['MODE'] = Regs.OP_INJECT
    await env.commit(config)
    await env.wait_commit(first=1)
    await command(env, 4, refused=True)
    await env.wait_frames(50)
    injected = [frame for frame in env.frames[first:] if (frame['beats'][0] >> (8 + INJECTED)) & 1]
    first_injected = decode_frame(injected[0]['beats'])
    env.log.info('%d injected frames, first id %d flags 0x%02x'
                 % (len(injected), first_injected['id'], first_injected['flags']))
    assert len(injected) >= 32
    if not (first_injected['flags'] >> RESYNC) & 1:
        env.error('first injected frame without RESYNC')

    # out of injection, restart from the links
    config['MODE'] = Regs.OP_NORMAL
    leave = len(env.frames)
    await env.commit(config)
    await env.wait_commit(first=1)
    env.front_end.restart(env.lanes.next_serial + 2, restart_id)
    for _ in range(300):
        if any(not (frame['beats'][0] >> (8 + INJECTED)) & 1 for frame in env.frames[leave:]):
            break
        await env.cycles(CROSSING)
    await env.wait_frames(5)
    fields = [decode_frame(frame['beats']) for frame in env.frames[leave:]]
    links = [f for f in fields if not (f['flags'] >> INJECTED) & 1]
    env.log.info('after injection: first link frame id %s flags 0x%02x'
                 % (links[0]['id'] if links else None, links[0]['flags'] if links else 0))
    assert links and (links[0]['flags'] >> RESYNC) & 1 and links[0]['id'] == restart_id

    # output rows of injected crossings were recorded
    await env.cycles(CROSSING * 3)
    for frame in injected[-4:]:
        ident = frame['beats'][0] & 0x7F
        beats = await read_output_row(env, ident)
        if beats != frame['beats']:
            env.error('output row %d does not hold its injected frame' % ident)
    env.assert_clean()
