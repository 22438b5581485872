# =============================================================================
# test_cal_jets.py
# Jet seeding on tower blocks at the top level
# =============================================================================

import cocotb

from cal_env import CROSSING, SATURATED, bring_up, decode_frame, frame_text
from cal_towers import BUSY_KNOBS, jet, jet_lattice, jet_tie, noise, put, saturate

JET_CONFIG = {'JET_SEED': 10, 'HT_THR': 60, 'EG_SEED': 8, 'EG_HOE': 4}
HT_THR     = 60
SUM_MAX    = 65535
EVERY      = 2
ROUNDS     = 2
LATENCY    = 100


# =============================================================================
# Directed cases
# =============================================================================

def case(name, towers, jets, saturated=False):
    """Towers as {(i, j): (E, H)} and the jets as (et, eta, phi) in slot order."""
    return {'name': name, 'towers': towers, 'jets': jets, 'saturated': saturated}


def block_towers(a, b):
    return [(2 * a, 2 * b), (2 * a, 2 * b + 1), (2 * a + 1, 2 * b), (2 * a + 1, 2 * b + 1)]


def single_block_cases():
    # middle of the core, the four core edges and two corners
    blocks = {'middle': (5, 5), 'top edge': (2, 5), 'bottom edge': (9, 6),
              'left edge': (6, 2), 'right edge': (4, 9), 'top left': (2, 2),
              'bottom right': (9, 9)}
    cases = []
    for where, (a, b) in blocks.items():
        for index, (i, j) in enumerate(block_towers(a, b)):
            energy_e, energy_h = 20 + 3 * index, 7 + index
            cases.append(case('%s block (%d, %d) tower (%d, %d)' % (where, a, b, i, j),
                              {(i, j): (energy_e, energy_h)},
                              [(energy_e + energy_h, a - 2, b - 2)]))
    return cases


def tie_cases():
    # equal blocks of 40, the earlier in raster order takes both
    return [
        case('side by side', {(10, 11): (20, 20), (10, 12): (20, 20)}, [(80, 3, 3)]),
        case('one above the other', {(11, 10): (20, 20), (12, 10): (20, 20)}, [(80, 3, 3)]),
        case('diagonal', {(11, 11): (20, 20), (12, 12): (20, 20)}, [(80, 3, 3)]),
        case('diagonal below left', {(11, 12): (20, 20), (12, 11): (20, 20)}, [(80, 3, 4)]),
        case('side by side on the top edge', {(4, 16): (30, 0), (5, 18): (30, 0)},
             [(60, 0, 6)]),
        case('above on the bottom edge', {(17, 7): (0, 45), (19, 6): (0, 45)}, [(90, 6, 1)]),
    ]


def shared_tower_cases():
    # central blocks two apart, their 6 by 6 squares overlap by 2 by 6 towers
    return [
        case('two apart in a row', {(10, 10): (60, 0), (10, 14): (50, 0), (11, 13): (5, 3)},
             [(68, 3, 3), (58, 3, 5)]),
        case('two apart in a column', {(8, 8): (45, 0), (12, 9): (40, 5), (11, 9): (9, 0)},
             [(54, 2, 2), (54, 4, 2)]),
        case('two apart diagonally', {(6, 6): (70, 0), (10, 10): (30, 0), (9, 9): (5, 0)},
             [(75, 1, 1), (35, 3, 3)]),
        case('saturated block between two', {(8, 14): (40, 0), (8, 18): (90, 0),
                                             (9, 16): (3, 255)},
             [(32767, 2, 6)], saturated=True),
    ]


def saturation_and_halo_cases():
    large = {(i, j): (200, 200) for i in (10, 11) for j in (10, 11)}
    largest = {(i, j): (254, 254) for i in (12, 13) for j in (12, 13)}
    return [
        # saturated block beside a larger unsaturated one
        case('saturated block after a block of 1600', {**large, (10, 12): (255, 0)},
             [(32767, 3, 4)], saturated=True),
        case('saturated block before a block of 1600', {**large, (9, 9): (0, 255)},
             [(32767, 2, 2)], saturated=True),
        case('saturated block beside a block of 2032', {**largest, (14, 15): (255, 255)},
             [(32767, 5, 5)], saturated=True),
        case('saturated block two apart from a block of 1600', {**large, (11, 14): (255, 0)},
             [(32767, 3, 5), (1600, 3, 3)], saturated=True),

        # largest neighbour in the halo
        case('halo block below right is larger', {(18, 18): (50, 0), (20, 20): (60, 0)}, []),
        case('halo block below right ties', {(18, 18): (50, 0), (21, 21): (25, 25)},
             [(100, 7, 7)]),
        case('halo block above ties', {(4, 10): (30, 0), (3, 10): (30, 0)}, []),
        case('halo block above is smaller', {(4, 10): (31, 0), (3, 11): (30, 0)},
             [(61, 0, 3)]),
        case('halo block left is larger', {(12, 4): (50, 0), (13, 2): (0, 70)}, []),
        case('halo block right is saturated', {(14, 19): (200, 0), (15, 20): (0, 255)}, []),
    ]


