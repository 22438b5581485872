# =============================================================================
# test_cal_regs.py
# Registers, PSLVERR, counters, ERR and IRQ
# =============================================================================

import random

import cocotb

from cal_env import (CROSSING, EG_LOST, FLAG_NAMES, JET_LOST, SATURATED, SYNC, Env, Regs,
                     bring_up, decode_frame, spread_phases)
from cal_towers import NUM_LANES, Towers, lane_words, random_plan

# offset, writable bits, datasheet reset value
SHADOW = ((Regs.MODE, 0x30, 0), (Regs.LATENCY, 0x1FF, 200), (Regs.RESTART_ID, 0x7F, 0),
          (Regs.EG_SEED, 0x3FF, 8), (Regs.EG_HOE, 0x1F, 4), (Regs.EG_ISO, 0xFFF, 8),
          (Regs.JET_SEED, 0x7FF, 10), (Regs.HT_THR, 0x7FFF, 60))
COEFFICIENTS = [Regs.COS(j) for j in range(4, 20)] + [Regs.SIN(j) for j in range(4, 20)]
PLAIN = ((Regs.IRQ_EN, 0xFF), (Regs.FREEZE_MASK, 0xFF))
READ_ONLY = (Regs.ID, Regs.STATUS, Regs.LANE_ERR0, Regs.LANE_ERR1, Regs.NOT_READY0,
             Regs.NOT_READY1)
COUNTERS = (Regs.CNT_FRAMES, Regs.CNT_SYNC, Regs.CNT_RECOVERY, Regs.CNT_SATURATED,
            Regs.CNT_EG_LOST, Regs.CNT_JET_LOST, Regs.CNT_DISCARD)
UNMAPPED = (0x014, 0x01C, 0x038, 0x03C, 0x044, 0x04C, 0x054, 0x05C, 0x074, 0x07C, 0x100 + 0x1C,
            0x1FC, 0x248, 0x300, 0x7FFC, 0x8030, 0x8044, 0x8100, 0xFFFC)
MISALIGNED = (0x001, 0x006, 0x043, 0x049, 0x202, 0x8041)

# STATUS fields: name, shift, mask
STATUS_FIELDS = (('READING', 0, 0x1), ('HUNTING', 1, 0x1), ('COMMIT_PENDING', 2, 0x1),
                 ('IDLE', 4, 0x1), ('ACTIVE_BANK', 5, 0x1), ('INJECTING', 6, 0x1),
                 ('SPY_FROZEN', 7, 0x1), ('LAST_ID', 8, 0x7F))

# access cycles of a CTRL write, from a pop
PHASES = range(-6, 6)


async def started(dut, seed):
    env = Env(dut, seed)
    await env.start()
    return env


def expect_equal(env, name, value, wanted):
    if value != wanted:
        env.error('%s reads %s, expected 0x%x' % (name, hex(value) if value is not None else value,
                                                  wanted))


# =============================================================================
# Reset values and fields
# =============================================================================

@cocotb.test()
async def test_reset_values(dut):
    env = await started(dut, 6101)
    expect_equal(env, 'ID', await env.read(Regs.ID), 0x56434A54)
    for name in ('CTRL', 'ERR', 'IRQ_EN', 'FREEZE_MASK', 'LANE_ERR0', 'LANE_ERR1'):
        expect_equal(env, name, await env.read(getattr(Regs, name)), 0)
    expect_equal(env, 'LANE_EN0', await env.read(Regs.LANE_EN0), 0xFFFFFFFF)
    expect_equal(env, 'LANE_EN1', await env.read(Regs.LANE_EN1), 0xF)
    status = await env.read(Regs.STATUS)
    expect_equal(env, 'STATUS', status, Regs.STATUS_IDLE)
    for address, _, reset in SHADOW:
        expect_equal(env, 'shadow 0x%03x' % address, await env.read(address), reset)
    for address in COEFFICIENTS + list(COUNTERS) + [Regs.MASK(k) for k in range(18)]:
        expect_equal(env, 'register 0x%03x' % address, await env.read(address), 0)
    await env.read(Regs.NOT_READY0)
    await env.read(Regs.NOT_READY1)
    env.assert_clean()


