# =============================================================================
# test_pix_regs.py
# Register map, PSLVERR, ERR, irq and counters
# =============================================================================

import cocotb

import pix_model as pm
from pix_env import XING, Env, bring_up, level_log, region_bits, strobe_cycle, write_in
from pix_traffic import Ready

RESET_VALUES = (
    (pm.ID,           pm.ID_VALUE),
    (pm.CTRL,         0x00000000),
    (pm.LATENCY,      0x00000064),
    (pm.STATUS,       0x00000100),
    (pm.FIFO_LEVEL0,  0x00000000),
    (pm.FIFO_LEVEL1,  0x00000000),
    (pm.ERR,          0x00000000),
    (pm.IRQ_EN,       0x00000000),
    (pm.INJ_CTRL,     0x00000001),
    (pm.MASK_ADDR,    0x00000000),
    (pm.MASK_DATA,    0xFFFFFFFF),
    (pm.CNT_TRIG,     0x00000000),
    (pm.CNT_REFUSED,  0x00000000),
    (pm.CNT_EVENTS,   0x00000000),
    (pm.CNT_HIT_LOST, 0x00000000),
)
READABLE = tuple(addr for addr, _ in RESET_VALUES if addr != pm.MASK_DATA)
COUNTERS = (pm.CNT_TRIG, pm.CNT_REFUSED, pm.CNT_EVENTS, pm.CNT_HIT_LOST)


async def snapshot(env):
    return {addr: await env.read(addr, check=False) for addr in READABLE}


def compare(env, what, seen, want):
    wrong = [addr for addr in want if seen.get(addr) != want[addr]]
    for addr in wrong:
        env.error('%s: register 0x%02x reads %s, expected 0x%08x'
                  % (what, addr, seen.get(addr), want[addr]))
    return not wrong


class Refusals:
    """Accesses that must end with PSLVERR and read data zero, by table row."""

    def __init__(self, env):
        self.env = env
        self.rows = {}

    async def access(self, row, write, addr, data=0, strb=0xF, check=True):
        item = await self.env.access(write, addr, data, check=check, strb=strb)
        good = item['slverr'] == 1 and (write or item['rdata'] == 0)
        if not good:
            self.env.error('%s: %s 0x%04x data 0x%x strobes 0x%x ended with pslverr %s, read '
                           'data %s' % (row, 'write' if write else 'read', addr, data, strb,
                                        item['slverr'], item['rdata']))
        passed, total = self.rows.get(row, (0, 0))
        self.rows[row] = (passed + good, total + 1)
        return item


def drive_read_strobes(env):
    """pstrb driven on reads too, from item['read_strb'], which reads ignore."""
    drive = env.apb.drive

    def driving(cycle):
        drive(cycle)
        item = env.apb.current
        if item is not None and not item['write'] and 'read_strb' in item:
            env.h['pstrb'].value = item['read_strb']
    env.apb.drive = driving


# =============================================================================
# Reset values and every PSLVERR row
# =============================================================================

