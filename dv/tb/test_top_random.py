# =============================================================================
# test_top_random.py
# Random traffic at L = 80 and L = 200
# =============================================================================

import cocotb

from vmt_env import bring_up, crossings_param


def busy_plan(n):
    return {'muons': (0, 4), 'noise': 0.02}


async def random_traffic(dut, seed, latency, crossings):
    # TIMEOUT and BUSY are possible here because engine timing is not modelled,
    # so rejected words only need zero pT, decision 0 and the exact cycle
    env = await bring_up(dut, seed, bank={'latency': latency}, traffic_plan=busy_plan,
                         round_trip=16 if latency < 100 else 24, spread=12, backpressure=0.2,
                         reply_gap=0.1, loose=True)
    start = env.stats['words']
    await env.cycles(10 * crossings)
    words = env.stats['words'] - start
    env.log.info('words %d timeout %d busy %d' % (words, env.stats['timeout'], env.stats['busy']))
    assert words >= crossings - latency // 10 - 2
    assert env.stats['candidates'] > crossings
    assert env.stats['decisions'] > 0
    env.assert_clean()


@cocotb.test()
async def test_random_l80(dut):
    await random_traffic(dut, 801, 80, crossings_param(600))


@cocotb.test()
async def test_random_l200(dut):
    await random_traffic(dut, 2001, 200, crossings_param(600))