@cocotb.test()
async def test_register_fields(dut):
    rng = random.Random(6102)
    env = await started(dut, 6102)
    patterns = [0xFFFFFFFF, 0, 0xAAAAAAAA, 0x55555555] + [rng.getrandbits(32) for _ in range(3)]

    # plain, static, coefficient and buffer registers keep their listed bits
    addresses = ([address for address, _ in PLAIN] + [Regs.LANE_EN0, Regs.LANE_EN1]
                 + COEFFICIENTS + [Regs.MASK(k) for k in range(18)]
                 + [Regs.SPY_BUF(k) for k in range(12)])
    for address in addresses:
        for pattern in patterns:
            await env.write_expect(address, pattern, slverr=False)
            await env.read(address)

    # shadow fields, with LATENCY and OPMODE kept legal
    for address, bits, _ in SHADOW:
        for pattern in patterns:
            value = pattern
            if address == Regs.LATENCY:
                value = 64 + pattern % 448
            if address == Regs.MODE and (pattern >> 4) & 3 == 3:
                value = pattern & ~0x10
            await env.write_expect(address, value, slverr=False)
            read = await env.read(address)
            if read is not None and read & ~bits:
                env.error('shadow 0x%03x holds bits outside its field: 0x%x' % (address, read))

    # CTRL keeps ENABLE and FREEZE, COMMIT reads as zero
    await env.write_expect(Regs.CTRL, Regs.CTRL_FREEZE | 0xFFFFFFF0, slverr=False)
    expect_equal(env, 'CTRL', await env.read(Regs.CTRL), Regs.CTRL_FREEZE)
    await env.write_expect(Regs.CTRL, 0, slverr=False)

    # pprot plays no part
    item = await env.access(True, Regs.IRQ_EN, 0x3C, prot=7)
    item = await env.access(False, Regs.IRQ_EN, prot=5)
    expect_equal(env, 'IRQ_EN with pprot', item['rdata'], 0x3C)
    env.assert_clean()


# =============================================================================
# PSLVERR
# =============================================================================

@cocotb.test()
async def test_pslverr_rows(dut):
    env = await started(dut, 6201)

    # unmapped and misaligned addresses
    for address in UNMAPPED + MISALIGNED:
        await env.write_expect(address, 0x1234, slverr=True)
        item = await env.access(False, address, check=False)
        if not item['slverr']:
            env.error('read of 0x%04x without PSLVERR' % address)

    # partial strobes, read-only registers, LATENCY range and OPMODE 3
    for strobe in (0x0, 0x1, 0x7, 0xE):
        await env.write_expect(Regs.IRQ_EN, 0xFF, slverr=True, strb=strobe)
    expect_equal(env, 'IRQ_EN after refused writes', await env.read(Regs.IRQ_EN), 0)
    for address in READ_ONLY:
        await env.write_expect(address, 0xFFFFFFFF, slverr=True)
    for value in (0, 63, 512, 0xFFFF, 0x80000040, 0x100000C8):
        await env.write_expect(Regs.LATENCY, value, slverr=True)
    expect_equal(env, 'LATENCY after refused writes', await env.read(Regs.LATENCY), 200)
    for value in (0x30, 0xFFFFFFFF):
        await env.write_expect(Regs.MODE, value, slverr=True)
    await env.write_expect(Regs.MODE, 0xFFFFFFCF, slverr=False)
    expect_equal(env, 'MODE', await env.read(Regs.MODE), 0)

    # spy commands with fields out of range
    for command in (16, 127, 36 << 8, 63 << 8, Regs.SPY_OUTPUT | (1 << 8),
                    Regs.SPY_OUTPUT | Regs.SPY_WRITE | (5 << 8)):
        await env.write_expect(Regs.SPY_CMD, command, slverr=True)
    env.assert_clean()


@cocotb.test()
async def test_pslverr_while_commit_pending(dut):
    env = await bring_up(dut, 6202, latency=511)

    # the second commit waits until every crossing of the first bank has left
    await env.commit({'EG_SEED': 20})
    await env.wait_commit(first=1)
    item = await env.write_ctrl(commit=True)
    await env.cycles(2)
    status = await env.read(Regs.STATUS)
    assert status & Regs.STATUS_COMMIT_PENDING, 'commit applied at once'
    await env.write_expect(Regs.EG_SEED, 30, slverr=True)
    await env.write_expect(Regs.COS(7), 30, slverr=True)
    await env.write_expect(Regs.CTRL, Regs.CTRL_ENABLE | Regs.CTRL_COMMIT, slverr=True)
    await env.write_expect(Regs.IRQ_EN, 0x3, slverr=False)
    await env.write_expect(Regs.LANE_EN0, 0x3, slverr=True)
    await env.wait_commit(first=1)
    await env.write_expect(Regs.EG_SEED, 30, slverr=False)
    env.log.info('commit written at %d applied after %d cycles' % (item['cycle'],
                                                                 env.cycle - item['cycle']))
    env.assert_clean()