@cocotb.test()
async def test_reset_values_and_pslverr(dut):
    seed = 1101
    env = Env(dut, seed)
    drive_read_strobes(env)
    await env.start()

    # reset values
    reset = {}
    for addr, value in RESET_VALUES:
        reset[addr] = await env.read(addr)
    compare(env, 'after reset', reset, dict(RESET_VALUES))
    reset_wrong = sum(reset[addr] != value for addr, value in RESET_VALUES)
    refusals = Refusals(env)
    await refusals.access('read of INJ_CMD', False, pm.INJ_CMD)

    # pprot and read strobes are ignored from here on
    env.h['pprot'].value = 0b101
    for strobes in (0x0, 0x5, 0xF):
        item = env.apb.submit(False, pm.INJ_CTRL)
        item['read_strb'] = strobes
        await item['done'].wait()
        if item['slverr'] or item['rdata'] != 1:
            env.error('INJ_CTRL read with pstrb 0x%x: 0x%x, pslverr %s'
                      % (strobes, item['rdata'] or 0, item['slverr']))

    # unlisted bits read as zero and are ignored on writes
    await env.write(pm.CTRL, 0xFFFFFFFC)
    await env.write(pm.INJ_CTRL, 0xFFFFF1F3)
    await env.write(pm.IRQ_EN, 0xFFFFFFF8)
    await env.write(pm.MASK_ADDR, 0xFFFFFE05)
    want = dict(RESET_VALUES)
    del want[pm.MASK_DATA]
    want.update({pm.INJ_CTRL: 0x103, pm.MASK_ADDR: 0x005})
    compare(env, 'unlisted bits written', await snapshot(env), want)

    # addresses outside the map and not word-aligned
    for addr in (0x0040, 0x007C, 0x0100, 0x8000, 0xFFFC):
        await refusals.access('address 0x40 or above', False, addr)
        await refusals.access('address 0x40 or above', True, addr, 0xFFFFFFFF)
    for addr in (0x0005, 0x0006, 0x0007, 0x0019, 0x0029, 0x002D, 0x002E, 0x003F):
        await refusals.access('paddr[1:0] not zero', False, addr)
        await refusals.access('paddr[1:0] not zero', True, addr, 0xFFFFFFFF)

    # write strobes other than 4'hF, on a plain, a window and a counter register
    for strobes in (0x0, 0x1, 0x7, 0xE):
        await refusals.access("pstrb other than 4'hF", True, pm.CTRL, 3, strobes)
        await refusals.access("pstrb other than 4'hF", True, pm.MASK_DATA, 0, strobes)
        await refusals.access("pstrb other than 4'hF", True, pm.CNT_TRIG, 0, strobes)

    # read-only registers
    for addr in (pm.ID, pm.STATUS, pm.FIFO_LEVEL0, pm.FIFO_LEVEL1):
        await refusals.access('write to a read-only register', True, addr, 0xFFFFFFFF)

    # INJ_CTRL with INJ_WIDTH 0
    for value in (0x000, 0x100, 0xFFFFFFF0):
        await refusals.access('INJ_CTRL with INJ_WIDTH 0', True, pm.INJ_CTRL, value)

    # LATENCY outside 16 to 511 on all 32 bits, then within it
    for value in (0, 15, 512, 0x10010, 0x80000020, 0xFFFFFFFF):
        await refusals.access('LATENCY outside 16 to 511', True, pm.LATENCY, value)
    await env.write_expect(pm.LATENCY, 511, 0)
    await env.write_expect(pm.LATENCY, 16, 0)
    await env.write(pm.CTRL, pm.CTRL_ENABLE)
    await refusals.access('LATENCY with ENABLE set', True, pm.LATENCY, 20)
    await env.write(pm.CTRL, 0)

    # every refused access left the registers and the mask window alone
    want.update({pm.LATENCY: 16})
    compare(env, 'after the refused accesses', await snapshot(env), want)
    await env.write(pm.MASK_ADDR, 5)
    word = await env.read(pm.MASK_DATA)
    address = await env.read(pm.MASK_ADDR)
    if word != 0xFFFFFFFF or address != 6:
        env.error('mask word 5 reads %s and MASK_ADDR %s after refused MASK_DATA writes'
                  % (word, address))

    # INJ_CMD while armed, with no strobe to start it, then in the start
    # strobe's cycle; a write with START clear is refused while armed too
    await env.write_expect(pm.INJ_CMD, 1, 0)
    await refusals.access('INJ_CMD while armed', True, pm.INJ_CMD, 1)
    await refusals.access('INJ_CMD while armed', True, pm.INJ_CMD, 0, check=False)
    env.start_strobes(env.cycle + 30)
    start = env.next_strobe
    await refusals.access('INJ_CMD while armed', True, pm.INJ_CMD, 1)
    item = await write_in(env, pm.INJ_CMD, 1, start, check=False)
    if item['slverr'] != 1:
        env.error('INJ_CMD write in the start strobe cycle ended with pslverr %s'
                  % item['slverr'])
    passed, total = refusals.rows.get('INJ_CMD while armed', (0, 0))
    refusals.rows['INJ_CMD while armed'] = (passed + (item['slverr'] == 1), total + 1)
    await env.write_expect(pm.INJ_CMD, 0, 0)
    await env.write_expect(pm.INJ_CMD, 1, 0)
    await env.crossings(2)

    rows = ', '.join('%s %d/%d' % (row, passed, total)
                     for row, (passed, total) in refusals.rows.items())
    env.log.info('reset values: %d of %d wrong; PSLVERR rows passed/accesses: %s'
                 % (reset_wrong, len(RESET_VALUES), rows))
    assert len(refusals.rows) == 9
    assert all(passed == total for passed, total in refusals.rows.values())
    env.assert_clean()


