# =============================================================================
# test_cal_depth.py
# Pipeline depth from the aligned pop to the frame queue
# =============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cal_env import CROSSING, bring_up, crossings_param, value_of
from cal_towers import random_plan

DEPTH_LIMIT = 40


# The pop and the queue write are internal, so this test reads them by their
# hierarchical names: the alignment unit's broadcast at the top and the frame
# builder's queue write strobe.
async def watch_depth(dut, pops, depths, errors):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle = value_of(dut.stamp_q)
        if value_of(dut.align_all_xing_valid):
            pops.append(cycle)
        if value_of(dut.u_frame.write_q):
            if not pops:
                errors.append('queue write without a pop')
                continue
            depths.append((cycle - pops.pop(0)) % 1024)


@cocotb.test()
async def test_depth(dut):
    crossings = crossings_param(500)
    pops, depths, errors = [], [], []
    cocotb.start_soon(watch_depth(dut, pops, depths, errors))
    env = await bring_up(dut, 1701, latency=64, plan=random_plan(full=0.05, empty=0.05))
    await env.cycles(CROSSING * crossings)
    assert not errors, errors[0]
    assert len(depths) >= crossings - 1, '%d queue writes for %d crossings' % (len(depths), crossings)
    env.log.info('depth: %d crossings, D from %d to %d cycles' % (len(depths), min(depths),
                                                                   max(depths)))
    assert min(depths) == max(depths), 'D varies from %d to %d' % (min(depths), max(depths))
    assert max(depths) <= DEPTH_LIMIT, 'D = %d above %d' % (max(depths), DEPTH_LIMIT)
    env.assert_clean()