# =============================================================================
# STATUS timing
# =============================================================================

async def status_series(env, start, count):
    seen = []
    for _ in range(count):
        item = await env.access(False, Regs.STATUS)
        seen.append((item['cycle'] - start, item['rdata'], item['expected'][1]))
    return seen


@cocotb.test()
async def test_status_timing(dut):
    """STATUS at every cycle after an idle commit, a commit at a pop and ENABLE cleared."""
    env = await bring_up(dut, 6301, latency=100)
    series = {}
    for skew in (0, 1):
        await env.enable(False)
        await env.wait_idle()
        await env.program({'EG_SEED': 9 + skew})
        item = await env.write_ctrl(commit=True)
        await env.cycles(skew)
        series[('idle commit', skew)] = await status_series(env, item['cycle'], 6)
        await env.enable(True)
        await env.wait_frames(4)
        await env.program({'EG_SEED': 12 + skew})
        item = await env.write_ctrl(commit=True)
        await env.cycles(skew)
        series[('commit at a pop', skew)] = await status_series(env, item['cycle'], 10)
        await env.wait_frames(3)
        item = await env.enable(False)
        await env.cycles(skew)
        series[('ENABLE cleared', skew)] = await status_series(env, item['cycle'], 4)
        await env.until(item['cycle'] + 100 - 6 + skew)
        series[('IDLE', skew)] = await status_series(env, item['cycle'], 6)
        await env.enable(True)
        await env.wait_frames(2)
    for (name, skew), values in sorted(series.items()):
        text = ['%d:%04x%s' % (offset, read or 0, '' if read == want else '/%04x' % want)
                for offset, read, want in values]
        env.log.info('%s, reads at access cycle:value/expected %s' % (name, ' '.join(text)))
    env.assert_clean()


def active_bank(status):
    return int(bool(status & Regs.STATUS_ACTIVE_BANK))


def status_differences(seen, expected):
    names = [name for name, shift, mask in STATUS_FIELDS
             if (seen >> shift) & mask != (expected >> shift) & mask]
    fields = sum(mask << shift for _, shift, mask in STATUS_FIELDS)
    if (seen ^ expected) & ~fields:
        names.append('reserved bits')
    return names


async def fill_input_rows(env, seed, rows):
    rng = random.Random(seed)
    towers = Towers(seed, random_plan(full=0.1, empty=0.1, busy=0.4))
    for row in range(rows):
        words = lane_words(towers.grid(row))
        for lane in range(NUM_LANES):
            word = words[lane] | (rng.getrandbits(2) << 256)
            for k in range(8):
                await env.write(Regs.SPY_BUF(k), (word >> (32 * k)) & 0xFFFFFFFF)
            await env.write(Regs.SPY_BUF(8), word >> 256)
            item = await env.write(Regs.SPY_CMD, Regs.SPY_WRITE | row | (lane << 8), check=False)
            if item['slverr']:
                env.error('input row %d lane %d write refused' % (row, lane))


def transfer_difference(name, item, access):
    where = '%s at a + %d (cycle %d)' % (name, item['cycle'] - access, item['cycle'])
    slverr, rdata = item['expected']
    if item['slverr'] is None or bool(item['slverr']) != bool(slverr):
        return '%s ends with PSLVERR %s, expected %d' % (where, item['slverr'], int(bool(slverr)))
    seen = item['rdata']
    if item['write'] or seen == rdata:
        return None
    if rdata is None:
        return '%s: the model gives no value' % where
    if seen is None:
        return '%s reads an unknown value, expected 0x%04x' % (where, rdata)
    text = '%s reads 0x%04x, expected 0x%04x' % (where, seen, rdata)
    if item['addr'] == Regs.STATUS:
        text += ' (%s)' % ', '.join(status_differences(seen, rdata))
    return text