def expected_ht(jets):
    return min(SUM_MAX, sum(et for et, _, _ in jets if et >= HT_THR))


def fill_of(towers):
    def fill(grid, rng):
        for (i, j), (energy_e, energy_h) in towers.items():
            put(grid, i, j, energy_e, energy_h)
    return fill


def check_case(env, item, fields):
    """Jet slots, count, HT and SATURATED against the datasheet rule."""
    problems = []
    seen = [(slot['et'], slot['eta'], slot['phi']) for slot in fields['jets'] if slot['valid']]
    if seen != item['jets']:
        problems.append('jets %s, expected %s' % (seen, item['jets']))
    if fields['jet_cnt'] != len(item['jets']):
        problems.append('jet_cnt %d, expected %d' % (fields['jet_cnt'], len(item['jets'])))
    empty = fields['jets'][len(item['jets']):]
    if any(slot['valid'] or slot['et'] or slot['eta'] or slot['phi'] for slot in empty):
        problems.append('empty jet slots not zero')
    if fields['ht'] != expected_ht(item['jets']):
        problems.append('ht %d, expected %d' % (fields['ht'], expected_ht(item['jets'])))
    if bool((fields['flags'] >> SATURATED) & 1) != item['saturated']:
        problems.append('SATURATED %d, expected %d'
                        % ((fields['flags'] >> SATURATED) & 1, item['saturated']))
    for text in problems:
        env.error('%s (id %d): %s' % (item['name'], fields['id'], text))
    return not problems


async def run_cases(dut, seed, cases):
    """Every EVERY-th crossing carries the next case, and the others are empty."""
    def plan(serial):
        if serial % EVERY:
            return {'empty': True}
        return {'custom': fill_of(cases[(serial // EVERY) % len(cases)]['towers'])}

    env = await bring_up(dut, seed, latency=LATENCY, plan=plan, config=JET_CONFIG)
    await env.cycles(CROSSING * (EVERY * len(cases) * ROUNDS + 4) + LATENCY)

    seen = [0] * len(cases)
    failed = set()
    for frame in env.frames:
        serial = env.frame_serial(frame)
        if serial is None or serial % EVERY:
            continue
        index = (serial // EVERY) % len(cases)
        fields = decode_frame(frame['beats'])
        if seen[index] == 0:
            env.log.info('%s: %s, jets 0x%016x 0x%016x'
                         % (cases[index]['name'], frame_text(frame['beats']),
                            frame['beats'][4], frame['beats'][5]))
        seen[index] += 1
        if not check_case(env, cases[index], fields):
            failed.add(cases[index]['name'])
    env.log.info('cases seen %s, %d failing the datasheet rule: %s'
                 % (seen, len(failed), ', '.join(sorted(failed)) or 'none'))
    missing = [cases[index]['name'] for index, count in enumerate(seen) if not count]
    assert not missing, 'cases without a frame: %s' % missing
    env.assert_clean()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_jet_single_block(dut):
    await run_cases(dut, 4101, single_block_cases())


@cocotb.test()
async def test_jet_ties(dut):
    await run_cases(dut, 4102, tie_cases())


@cocotb.test()
async def test_jet_shared_towers(dut):
    await run_cases(dut, 4103, shared_tower_cases())


@cocotb.test()
async def test_jet_saturation_and_halo(dut):
    await run_cases(dut, 4104, saturation_and_halo_cases())


# =============================================================================
# Random blocks
# =============================================================================

def jet_crossing(grid, rng):
    for _ in range(rng.randint(0, 4)):
        jet(grid, rng, rng.randint(1, 22), rng.randint(1, 22), width=rng.choice((0, 1, 2)),
            energy=rng.randint(5, 600))
    for _ in range(rng.randint(0, 2)):
        jet_tie(grid, rng, rng.randint(1, 7), rng.randint(1, 7))
    if rng.random() < 0.3:
        jet_lattice(grid, rng)
    if rng.random() < 0.3:
        saturate(grid, rng, rng.randrange(24), rng.randrange(24))
    noise(grid, rng, BUSY_KNOBS['noise'])


@cocotb.test()
async def test_jet_random_blocks(dut):
    crossings = 400
    env = await bring_up(dut, 4105, latency=LATENCY, plan=lambda n: {'custom': jet_crossing})
    start = env.stats['frames']
    await env.cycles(CROSSING * crossings)
    frames = env.stats['frames'] - start
    jets = sum(decode_frame(frame['beats'])['jet_cnt'] for frame in env.frames)
    env.log.info('random blocks: %d frames, %d jet candidates, %d differing'
                 % (frames, jets, env.stats['bad_frames']))
    assert frames >= crossings - 1
    assert jets > frames
    env.assert_clean()