# =============================================================================
# ERR, irq and counters
# =============================================================================

@cocotb.test()
async def test_err_irq_and_counters(dut):
    seed = 1201
    latency = 16
    ready = Ready(seed + 2, duty=0.0)
    env = await bring_up(dut, seed, latency, ready=ready, start_traffic=False)
    env.apb.gap_share = 0.0
    irq = level_log(env, 'irq')
    hits, trig = {}, set()
    env.scripted(hits=hits, trig=trig, background=False)
    env.start_strobes(env.cycle + 3)

    # every ERR bit: 33 triggers behind out_ready, an early strobe and a
    # ninth hit in one region within L
    first = 17
    trig.update(range(first, first + pm.TAGS + 1))
    env.extra[strobe_cycle(env, 20) + 4] = ([], 0, 0, 0)
    pair = region_bits(5, 5, [0, 1])
    for k in range(pm.SLOTS + 1):
        hits[2 + k] = [pair[k % 2]]
    await env.crossings(first + pm.TAGS + 3)
    await env.cycles(pm.SETTLE_CYCLES)
    seen = {addr: await env.read(addr) for addr in (pm.ERR,) + COUNTERS}
    want = {pm.ERR: 7, pm.CNT_TRIG: pm.TAGS + 1, pm.CNT_REFUSED: 1, pm.CNT_EVENTS: 0,
            pm.CNT_HIT_LOST: 1}
    env.log.info('errors raised: %s' % {'0x%02x' % addr: value for addr, value in seen.items()})
    compare(env, 'errors raised', seen, want)

    # irq against every IRQ_EN value, in every cycle between the writes
    levels = {}
    for enables in (1, 2, 4, 3, 5, 6, 7, 0):
        item = await env.write(pm.IRQ_EN, enables)
        await env.cycles(6)
        expected = int(bool(7 & enables))
        span = [irq.get(cycle) for cycle in range(item['cycle'] + 1, env.cycle)]
        levels[enables] = irq.get(item['cycle'] + 1)
        if any(level != expected for level in span):
            env.error('irq %s after IRQ_EN 0x%x with ERR 0x7' % (span, enables))

    # W1C: a zero and a refused write leave ERR alone
    await env.write(pm.IRQ_EN, 7)
    await env.write_expect(pm.ERR, 0, 0)
    await env.write_expect(pm.ERR, 7, 1, strb=0x1)
    steps = []
    for value, left in ((pm.ERR_TRIG_REFUSED, 5), (pm.ERR_STROBE, 4), (pm.ERR_HIT_LOST, 0)):
        item = await env.write(pm.ERR, value)
        read = await env.access(False, pm.ERR)
        level = irq.get(read['setup'])
        steps.append((value, read['rdata'], level))
        if read['rdata'] != left or level != int(bool(left)):
            env.error('ERR 0x%x and irq %s after writing 0x%x, expected 0x%x'
                      % (read['rdata'] or 0, level, value, left))

    # counters: a refused write keeps the count, any write clears it
    await env.write_expect(pm.CNT_TRIG, 0, 1, strb=0xE)
    ready.set(level=1)
    await env.wait_for(lambda: env.trailers >= pm.TAGS, 2000, 'every held event')
    await env.cycles(pm.SETTLE_CYCLES)
    before = {addr: await env.read(addr) for addr in COUNTERS}
    for addr, data in zip(COUNTERS, (0, 0xFFFFFFFF, 0x5A5A5A5A, 1)):
        await env.write_expect(addr, data, 0)
    await env.cycles(pm.SETTLE_CYCLES)
    after = {addr: await env.read(addr) for addr in COUNTERS}
    env.log.info('counters before clear %s, after %s' % (list(before.values()),
                                                         list(after.values())))
    if list(before.values()) != [pm.TAGS + 1, 1, pm.TAGS, 1] or any(after.values()):
        env.error('counters %s before and %s after the clearing writes'
                  % (list(before.values()), list(after.values())))

    # a clear before a trigger's strobe keeps it, one 25 cycles after drops it
    outcomes = []
    for offset, kept in ((-1, 1), (25, 0)):
        index = env.strobe_index + 2
        trig.add(index)
        await write_in(env, pm.CNT_TRIG, 0, strobe_cycle(env, index) + offset)
        await env.cycles(pm.SETTLE_CYCLES)
        count = await env.read(pm.CNT_TRIG, check=False)
        outcomes.append((offset, count))
        if count != kept:
            env.error('CNT_TRIG %s after a clear %d cycles from a trigger strobe, expected %d'
                      % (count, offset, kept))
        await env.write(pm.CNT_TRIG, 0)

    # ERR write of 1 against a new strobe error: every trial must raise irq,
    # and the write's clear edge lands on the set edge in one of them
    await env.write(pm.IRQ_EN, pm.ERR_STROBE)
    trials = []
    index = env.strobe_index + 2
    early = strobe_cycle(env, index) + 4
    env.extra[early] = ([], 0, 0, 0)
    await env.until(early + 30)
    rise = next((cycle for cycle in range(early, early + 30) if irq.get(cycle)), None)
    if rise is None:
        env.error('irq did not rise within 30 cycles of an early strobe')
        rise = early + 5
    delay = rise - early
    for shift in range(-3, 4):
        await env.write(pm.ERR, pm.ERR_STROBE)
        await env.cycles(4)
        if irq.get(env.cycle - 1):
            env.error('ERR.STROBE_ERR did not clear before a trial')
        index = env.strobe_index + 2
        early = strobe_cycle(env, index) + 4
        env.extra[early] = ([], 0, 0, 0)
        item = await write_in(env, pm.ERR, pm.ERR_STROBE, early + delay + shift)
        await env.cycles(20)
        span = range(early, env.cycle)
        rise = next((cycle for cycle in span if irq.get(cycle)), None)
        fall = next((cycle for cycle in span if rise and cycle > rise and not irq.get(cycle)),
                    None)
        trials.append((item['cycle'] - (rise if rise else early + delay), rise is not None,
                       fall - item['cycle'] if fall else None))
    lost = [trial for trial in trials if not trial[1]]
    lags = {trial[2] for trial in trials if trial[2] is not None}
    kept = [trial for trial in trials if trial[1] and trial[2] is None]
    env.log.info('W1C against a set: irq rises %d cycles after the early strobe; trials '
                 '(write cycle - set cycle, irq rose, cycles from write to irq low) %s'
                 % (delay, trials))
    if lost:
        env.error('a write of 1 in the cycle of a new STROBE_ERR cleared it: %s' % lost)
    if len(lags) != 1:
        env.error('the clear of a write of 1 lands %s cycles after it, expected one value'
                  % sorted(lags))
    else:
        lag = lags.pop()
        meets = [trial for trial in kept if trial[0] + lag == 0]
        if not meets:
            env.error('no trial put the clear on the set cycle (lag %d)' % lag)
    await env.drain()
    env.log.info('irq level one cycle after each IRQ_EN write %s; W1C steps %s; counter clear '
                 'against a trigger %s' % (levels, steps, outcomes))
    env.assert_clean()