def transfer_text(item, access):
    if item['write']:
        return 'a%+d EG_SEED<-0x%x pslverr %s/%d' % (item['cycle'] - access, item['data'],
                                                     item['slverr'], int(bool(item['expected'][0])))
    return 'a%+d 0x%04x/0x%04x' % (item['cycle'] - access, item['rdata'] or 0,
                                    item['expected'][1])


async def commit_without_enable(env, name, access, mode, seed=None):
    """CTRL = COMMIT with ENABLE clear in cycle access, and the transfers after it.

    The transfer at access + 2 is a STATUS read, or with seed a write of seed
    to EG_SEED that access + 4 reads back. Gives what differs from the model
    from access + 2 on, and None when nothing does.
    """
    if seed is None:
        plan = [('STATUS', 2, False, Regs.STATUS), ('STATUS', 4, False, Regs.STATUS)]
    else:
        plan = [('EG_SEED write', 2, True, Regs.EG_SEED), ('EG_SEED', 4, False, Regs.EG_SEED)]
    plan.append(('STATUS', 6, False, Regs.STATUS))
    before = cocotb.start_soon(env.access_at(access - 2, False, Regs.STATUS))
    tasks = [cocotb.start_soon(env.access_at(access + offset, write, address, seed or 0,
                                             check=False))
             for _, offset, write, address in plan]
    env.ctrl &= ~Regs.CTRL_ENABLE
    await env.access_at(access, True, Regs.CTRL, env.ctrl | Regs.CTRL_COMMIT)
    before = await before
    after = [await task for task in tasks]

    # the stimulus reached its state, and the model shows the commit by a + 2
    old_bank = active_bank(before['expected'][1])
    if not before['expected'][1] & mode:
        env.error('model: STATUS 0x%04x at a - 2, not %s' % (before['expected'][1], name))
    statuses = [item['expected'][1] for item in after if item['addr'] == Regs.STATUS]
    applied = all(not status & Regs.STATUS_COMMIT_PENDING and active_bank(status) != old_bank
                  for status in statuses)
    if not applied or after[0]['expected'][0]:
        env.error('model: %s shows no commit at a + 2' % name)

    env.log.info('%s: COMMIT with ENABLE clear at %d, seen/expected %s'
                 % (name, access, ' '.join(transfer_text(item, access)
                                           for item in [before] + after)))
    differences = [transfer_difference(label, item, access)
                   for (label, _, _, _), item in zip(plan, after)]
    differences = [text for text in differences if text]
    return '%s, %s' % (name, ', '.join(differences)) if differences else None


async def until_state(env, state, limit=CROSSING * 128 + 1000):
    for _ in range(limit):
        if env.model.state == state:
            return
        await env.cycles(1)
    raise AssertionError('alignment not in state %s after %d cycles' % (state, limit))


async def commit_at_every_phase(env, variant, state, mode, value, writes):
    """One commit with ENABLE clear at each offset of PHASES, back to idle between cases.

    Offsets whose parity equals writes follow the commit with an EG_SEED write
    instead of a STATUS read.
    """
    missed = []
    for index, offset in enumerate(PHASES):
        await env.program({'EG_SEED': value + index})
        if not env.ctrl & Regs.CTRL_ENABLE:
            await env.enable(True)
        await until_state(env, state)
        pop = env.model.next_pop + CROSSING
        access = pop + offset
        name = '%s at pop %s %d' % (variant, '-' if offset < 0 else '+', abs(offset))
        seed = value + 32 + index if offset % 2 == writes else None
        missed.append(await commit_without_enable(env, name, access, mode, seed))

        # phase against the model's last pop
        last = env.model.pops[-1]['cycle']
        wanted = pop if offset >= 0 else pop - CROSSING
        if last != wanted:
            env.error('model: %s, last pop at %d instead of %d' % (name, last, wanted))
        await env.wait_idle()
    return missed


@cocotb.test()
async def test_commit_with_enable_clear(dut):
    """CTRL = COMMIT with ENABLE clear at every phase of reading and injecting, and hunting."""
    env = await bring_up(dut, 6302, latency=100)

    # reading
    missed = await commit_at_every_phase(env, 'reading', 'read', Regs.STATUS_READING, 20, 1)

    # hunting for a first start
    await env.program({'EG_SEED': 42})
    item = await env.enable(True)
    access = item['cycle'] + 20
    missed.append(await commit_without_enable(env, 'hunting', access, Regs.STATUS_HUNTING))
    await env.wait_idle()

    # Injecting, entered from idle. Rows 0 and 1 are injected and row 2 is
    # fetched before ENABLE clears, so four written rows are enough.
    await fill_input_rows(env, 6303, 4)
    await env.commit({'MODE': Regs.OP_INJECT})
    await env.wait_commit()
    missed += await commit_at_every_phase(env, 'injecting', 'inject', Regs.STATUS_INJECTING,
                                          50, 0)
    env.assert_clean()

    # a plain AssertionError, so that the message lists every case as it is
    missed = [text for text in missed if text]
    if missed:
        raise AssertionError('commit with ENABLE clear not applied in a + 1: %s'
                             % '; '.join(missed))


