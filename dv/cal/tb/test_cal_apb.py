# =============================================================================
# test_cal_apb.py
# APB transfer timing under a cycle watchdog
# =============================================================================

import cocotb

from cal_env import PERIOD_NS, Env, Regs

# A hung slave would hold every access of the testbench forever, so each test
# stops at this many cycles and fails.
WATCHDOG_CYCLES = 4000

REGISTERS = (Regs.ID, Regs.CTRL, Regs.STATUS, Regs.ERR, Regs.IRQ_EN, Regs.FREEZE_MASK,
             Regs.LANE_ERR0, Regs.LANE_ERR1, Regs.NOT_READY0, Regs.NOT_READY1, Regs.LANE_EN0,
             Regs.LANE_EN1, Regs.MODE, Regs.LATENCY, Regs.RESTART_ID, Regs.EG_SEED,
             Regs.EG_HOE, Regs.EG_ISO, Regs.JET_SEED, Regs.HT_THR, Regs.CNT_FRAMES,
             Regs.CNT_DISCARD, Regs.MASK(0), Regs.MASK(17))

SHADOW_WRITES = ((Regs.LATENCY, 333), (Regs.RESTART_ID, 0x55), (Regs.EG_SEED, 0x2A5),
                 (Regs.JET_SEED, 0x4C3), (Regs.HT_THR, 0x6F1E), (Regs.COS(4), 0x7FF),
                 (Regs.SIN(19), 0x400))

REFUSED = ((Regs.ID, 0x1), (Regs.STATUS, 0x0), (0x014, 0x0), (0x0046, 0x0),
           (Regs.LATENCY, 63), (Regs.MODE, 0x30))


def burst(env, accesses):
    """Queues (write, address, data) accesses back to back."""
    return [env.apb.submit(write, address, data) for write, address, data in accesses]


def check_no_waits(env, items):
    for item in items:
        kind = 'write' if item['write'] else 'read'
        if item.get('cycle') is None:
            env.error('%s 0x%04x never completed' % (kind, item['addr']))
        elif item['cycle'] != item['setup'] + 1:
            env.error('%s 0x%04x: access cycle %d after setup %d'
                      % (kind, item['addr'], item['cycle'], item['setup']))


# =============================================================================
# Tests
# =============================================================================

@cocotb.test(timeout_time=WATCHDOG_CYCLES * PERIOD_NS, timeout_unit='ns')
async def test_reads_without_wait_states(dut):
    env = Env(dut, 9101)
    await env.start()

    items = burst(env, [(False, address, 0) for address in REGISTERS])
    await items[-1]['done'].wait()
    check_no_waits(env, items)

    # one setup and one access cycle per transfer, with no idle cycle between
    span = items[-1]['cycle'] - items[0]['setup'] + 1
    if span != 2 * len(items):
        env.error('%d reads took %d cycles' % (len(items), span))
    if items[0]['rdata'] != 0x56434A54:
        env.error('ID reads 0x%08x' % (items[0]['rdata'] or 0))
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_CYCLES * PERIOD_NS, timeout_unit='ns')
async def test_writes_and_read_back(dut):
    env = Env(dut, 9201)
    await env.start()

    writes = burst(env, [(True, address, value) for address, value in SHADOW_WRITES])
    reads = burst(env, [(False, address, 0) for address, _ in SHADOW_WRITES])
    await reads[-1]['done'].wait()
    check_no_waits(env, writes + reads)
    for item in writes:
        if item['slverr']:
            env.error('write 0x%04x refused' % item['addr'])
    env.assert_clean()


@cocotb.test(timeout_time=WATCHDOG_CYCLES * PERIOD_NS, timeout_unit='ns')
async def test_refused_writes(dut):
    env = Env(dut, 9301)
    await env.start()

    # read-only, unmapped, misaligned and out of range, each ending with PSLVERR
    items = burst(env, [(True, address, value) for address, value in REFUSED])
    await items[-1]['done'].wait()
    check_no_waits(env, items)
    for item in items:
        if not item['slverr']:
            env.error('write 0x%04x <- 0x%x not refused' % (item['addr'], item['data']))

    # the refused range writes left the reset values
    if await env.read(Regs.LATENCY) != 200:
        env.error('LATENCY changed by a refused write')
    if await env.read(Regs.MODE) != 0:
        env.error('MODE changed by a refused write')
    env.assert_clean()
