# =============================================================================
# test_top_regs.py
# Register file, error register and interrupt tests
# =============================================================================

import cocotb

from vmt_env import Env, bring_up, value_of
from vmt_model import (COUNTER_NAMES, SYNC, OVERFLOW, BUSY, TIMEOUT, MISSING, MISMATCH, LATE,
                       RESYNC)

ALL_FLAGS = 0xFF
LEVEL_CYCLES = 40
LOW_LANE_ERROR = 3
HIGH_LANE_ERROR = 45
SPY_WINDOW = (0x8000, 0x8FFF)
SPY_MIN_WAITS = 2


# =============================================================================
# Helpers
# =============================================================================

class Knobs:
    """Traffic plan that a test can change while the links run."""

    def __init__(self, **knobs):
        self.knobs = dict(knobs)

    def __call__(self, serial):
        return dict(self.knobs)


class IrqProbe:
    """Records irq in every cycle so a test can check that the level holds."""

    def __init__(self, env):
        self.env = env
        self.levels = []
        env.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        self.levels.append(value_of(self.env.dut.irq))

    async def hold(self, level, what):
        # the first cycles after a register write may still show the old level
        await self.env.cycles(4)
        start = len(self.levels)
        await self.env.cycles(LEVEL_CYCLES)
        seen = set(self.levels[start:])
        if seen != {level}:
            self.env.error('irq %s over %d cycles, expected a steady %d (%s)'
                           % (sorted(seen, key=str), LEVEL_CYCLES, level, what))


async def access(env, write, addr, data=0, strb=0xF):
    item = env.apb.submit(write, addr, data, check=True, strb=strb)
    await item['done'].wait()
    waits = item['cycle'] - item['setup'] - 1
    if waits and not SPY_WINDOW[0] <= addr <= SPY_WINDOW[1]:
        env.error('%s 0x%04x set up in cycle %d took %d wait states'
                  % ('write' if write else 'read', addr, item['setup'], waits))
    item['waits'] = waits
    return item


async def refused(env, write, addr, data=0, strb=0xF, why=''):
    item = await access(env, write, addr, data, strb)
    if not item['slverr']:
        env.error('%s 0x%04x (data 0x%x, pstrb 0x%x) not refused: %s'
                  % ('write' if write else 'read', addr, data, strb, why))
    return item


async def accepted(env, write, addr, data=0, why=''):
    item = await access(env, write, addr, data)
    if item['slverr']:
        env.error('%s 0x%04x (data 0x%x) refused: %s'
                  % ('write' if write else 'read', addr, data, why))
    return item


async def wait_flag(env, name, limit=6000):
    start = env.stats[name]
    for _ in range(limit):
        if env.stats[name] > start:
            return
        await env.cycles(1)
    env.error('no word with %s within %d cycles' % (name.upper(), limit))


