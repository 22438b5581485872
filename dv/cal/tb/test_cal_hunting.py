# =============================================================================
# test_cal_hunting.py
# Commits that meet markers while hunting
# =============================================================================

import random

import cocotb

from cal_env import MAX_SKEW, RESYNC, Env, Regs, decode_frame, random_config
from cal_towers import NUM_LANES

MARKER_SERIAL = 60
LEAD_PHASE    = 2
ID_PERIOD     = 128


@cocotb.test()
async def test_commit_meets_marker(dut):
    """A marker taken in the cycle a commit applies is judged by the old bank."""
    seed = 9401
    rng = random.Random(seed)
    new_id = 2 * rng.randrange(ID_PERIOD // 2) + 1
    old_id = (new_id + 2 * rng.randrange(1, ID_PERIOD // 2) + 1) % ID_PERIOD

    # one lane leads every other by at least three cycles, with no jitter
    lead = rng.randrange(NUM_LANES)
    phases = [rng.randint(LEAD_PHASE + 3, MAX_SKEW) for _ in range(NUM_LANES)]
    phases[lead] = LEAD_PHASE
    env = Env(dut, seed, restart_id=new_id, marker_serial=MARKER_SERIAL, jitter=0, phases=phases)
    await env.start()

    # hunting under a RESTART_ID of the other parity finds no marker
    await env.commit(random_config(rng, latency=100, restart_id=old_id))
    await env.wait_commit()
    await env.enable()
    await env.write(Regs.RESTART_ID, new_id)

    # the commit applies in the cycle after its access, when the lead lane takes its marker
    taken = env.lanes.serial_time(MARKER_SERIAL) + LEAD_PHASE
    if env.cycle >= taken - 2:
        env.error('bring-up ran past cycle %d' % (taken - 2))
    await env.access_at(taken - 1, True, Regs.CTRL, Regs.CTRL_ENABLE | Regs.CTRL_COMMIT)
    env.log.info('lead lane %d takes the marker of id %d in cycle %d, old RESTART_ID %d'
                 % (lead, new_id, taken, old_id))

    # the lead lane dropped that marker, so the restart waits for the next round
    await env.wait_frames(10, limit=10 * (ID_PERIOD + 40) + 1500)
    if env.frames:
        first = env.frames[0]
        head = decode_frame(first['beats'])
        next_round = env.lanes.serial_time(MARKER_SERIAL + ID_PERIOD)
        if first['pop'] is None or first['pop'] < next_round:
            env.error('restart pop at %s, before the next marker round at %d'
                      % (first['pop'], next_round))
        if head['id'] != new_id or not (head['flags'] >> RESYNC) & 1:
            env.error('first frame id %d flags 0x%02x' % (head['id'], head['flags']))
    env.assert_clean()