# =============================================================================
# Counters, ERR and IRQ
# =============================================================================

def observed_counts(frames):
    counts = {'frames': len(frames)}
    for bit, name in ((SYNC, 'sync'), (SATURATED, 'saturated'), (EG_LOST, 'eg_lost'),
                      (JET_LOST, 'jet_lost')):
        counts[name] = sum(1 for frame in frames
                           if (decode_frame(frame['beats'])['flags'] >> bit) & 1)
    return counts


@cocotb.test()
async def test_counters(dut):
    rng = random.Random(6401)
    phases, lead, lag = spread_phases(6401)
    env = await bring_up(dut, 6401, latency=90, phases=phases,
                         plan=random_plan(full=0.05, busy=0.5),
                         config={'EG_SEED': 4, 'JET_SEED': 0})
    for k in range(3):
        env.lanes.add_fault(rng.randrange(36), env.lanes.next_serial + 30 + 200 * k, 'flip0')
    await env.cycles(CROSSING * 700)
    await commit_with_latency(env, 64)
    await env.wait_frames(20)

    # counters against the frames seen since reset
    counts = observed_counts(env.frames)
    values = {}
    for address, name in zip(COUNTERS, ('frames', 'sync', 'recovery', 'saturated', 'eg_lost',
                                        'jet_lost', 'discard')):
        values[name] = await env.read(address)
    await env.cycles(20)
    env.log.info('counters %s, frames seen %s' % (values, counts))
    for name in ('sync', 'saturated', 'eg_lost', 'jet_lost', 'recovery', 'discard'):
        if not values[name]:
            env.error('CNT_%s never counted' % name.upper())

    # a write clears, in every phase of the frame rhythm
    for offset in range(12):
        await env.cycles(1)
        await env.write(Regs.CNT_FRAMES, 0)
        await env.write(Regs.CNT_SATURATED, 0xFFFFFFFF)
        await env.read(Regs.CNT_FRAMES)
        await env.read(Regs.CNT_SATURATED)
        await env.cycles(offset)
    env.assert_clean()


async def commit_with_latency(env, latency):
    await env.commit({'LATENCY': latency})
    await env.wait_commit(first=1)


async def enable_cleared_near_error_pop(env, name, lane, offset, recoveries):
    """Clears ENABLE offset cycles after a flag fault's error pop, and reads the counters.

    The model must count the given number of recoveries and one SYNC frame.
    Gives what the design shows differently from the model.
    """
    await env.write(Regs.CNT_RECOVERY, 0)
    await env.write(Regs.CNT_SYNC, 0)
    if env.model.state != 'read' or env.model.next_pop is None:
        env.error('model: %s, not reading before the fault' % name)
        return []

    # pop of the faulty crossing, from the identifiers still to come
    serial = env.lanes.next_serial + 2
    env.lanes.add_fault(lane, serial, 'flip0')
    ahead = (env.front_end.fe_id(serial) - env.model.counter - 1) % 128
    pop = env.model.next_pop + CROSSING * ahead
    access = pop + offset

    plan = [('STATUS', 2, Regs.STATUS), ('CNT_RECOVERY', 4, Regs.CNT_RECOVERY),
            ('CNT_SYNC', 6, Regs.CNT_SYNC)]
    tasks = [cocotb.start_soon(env.access_at(access + delay, False, address, check=False))
             for _, delay, address in plan]
    env.ctrl &= ~Regs.CTRL_ENABLE
    await env.access_at(access, True, Regs.CTRL, env.ctrl)
    after = [await task for task in tasks]
    await env.wait_idle()
    for label, address in (('CNT_RECOVERY', Regs.CNT_RECOVERY), ('CNT_SYNC', Regs.CNT_SYNC),
                           ('STATUS', Regs.STATUS)):
        plan.append(('%s once idle' % label, None, address))
        after.append(await env.access(False, address, check=False))

    # the model saw the error pop and expects the counts under test
    popped = [item for item in env.model.pops if item['cycle'] == pop]
    if not popped or not popped[0]['sync'] or popped[0]['error_lanes'] != 1 << lane:
        env.error('model: %s, pop at %d is no error pop of lane %d' % (name, pop, lane))
    expected = {label: item['expected'][1] for (label, _, _), item in zip(plan, after)}
    for label in ('CNT_RECOVERY', 'CNT_RECOVERY once idle'):
        if expected[label] != recoveries:
            env.error('model: %s, %s %s, not %d' % (name, label, expected[label], recoveries))
    if expected['CNT_SYNC once idle'] != 1:
        env.error('model: %s, CNT_SYNC once idle %s, not 1'
                  % (name, expected['CNT_SYNC once idle']))

    values = ['%s 0x%04x/0x%04x' % (label, item['rdata'] or 0, item['expected'][1])
              for (label, _, _), item in zip(plan, after)]
    env.log.info('%s: pop %d, CTRL write at %d, seen/expected %s'
                 % (name, pop, access, ', '.join(values)))
    differences = [transfer_difference(label, item, access)
                   for (label, _, _), item in zip(plan, after)]
    return ['%s, %s' % (name, text) for text in differences if text]