def serial_away_from_marker(env, distance):
    serial = env.lanes.next_serial + 2
    if (-serial) % 128 < distance or serial % 128 < 4:
        serial = (serial // 128 + 1) * 128 + 10
    return serial


def counter_address(env, name):
    return env.regs.CNT_WORDS + 4 * COUNTER_NAMES.index(name)


# =============================================================================
# Reset and refused accesses
# =============================================================================

@cocotb.test()
async def test_first_access_and_refused_accesses(dut):
    env = Env(dut, 700)
    env.check_irq = True
    regs = env.regs
    await env.start(reset_cycles=8, settle=0)
    env.assert_reset()
    await env.cycles(4)

    # transfers queued from the first cycle after rst_n rises
    env.release_reset()
    first = [env.apb.submit(True, regs.IRQ_EN, 0x5A), env.apb.submit(False, regs.IRQ_EN),
             env.apb.submit(False, regs.ERR), env.apb.submit(False, regs.NOT_READY0),
             env.apb.submit(False, regs.NOT_READY1), env.apb.submit(False, regs.LANE_ERR0),
             env.apb.submit(False, regs.CNT_WORDS)]
    await env.cycles(1)
    release = env.cycle
    for item in first:
        await item['done'].wait()
    for item in first:
        env.log.info('%s 0x%04x set up in cycle %d, done in %d, rst_n high from %d'
                     % ('write' if item['write'] else 'read', item['addr'], item['setup'],
                        item['cycle'], release))
    assert first[0]['setup'] == release, 'first transfer not set up right after release'
    assert first[1]['rdata'] == 0x5A and first[2]['rdata'] == 0
    assert first[3]['rdata'] == 0xFFFFFFFF and first[4]['rdata'] == 0x00FFFFFF

    # unmapped and misaligned addresses
    unmapped = (0x001C, 0x0030, 0x003C, 0x005C, 0x00FC, 0x0130, 0x0400 + 4 * 224,
                0x1000 + 16 * 224, 0x2000 + 4 * 224, 0x2000 + 4 * 768, 0x3000, 0x5000,
                regs.SPY_BUF(29), regs.SPY_BUF(31), regs.SPY_CMD + 4, 0xFFFC)
    for addr in unmapped:
        await refused(env, False, addr, why='unmapped')
        await refused(env, True, addr, 0xFFFFFFFF, why='unmapped')
    for addr in (regs.IRQ_EN + 1, regs.IRQ_EN + 2, regs.IRQ_EN + 3, regs.CNT_WORDS + 2,
                 regs.CAP + 1, regs.PT(0) + 1, regs.SPY_BUF(0) + 2):
        await refused(env, True, addr, 0x3C, why='paddr[1:0] not zero')
        await refused(env, False, addr, why='paddr[1:0] not zero')

    # write strobes other than 4'hF
    for strb in (0x0, 0x1, 0x7, 0xE):
        await refused(env, True, regs.IRQ_EN, 0xFF, strb=strb, why='pstrb')
        await refused(env, True, regs.ERR, 0xFF, strb=strb, why='pstrb')
        await refused(env, True, regs.CAP, 3, strb=strb, why='pstrb')

    # read-only registers and write-only tables
    for addr in (regs.ID, regs.STATUS, regs.LANE_ERR0, regs.LANE_ERR1, regs.NOT_READY0,
                 regs.NOT_READY1):
        await refused(env, True, addr, 0, why='read-only register')
    for addr in (regs.GEO(0), regs.GEO(223), regs.NBR(5, 3), regs.M1WIN(2, 223), regs.PT(0),
                 regs.PT(1023)):
        await refused(env, False, addr, why='write-only table')

    # range checks on all 32 bits, MODE on bits 5:4 only
    for value in (0, 13, 15, 0x80000005, 0x10):
        await refused(env, True, regs.CAP, value, why='CAP range')
    for value in (0, 63, 512, 0x000100C8, 0xFFFFFFFF):
        await refused(env, True, regs.LATENCY, value, why='LATENCY range')
    for value in (0x30, 0x31, 0xF0, 0xFFFFFFFF):
        await refused(env, True, regs.MODE, value, why='OPMODE 3')

    # nothing above left a trace
    assert await env.read(regs.IRQ_EN) == 0x5A
    assert await env.read(regs.CAP) == 12 and await env.read(regs.LATENCY) == 200
    assert await env.read(regs.MODE) == 0
    for name in COUNTER_NAMES:
        assert await env.read(counter_address(env, name)) == 0

    # accepted edge values and stored bits
    for name, value, stored in (('CAP', 1, 1), ('CAP', 12, 12), ('LATENCY', 64, 64),
                                ('LATENCY', 511, 511), ('MODE', 0xFFFFFFC1, 0x01),
                                ('MODE', 0x21, 0x21), ('PT_THRESHOLD', 0xFFFFFF80, 0x80),
                                ('RESTART_ID', 0xFFFFFFFF, 0x7F)):
        await accepted(env, True, getattr(regs, name), value, why=name)
        read = await env.read(getattr(regs, name))
        assert read == stored, '%s reads 0x%x after 0x%x' % (name, read, value)
    for addr, value, stored in ((regs.IRQ_EN, 0xFFFFFF00, 0), (regs.IRQ_EN, 0x1A5, 0xA5),
                                (regs.FREEZE_MASK, 0xFFFFFFFF, 0xFF), (regs.HALF, 0xFFFFFFFE, 0),
                                (regs.HALF, 3, 1)):
        await accepted(env, True, addr, value, why='read-write register in IDLE')
        assert await env.read(addr) == stored
    for prot in (1, 2, 4, 7):
        item = env.apb.submit(True, regs.IRQ_EN, 0x10 + prot)
        item['prot'] = prot
        await item['done'].wait()
        item = env.apb.submit(False, regs.IRQ_EN)
        item['prot'] = prot
        await item['done'].wait()
        assert item['rdata'] == 0x10 + prot and not item['slverr'], 'pprot %d' % prot
    await accepted(env, True, regs.ERR, 0xFFFFFFFF, why='ERR clear')
    for name in COUNTER_NAMES:
        await accepted(env, True, counter_address(env, name), 0xFFFFFFFF, why='counter clear')
    assert await env.read(regs.ERR) == 0
    assert not value_of(dut.irq)
    assert env.irq_checks > 100
    env.assert_clean()


@cocotb.test()
async def test_spy_window_wait_states(dut):
    env = Env(dut, 705)
    regs = env.regs
    await env.start()

    # buffer words and commands to both RAMs while IDLE, so none is refused
    accesses = [(True, regs.SPY_BUF(k), 0x01010101 * k) for k in (0, 1, 17, 28)]
    accesses += [(False, regs.SPY_BUF(k), 0) for k in (0, 1, 17, 28)]
    accesses += [(True, regs.SPY_CMD, regs.SPY_CMD_WRITE | 9), (True, regs.SPY_CMD, 9),
                 (True, regs.SPY_CMD, regs.SPY_CMD_OUTPUT | 9), (False, regs.SPY_CMD, 0)]
    for write, addr, data in accesses:
        item = await accepted(env, write, addr, data, why='spy window while IDLE')
        env.log.info('%s 0x%04x: %d wait states' % ('write' if write else 'read', addr,
                                                   item['waits']))
        if item['waits'] < SPY_MIN_WAITS:
            env.error('%s 0x%04x took %d wait states, expected at least %d'
                      % ('write' if write else 'read', addr, item['waits'], SPY_MIN_WAITS))
    read = await env.read(regs.SPY_BUF(17), check=False)
    assert read == 0x11111111, 'spy buffer word 17 reads 0x%x' % (read or 0)
    env.assert_clean()


@cocotb.test()
async def test_refusals_under_traffic(dut):
    env = await bring_up(dut, 701, traffic_plan=Knobs(muons=(0, 2), noise=0.01), round_trip=20,
                         spread=4, bank={'latency': 150})
    env.check_irq = True
    regs = env.regs
    model = env.model

    # static tables and HALF outside IDLE
    await env.cycles(10 * 20)
    for addr, data in ((regs.GEO(10), env.geom.geo_word(10)), (regs.NBR(10, 1), 0),
                       (regs.M1WIN(1, 10), env.geom.m1win_word(256 + 10)), (regs.HALF, 1)):
        await refused(env, True, addr, data, why='not IDLE')
    assert await env.read(regs.HALF) == 0

    # shadow writes and COMMIT while a commit waits for the old bank
    await env.commit(cap=5)
    await env.wait_commit_applied()
    await env.write(regs.CTRL, env.ctrl_value(commit=True))
    await env.cycles(10 * 3)
    assert model.commit_at is not None
    await refused(env, True, regs.CAP, 7, why='shadow write while COMMIT_PENDING')
    await refused(env, True, regs.LATENCY, 300, why='shadow write while COMMIT_PENDING')
    await refused(env, True, regs.CTRL, env.ctrl_value(commit=True), why='COMMIT while pending')
    await accepted(env, True, regs.IRQ_EN, 0, why='IRQ_EN while COMMIT_PENDING')
    status = await env.read(regs.STATUS, check=False)
    assert status & regs.STATUS_COMMIT_PENDING and await env.read(regs.CAP) == 5
    await env.wait_commit_applied()
    await env.cycles(4)
    status = await env.read(regs.STATUS, check=False)
    if status & regs.STATUS_COMMIT_PENDING or (bool(status & regs.STATUS_ACTIVE_BANK)
                                               != bool(model.active)):
        env.error('STATUS 0x%x after the commit, active bank %d' % (status, model.active))

    # LUT_SWAP and pT writes while a swap is pending, then while the old bank is in flight.
    # The pT RAM is not cleared by reset, so the standby bank gets the table first.
    await env.program_pt(env.pt_table)
    await env.lut_swap()
    await env.wait_commit_applied()
    await env.lut_swap()
    await env.cycles(10 * 3)
    assert model.lut_swap_at is not None
    await refused(env, True, regs.CTRL, env.ctrl_value(swap=True), why='LUT_SWAP while pending')
    await refused(env, True, regs.PT(17), 0x01020304, why='pT write while LUT_SWAP_PENDING')
    status = await env.read(regs.STATUS, check=False)
    if not status & regs.STATUS_LUT_SWAP_PENDING:
        env.error('STATUS 0x%x without LUT_SWAP_PENDING' % status)
    if bool(status & regs.STATUS_ACTIVE_LUT_BANK) != bool(model.lut_active):
        env.error('STATUS 0x%x, active pT bank %d' % (status, model.lut_active))
    await env.wait_commit_applied()
    await env.cycles(10 * 3)
    assert model._standby_busy('lut_bank', 1 - model.lut_active, env.cycle)
    await refused(env, True, regs.PT(18), 0x01020304, why='pT write with the standby bank in flight')
    await env.drain_standby_lut()
    await env.cycles(4)
    status = await env.read(regs.STATUS, check=False)
    if status & regs.STATUS_LUT_SWAP_PENDING or (bool(status & regs.STATUS_ACTIVE_LUT_BANK)
                                                 != bool(model.lut_active)):
        env.error('STATUS 0x%x after the swap, active pT bank %d' % (status, model.lut_active))
    await accepted(env, True, regs.PT(18), 0x01020304, why='pT write after the old bank left')

    # spy command writes while the datapath records
    await env.commit(mode=0x10)
    await env.wait_commit_applied()
    await env.cycles(10 * 5)
    await accepted(env, True, regs.SPY_BUF(3), 0x12345678, why='spy buffer write')
    await accepted(env, False, regs.SPY_BUF(3), why='spy buffer read')
    await refused(env, True, regs.SPY_CMD, 5, why='input spy RAM in use')
    await refused(env, True, regs.SPY_CMD, regs.SPY_CMD_OUTPUT | 5, why='output spy RAM in use')
    await refused(env, True, regs.SPY_CMD, regs.SPY_CMD_WRITE | 6, why='input spy RAM in use')
    await env.commit(mode=0)
    await env.wait_commit_applied()

    await env.cycles(10 * 20)
    assert env.stats['words'] > 50
    env.assert_clean()


# =============================================================================
# Error register and interrupt
# =============================================================================

async def check_source(env, probe, bit):
    """ERR bit alone, irq enabled, masked and cleared, with the level held in between."""
    regs = env.regs
    name = ('SYNC', 'OVERFLOW', 'BUSY', 'TIMEOUT', 'MISSING', 'MISMATCH', 'LATE', 'RESYNC')[bit]
    err = await env.read(regs.ERR)
    if not err & (1 << bit):
        env.error('ERR 0x%02x without %s' % (err or 0, name))
    await env.write(regs.ERR, ALL_FLAGS & ~(1 << bit))
    err = await env.read(regs.ERR)
    if err != 1 << bit:
        env.error('ERR 0x%02x after clearing all but %s' % (err or 0, name))

    await env.write(regs.IRQ_EN, 1 << bit)
    await probe.hold(1, '%s enabled' % name)
    await env.write(regs.IRQ_EN, ALL_FLAGS & ~(1 << bit))
    await probe.hold(0, '%s masked, others enabled' % name)
    await env.write(regs.IRQ_EN, ALL_FLAGS)
    await probe.hold(1, 'all enabled')
    await env.write(regs.ERR, 0)
    await probe.hold(1, 'ERR written with zero')
    await env.write(regs.ERR, 1 << bit)
    await probe.hold(0, '%s cleared' % name)
    assert await env.read(regs.ERR) == 0
    await env.write(regs.IRQ_EN, 0)
    env.log.info('%s: ERR, IRQ_EN and irq checked' % name)


def one_fault(env):
    armed = []

    def fault(lane, ident, sector, cycle):
        if lane == 5 and armed:
            return armed.pop()
        return None
    env.responder.fault = fault
    return armed


@cocotb.test()
async def test_error_register_and_irq(dut):
    knobs = Knobs(muons=(1, 2), noise=0.01)
    env = await bring_up(dut, 702, traffic_plan=knobs, round_trip=20, spread=4,
                         bank={'latency': 120})
    env.check_irq = True
    probe = IrqProbe(env)
    regs = env.regs
    armed = one_fault(env)

    # RESYNC of the first word, irq low while IRQ_EN is zero
    await env.cycles(10 * 10)
    assert env.stats['resync'] == 1 and not value_of(dut.irq)
    await check_source(env, probe, RESYNC)

    # SYNC from a flag fault far from the marker, so the recovery loses crossings
    serial = serial_away_from_marker(env, 30)
    env.lanes.faults[(20, serial)] = 'flip0'
    await wait_flag(env, 'sync', limit=10 * (serial - env.lanes.next_serial + 60))
    await wait_flag(env, 'resync', limit=10 * 200)
    await env.cycles(10 * 5)
    assert env.model.counters['lost'] > 0
    await check_source(env, probe, SYNC)

    # OVERFLOW with CAP 1 and two or three muons per crossing
    await env.commit(cap=1)
    knobs.knobs['muons'] = (2, 3)
    await wait_flag(env, 'overflow')
    knobs.knobs['muons'] = (1, 2)
    await env.commit(cap=12)
    await env.wait_commit_applied()
    await env.cycles(10 * 40)
    await check_source(env, probe, OVERFLOW)

    # TIMEOUT and MISSING from dropped replies, one source at a time
    for bit in (TIMEOUT, MISSING):
        armed.append('drop')
        await wait_flag(env, 'missing')
        await env.cycles(10 * 3)
        await check_source(env, probe, bit)

    # MISMATCH from a duplicated reply, LATE from one 300 cycles late
    armed.append('dup')
    await wait_flag(env, 'mismatch')
    await env.cycles(10 * 3)
    await check_source(env, probe, MISMATCH)
    armed.append(('delay', 300))
    await wait_flag(env, 'late')
    await env.cycles(10 * 3)
    await check_source(env, probe, LATE)

    # a counter cleared while words arrive
    await env.write(regs.CNT_WORDS, 0)
    await env.cycles(10 * 30 + 3)
    words = await env.read(regs.CNT_WORDS)
    assert 25 <= words <= 35, 'CNT_WORDS %d thirty crossings after its clear' % words

    # every counter cleared once the links stop
    await env.enable(False)
    await env.drain()
    await env.cycles(20)
    for name in COUNTER_NAMES:
        addr = counter_address(env, name)
        before = await env.read(addr)
        if name != 'flag%d' % BUSY and not before:
            env.error('CNT %s is zero before its clear' % name)
        await env.write(addr, 0x5A5A5A5A if name == 'words' else 0)
        after = await env.read(addr)
        env.log.info('counter %-9s %6d, after its clear %d' % (name, before or 0, after or 0))
        assert after == 0
    assert env.irq_checks > 3000
    env.assert_clean()


@cocotb.test()
async def test_busy_irq(dut):
    knobs = Knobs(muons=(2, 3), noise=0.0)
    env = await bring_up(dut, 703, traffic_plan=knobs, round_trip=20, spread=4,
                         bank={'latency': 511}, loose=True)
    env.check_irq = True
    probe = IrqProbe(env)
    regs = env.regs

    # hold every request lane until the dispatcher queue overflows
    await env.cycles(10 * 10)
    await env.write(regs.ERR, ALL_FLAGS)
    for lane in range(8):
        env.responder.hold[lane] = (env.cycle, env.cycle + 10 * 45)
    await wait_flag(env, 'busy', limit=10 * 120)
    await env.cycles(10 * 60)
    env.log.info('stats %s' % env.stats)
    await check_source(env, probe, BUSY)
    busy_words = await env.read(regs.CNT_FLAG(BUSY))
    assert busy_words >= 1
    await env.write(regs.CNT_FLAG(BUSY), 0)
    assert await env.read(regs.CNT_FLAG(BUSY)) == 0
    env.assert_clean()


# =============================================================================
# Lane status during hunting and after an error
# =============================================================================

async def lane_reads(env):
    regs = env.regs
    values = []
    for addr in (regs.NOT_READY0, regs.NOT_READY1, regs.LANE_ERR0, regs.LANE_ERR1, regs.HALF):
        values.append(await env.read(addr))
    return values


@cocotb.test()
async def test_lane_status_hunting_and_error(dut):
    env = Env(dut, 704, traffic_plan=Knobs(muons=(0, 2), noise=0.01), round_trip=20, spread=4)
    env.check_irq = True
    regs = env.regs
    model = env.model
    await env.start()
    await env.write(regs.HALF, 1)
    await env.setup()
    await env.write(regs.IRQ_EN, 1 << SYNC)

    # first start just after a marker passed, so the lanes hunt for a whole turn
    marker = (env.cycle // 10 // 128 + 1) * 128
    await env.until(10 * marker + 200)
    await env.enable_when_quiet()
    await env.cycles(2)
    hunting_reads = 0
    partial = False
    limit = env.cycle + 10 * 200
    while model.state in ('hunt', 'wait') and env.cycle < limit:
        not_ready0, not_ready1, lane_err0, lane_err1, half = await lane_reads(env)
        assert half == 1 and lane_err0 == 0 and lane_err1 == 0
        partial |= 0 < (not_ready0 | (not_ready1 << 32)) < (1 << 56) - 1
        if model.state == 'hunt':
            status = await env.read(regs.STATUS, check=False)
            if model.state == 'hunt' and not status & regs.STATUS_HUNTING:
                env.error('STATUS 0x%x without HUNTING during the first start' % status)
        hunting_reads += 1
        await refused(env, True, regs.HALF, 0, why='HALF while hunting')
        await env.cycles(17)
    assert hunting_reads > 15 and partial
    await env.wait_first_word()

    # flag error on one lane of each register, far from the marker
    await env.cycles(10 * 20)
    serial = serial_away_from_marker(env, 80)
    for lane in (LOW_LANE_ERROR, HIGH_LANE_ERROR):
        env.lanes.faults[(lane, serial)] = 'flip0'
    recoveries = model.counters['recovery']
    limit = env.cycle + 10 * (serial - env.lanes.next_serial + 60)
    while model.counters['recovery'] == recoveries and env.cycle < limit:
        await env.cycles(1)
    error_pop = model.recovery_from
    assert error_pop is not None and model.state in ('hunt', 'wait')
    await env.cycles(5)

    # LANE_ERR holds the two lanes, NOT_READY follows the hunt
    recovery_reads = 0
    waiting = 0
    while model.state in ('hunt', 'wait') and env.cycle < error_pop + 10 * 140:
        not_ready0, not_ready1, lane_err0, lane_err1, half = await lane_reads(env)
        assert lane_err0 == 1 << LOW_LANE_ERROR, 'LANE_ERR0 0x%x' % lane_err0
        assert lane_err1 == 1 << (HIGH_LANE_ERROR - 32), 'LANE_ERR1 0x%x' % lane_err1
        assert half == 1
        waiting |= not_ready0 | (not_ready1 << 32)
        recovery_reads += 1
        await env.cycles(23)
    assert recovery_reads > 15 and waiting and model.state == 'read'
    assert env.stats['sync'] == 1
    await env.wait_resync()

    # reading again: LANE_ERR keeps the last error pop
    for _ in range(20):
        not_ready0, not_ready1, lane_err0, lane_err1, half = await lane_reads(env)
        assert lane_err0 == 1 << LOW_LANE_ERROR and lane_err1 == 1 << (HIGH_LANE_ERROR - 32)
        await env.cycles(31)
    assert value_of(dut.irq) == 1
    await env.write(regs.ERR, ALL_FLAGS)
    await env.cycles(8)
    assert value_of(dut.irq) == 0
    env.assert_clean()