@cocotb.test()
async def test_recovery_count_as_enable_clears(dut):
    """An error pop in the access cycle of an ENABLE clear is no recovery, a cycle earlier is."""
    env = await bring_up(dut, 6403, latency=100)
    differences = await enable_cleared_near_error_pop(env, 'ENABLE cleared at the error pop',
                                                      5, 0, 0)

    # control, with the recovery started a cycle before the write
    await env.enable(True)
    await until_state(env, 'read')
    differences += await enable_cleared_near_error_pop(env, 'ENABLE cleared after the error pop',
                                                       30, 1, 1)
    env.assert_clean()

    # a plain AssertionError, so that the message lists every difference as it is
    if differences:
        raise AssertionError('CNT_RECOVERY around an ENABLE clear: %s' % '; '.join(differences))


@cocotb.test()
async def test_err_and_irq(dut):
    rng = random.Random(6501)
    env = await bring_up(dut, 6501, latency=80, plan=random_plan(full=0.1, busy=0.5),
                         config={'EG_SEED': 4, 'JET_SEED': 0})
    env.lanes.add_fault(3, env.lanes.next_serial + 10, 'flip1')
    await env.cycles(CROSSING * 200)
    err = await env.read(Regs.ERR)
    env.log.info('ERR 0x%02x (%s)' % (err or 0, ' '.join(FLAG_NAMES[bit] for bit in range(8)
                                                         if (err or 0) >> bit & 1)))
    if not err or not err & 1:
        env.error('ERR 0x%x without SYNC after a flag fault' % (err or 0))

    # every interrupt enable bit, and clears at every phase of the frame rhythm
    for bit in range(8):
        await env.write(Regs.IRQ_EN, 1 << bit)
        await env.cycles(rng.randint(1, 30))
        await env.write(Regs.ERR, 1 << bit)
        await env.cycles(rng.randint(1, 12))
    await env.write(Regs.IRQ_EN, 0xFF)
    for offset in range(20):
        await env.write(Regs.ERR, 0xFF)
        await env.cycles(offset % 10)
        await env.read(Regs.ERR)
    await env.write(Regs.IRQ_EN, 0)
    env.log.info('irq checked in %d cycles, high in %d'
                 % (env.stats['irq_checks'], env.stats['irq_high']))
    assert env.stats['irq_high'] > 100
    env.assert_clean()


@cocotb.test()
async def test_lane_err_and_not_ready(dut):
    phases, lead, lag = spread_phases(6601)
    env = await bring_up(dut, 6601, latency=120, phases=phases)
    for lane in (lead, 33, lag):
        env.lanes.add_fault(lane, env.lanes.next_serial + 4, 'flip0')
        await env.cycles(CROSSING * 14)
        for _ in range(6):
            await env.read(Regs.LANE_ERR0)
            await env.read(Regs.LANE_ERR1)
            await env.read(Regs.NOT_READY0)
            await env.read(Regs.NOT_READY1)
            await env.cycles(7)
        await env.cycles(CROSSING * 140)
    env.assert_clean()
