# =============================================================================
# test_cal_algo.py
# Hand-worked checks of the calorimeter datapath
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cal_algo as algo  # noqa: E402
from cal_algo import SYNC, SATURATED, EG_LOST, JET_LOST, SUM_OVF, INJECTED, RESYNC  # noqa: E402


def grid(towers):
    values = algo.empty_grid()
    for (i, j), tower in towers.items():
        values[i][j] = tower
    return values


def config(**changes):
    cfg = dict(algo.DEFAULT_CFG)
    cfg['cos'] = [0] * 16
    cfg['sin'] = [0] * 16
    cfg.update(changes)
    return cfg


def eg_positions(results):
    return [(cand['et'], cand['i'] - 4, cand['j'] - 4) for cand in results['eg']]


def jet_positions(results):
    return [(cand['et'], cand['a'] - 2, cand['b'] - 2) for cand in results['jets']]


def plus_jet(towers, a, b, centre, arm):
    # one tower per block, so the jet sum peaks at its centre block
    towers[(2 * a, 2 * b)] = (centre, 0)
    for da, db in ((-1, 0), (1, 0), (0, -1), (0, 1)):
        towers[(2 * (a + da), 2 * (b + db))] = (arm, 0)


# =============================================================================
# Lanes and grid
# =============================================================================

def test_lane_word_layout():
    patch = [(0, 0)] * 16
    patch[6] = (0x12, 0x34)
    word = algo.lane_word(patch, 1, 0)
    assert (word >> 96) & 0xFFFF == 0x3412
    assert word >> 256 == 1
    assert algo.lane_word([(0, 0)] * 16, 0, 1) == 1 << 257
    assert algo.lane_towers(word)[6] == (0x12, 0x34)


def test_lane_of_tower():
    # tower (9, 14) sits in lane 6 * 2 + 3 at patch position 4 * 1 + 2
    towers = grid({(9, 14): (7, 9)})
    lanes = algo.lanes_from_grid(towers)
    assert lanes[15][6] == (7, 9)
    assert sum(1 for lane in lanes for tower in lane if tower != (0, 0)) == 1
    words = [algo.lane_word(lane, 0, 0) for lane in lanes]
    assert algo.grid_from_lanes(words, (1 << 36) - 1, 0) == towers


def test_lane_enable_and_tower_mask():
    towers = grid({(9, 14): (7, 9), (0, 0): (5, 5), (23, 23): (4, 4)})
    words = [algo.lane_word(lane, 1, 1) for lane in algo.lanes_from_grid(towers)]
    everything = (1 << 36) - 1
    assert algo.grid_from_lanes(words, everything & ~(1 << 15), 0)[9][14] == (0, 0)
    assert algo.grid_from_lanes(words, everything & ~(1 << 15), 0)[0][0] == (5, 5)

    # tower 24 * 9 + 14 = 230 is bit 6 of mask word 7
    mask_words = [0] * 18
    mask_words[7] = 1 << 6
    masked = algo.grid_from_lanes(words, everything, mask_words)
    assert masked[9][14] == (0, 0) and masked[0][0] == (5, 5)
    assert algo.grid_from_lanes(words, everything, 1 << 230) == masked
    assert algo.grid_from_lanes(words, everything, 1 << 575)[23][23] == (0, 0)
    assert algo.grid_from_lanes([None] * 36, everything, 0) == algo.empty_grid()


def test_lane_off_covers_core_lanes_only():
    everything = (1 << 36) - 1
    assert not algo.core_lane_off(everything)
    assert not algo.core_lane_off(everything & ~1)
    assert algo.core_lane_off(everything & ~(1 << 7))
    assert algo.core_lane_off(everything & ~(1 << 28))
    assert not algo.core_lane_off(everything & ~(1 << 29))


# =============================================================================
# e/gamma finder
# =============================================================================

def test_single_tower_cluster():
    # the four anchors holding the tower tie, and the first in raster order wins
    results = algo.process(grid({(10, 10): (20, 0)}), config())
    assert results['eg_count'] == 1
    cand = results['eg'][0]
    assert (cand['et'], cand['i'], cand['j'], cand['iso']) == (20, 9, 9, 1)
    assert algo.eg_slot(cand) == 20 | 5 << 10 | 5 << 14 | 1 << 18 | 1 << 31


def test_eg_tie_with_later_neighbour():
    towers = {(9, 10): (5, 0), (9, 11): (10, 0), (10, 11): (10, 0), (10, 12): (5, 0)}
    results = algo.process(grid(towers), config())
    assert eg_positions(results) == [(25, 5, 6)]


def test_eg_tie_below_left_is_later():
    # anchor (10, 10) follows (9, 11) in raster order although its column is lower
    towers = {(10, 11): (10, 0), (9, 12): (10, 0), (11, 10): (10, 0)}
    results = algo.process(grid(towers), config())
    assert eg_positions(results) == [(20, 5, 7)]


def test_eg_seed_boundary():
    towers = grid({(10, 10): (20, 0)})
    assert algo.process(towers, config(eg_seed=20))['eg_count'] == 1
    assert algo.process(towers, config(eg_seed=21))['eg_count'] == 0


def test_eg_hoe_boundary():
    # 16 * Hc <= EG_HOE * C, with C = 32 and EG_HOE = 4
    assert algo.process(grid({(10, 10): (32, 8)}), config())['eg_count'] == 1
    assert algo.process(grid({(10, 10): (32, 9)}), config())['eg_count'] == 0
    assert algo.process(grid({(10, 10): (32, 9)}), config(eg_hoe=5))['eg_count'] == 1
    assert algo.process(grid({(10, 10): (32, 0)}), config(eg_hoe=0))['eg_count'] == 1


def test_eg_isolation_boundary():
    # the 4 by 4 square of anchor (9, 9) spans rows and columns 8 to 11
    cfg = config(eg_seed=20)
    results = algo.process(grid({(10, 10): (40, 0), (8, 8): (8, 0)}), cfg)
    assert [(c['i'], c['j'], c['iso']) for c in results['eg']] == [(9, 9, 1)]
    results = algo.process(grid({(10, 10): (40, 0), (8, 8): (9, 0)}), cfg)
    assert [(c['i'], c['j'], c['iso']) for c in results['eg']] == [(9, 9, 0)]
    results = algo.process(grid({(10, 10): (40, 0), (8, 8): (9, 0)}), config(eg_seed=20,
                                                                            eg_iso=9))
    assert results['eg'][0]['iso'] == 1

    # a tower in row 7 is outside the square
    results = algo.process(grid({(10, 10): (40, 0), (7, 8): (15, 0)}), cfg)
    assert [(c['i'], c['j'], c['iso']) for c in results['eg']] == [(9, 9, 1)]


def test_eg_edge_anchor_uses_halo_neighbours():
    # a tower in core row 4 ties with halo anchor (3, 9), which comes first
    assert algo.process(grid({(4, 10): (20, 0)}), config())['eg_count'] == 0
    results = algo.process(grid({(5, 10): (20, 0)}), config())
    assert eg_positions(results) == [(20, 0, 5)]

    # a larger halo anchor (3, 9) among the neighbours hides it, one further away does not
    results = algo.process(grid({(5, 10): (20, 0), (3, 10): (30, 0)}), config())
    assert results['eg_count'] == 0
    results = algo.process(grid({(5, 10): (20, 0), (3, 13): (30, 0)}), config())
    assert eg_positions(results) == [(20, 0, 5)]


def test_eg_sort_ties_by_raster():
    towers = {(6, 16): (30, 0), (12, 6): (30, 0), (16, 12): (40, 0)}
    results = algo.process(grid(towers), config())
    assert eg_positions(results) == [(40, 11, 7), (30, 1, 11), (30, 7, 1)]


def test_eg_lost_above_four():
    towers = {(6, 6): (20, 0), (6, 12): (21, 0), (12, 6): (22, 0), (12, 12): (23, 0),
              (17, 17): (24, 0)}
    results = algo.process(grid(towers), config(jet_seed=2047))
    assert results['eg_count'] == 5
    assert results['flags'] == 1 << EG_LOST
    assert [c['et'] for c in results['eg']] == [24, 23, 22, 21]
    del towers[(17, 17)]
    assert algo.process(grid(towers), config(jet_seed=2047))['flags'] == 0


# =============================================================================
# Saturation cases of CR-4
# =============================================================================

def test_cr4_saturated_tower_beside_400_gev_cluster():
    cluster = {(10, 10): (200, 0), (10, 11): (200, 0), (11, 10): (200, 0), (11, 11): (200, 0)}

    # touching: the saturated cluster is the local maximum and hides the 800 one
    results = algo.process(grid({**cluster, (10, 12): (255, 0)}), config())
    assert eg_positions(results) == [(1023, 5, 7)]
    assert results['eg'][0]['iso'] == 0
    assert results['flags'] & 1 << SATURATED

    # apart: both are reported, the saturated one first
    results = algo.process(grid({**cluster, (10, 15): (255, 0)}), config())
    assert eg_positions(results) == [(1023, 5, 10), (800, 6, 6)]


def test_cr4_400_gev_electron_with_hcal():
    # the clipped sum would fail H/E (16 * 80 > 4 * 254), a saturated cluster skips it
    assert algo.process(grid({(10, 10): (254, 80)}), config())['eg_count'] == 0
    results = algo.process(grid({(10, 10): (255, 80)}), config())
    assert eg_positions(results) == [(1023, 5, 5)]
    assert algo.eg_slot(results['eg'][0]) & 0x3FF == 1023


def test_cr4_hcal_saturation_under_small_cluster():
    results = algo.process(grid({(10, 10): (10, 255)}), config())
    assert results['eg_count'] == 0
    assert jet_positions(results) == [(32767, 3, 3)]
    assert results['flags'] & 1 << SATURATED
    results = algo.process(grid({(10, 10): (10, 255)}), config(eg_hoe=31))
    assert results['eg_count'] == 0


def test_cr4_saturated_jet_beside_larger_jet():
    towers = {}
    plus_jet(towers, 5, 5, 0, 100)
    for i in (10, 11):
        for j in (10, 11):
            towers[(i, j)] = (200, 200)
    alone = algo.process(grid(towers), config())
    assert jet_positions(alone) == [(2000, 3, 3)]

    # next block: the saturated block wins the local maximum
    results = algo.process(grid({**towers, (10, 12): (255, 0)}), config())
    assert jet_positions(results) == [(32767, 3, 4)]
    assert algo.jet_slot(results['jets'][0]) == 32767 | 3 << 15 | 4 << 18 | 1 << 31

    # two blocks apart: the jets share towers and both are reported
    results = algo.process(grid({**towers, (10, 14): (255, 0)}), config())
    assert jet_positions(results) == [(32767, 3, 5), (2000, 3, 3)]


# =============================================================================
# Jet finder
# =============================================================================

def test_single_block_deposit_seeds_its_block():
    # each tower of block (5, 5) gives the same jet
    for position in ((10, 10), (10, 11), (11, 10), (11, 11)):
        results = algo.process(grid({position: (30, 30)}), config())
        assert jet_positions(results) == [(60, 3, 3)], position
        assert results['ht'] == 60
        assert algo.jet_slot(results['jets'][0]) == 60 | 3 << 15 | 3 << 18 | 1 << 31


def test_single_block_on_core_edges():
    # blocks 2 and 9 are the first and last central blocks of the core
    cases = {(4, 4): (2, 2), (4, 19): (2, 9), (19, 4): (9, 2), (19, 19): (9, 9),
             (5, 12): (2, 6), (18, 13): (9, 6), (12, 5): (6, 2), (13, 18): (6, 9)}
    for (i, j), (a, b) in cases.items():
        results = algo.process(grid({(i, j): (12, 0)}), config(eg_seed=1000))
        assert jet_positions(results) == [(12, a - 2, b - 2)], (i, j)

    # a block of halo rows or columns 1 and 10 seeds nothing
    for position in ((3, 12), (20, 12), (12, 3), (12, 20), (2, 2), (21, 21)):
        assert algo.process(grid({position: (40, 0)}), config())['jet_count'] == 0, position


def test_jet_seed_compares_block():
    # the central block holds 10 and its eight neighbours 9 each, so J is 82
    towers = {(10, 10): (10, 0)}
    for da in (-1, 0, 1):
        for db in (-1, 0, 1):
            if da or db:
                towers[(10 + 2 * da, 10 + 2 * db)] = (9, 0)
    cfg = config(eg_seed=1000)
    assert jet_positions(algo.process(grid(towers), dict(cfg, jet_seed=10))) == [(82, 3, 3)]
    assert algo.process(grid(towers), dict(cfg, jet_seed=11))['jet_count'] == 0

    # a smaller central block loses to its larger arms, and the first arm wins the tie
    towers = {}
    plus_jet(towers, 5, 5, 10, 20)
    assert jet_positions(algo.process(grid(towers), config())) == [(70, 2, 3)]


def test_jet_ties_go_to_raster_order():
    cfg = config(eg_seed=1000)
    for second in ((10, 12), (12, 12), (12, 10), (12, 8)):
        results = algo.process(grid({(10, 10): (25, 0), second: (25, 0)}), cfg)
        assert jet_positions(results) == [(50, 3, 3)], second

    # block (6, 5) follows (5, 6) in raster order although its column is lower
    results = algo.process(grid({(10, 12): (25, 0), (12, 10): (25, 0)}), cfg)
    assert jet_positions(results) == [(50, 3, 4)]


def test_jets_two_blocks_apart_share_towers():
    cfg = config(eg_seed=1000)
    results = algo.process(grid({(10, 10): (40, 0), (10, 14): (30, 0), (10, 12): (5, 0)}), cfg)
    assert jet_positions(results) == [(45, 3, 3), (35, 3, 5)]
    results = algo.process(grid({(10, 10): (40, 0), (14, 14): (30, 5), (12, 12): (6, 0)}), cfg)
    assert jet_positions(results) == [(46, 3, 3), (41, 5, 5)]


def test_saturated_block_beats_largest_unsaturated_block():
    # four towers of 508 give 2032, below the 2047 of a saturated block
    towers = {(i, j): (254, 254) for i in (10, 11) for j in (10, 11)}
    results = algo.process(grid({**towers, (10, 12): (0, 255)}), config(eg_seed=1000))
    assert jet_positions(results) == [(32767, 3, 4)]
    results = algo.process(grid({**towers, (10, 14): (0, 255)}), config(eg_seed=1000))
    assert jet_positions(results) == [(32767, 3, 5), (2032, 3, 3)]

    # two saturated blocks tie, and the later one is outside the jet of the earlier
    results = algo.process(grid({(10, 10): (0, 255), (12, 12): (255, 0)}), config())
    assert jet_positions(results) == [(32767, 3, 3)]


def test_halo_block_as_largest_neighbour():
    # halo block (10, 10) beside core block (9, 9)
    cfg = config(eg_seed=1000)
    assert algo.process(grid({(18, 18): (50, 0), (20, 20): (60, 0)}), cfg)['jet_count'] == 0
    results = algo.process(grid({(18, 18): (60, 0), (20, 20): (60, 0)}), cfg)
    assert jet_positions(results) == [(120, 7, 7)]
    results = algo.process(grid({(18, 18): (60, 0), (20, 20): (59, 0)}), cfg)
    assert jet_positions(results) == [(119, 7, 7)]

    # halo block (1, 4) comes before core block (2, 4), so a tie hides the core block
    assert algo.process(grid({(4, 8): (50, 0), (3, 8): (50, 0)}), cfg)['jet_count'] == 0
    results = algo.process(grid({(4, 8): (51, 0), (3, 8): (50, 0)}), cfg)
    assert jet_positions(results) == [(101, 0, 2)]


def test_jet_lost_sort_and_ht():
    towers = {}
    for (a, b), centre in (((2, 2), 40), ((2, 6), 42), ((6, 2), 41), ((6, 6), 42),
                           ((9, 9), 44)):
        plus_jet(towers, a, b, centre, 10)
    cfg = config(eg_seed=1000)
    results = algo.process(grid(towers), cfg)
    assert results['jet_count'] == 5
    assert jet_positions(results) == [(84, 7, 7), (82, 0, 4), (82, 4, 4), (81, 4, 0)]
    assert results['flags'] == 1 << JET_LOST
    assert results['ht'] == 80 + 82 + 81 + 82 + 84
    assert algo.process(grid(towers), dict(cfg, ht_thr=82))['ht'] == 82 + 82 + 84
    assert algo.process(grid(towers), dict(cfg, ht_thr=85))['ht'] == 0


def test_halo_saturation_only_inside_reported_objects():
    # saturated halo towers outside every reported object set nothing
    for position in ((0, 0), (22, 22), (2, 12)):
        results = algo.process(grid({position: (255, 0)}), config())
        assert results['flags'] == 0, position

    # saturated halo block (10, 10) hides core block (9, 9) and is no jet itself
    results = algo.process(grid({(21, 21): (255, 0), (18, 18): (50, 0)}), config())
    assert results['jet_count'] == 0
    assert results['flags'] == 0

    # halo tower (20, 20) also belongs to the cluster of anchor (19, 19)
    towers = {(19, 19): (100, 0), (20, 20): (100, 255)}
    results = algo.process(grid(towers), config(eg_hoe=31))
    assert eg_positions(results) == [(200, 15, 15)]
    assert results['flags'] & 1 << SATURATED
    assert algo.process(grid(towers), config())['eg_count'] == 0


# =============================================================================
# Sums
# =============================================================================

def test_et_saturation_boundary():
    towers = {}
    core = [(i, j) for i in range(4, 20) for j in range(4, 20)]
    for position in core[:129]:
        towers[position] = (254, 254)
    towers[core[129]] = (3, 0)
    cfg = config(eg_seed=1000, jet_seed=2047, ht_thr=32767)
    results = algo.process(grid(towers), cfg)
    assert (results['et'], results['flags'] & 1 << SUM_OVF) == (65535, 0)
    towers[core[129]] = (4, 0)
    results = algo.process(grid(towers), cfg)
    assert results['et'] == 65535
    assert results['flags'] & 1 << SUM_OVF


def test_ht_saturation():
    sat = {(6, 6): (255, 0), (6, 16): (255, 0)}
    results = algo.process(grid(sat), config())
    assert results['ht'] == 2 * 32767 and not results['flags'] & 1 << SUM_OVF
    results = algo.process(grid({**sat, (16, 6): (255, 0)}), config())
    assert results['jet_count'] == 3
    assert results['ht'] == 65535 and results['flags'] & 1 << SUM_OVF


def test_missing_energy_rounds_down():
    towers = grid({(4, 4): (3, 0)})
    cos = [0] * 16
    sin = [0] * 16
    cos[0] = -171
    sin[0] = 171
    results = algo.process(towers, config(cos=cos, sin=sin))
    assert (results['ex'], results['ey']) == (-2, 1)

    # -1 / 512 rounds to -1, -512 / 512 is exactly -1
    cos[0] = -1
    sin[0] = -512
    results = algo.process(grid({(7, 4): (1, 0)}), config(cos=cos, sin=sin))
    assert (results['ex'], results['ey']) == (-1, -1)

    # one column only: column 19 takes coefficient 15
    cos = [0] * 15 + [512]
    results = algo.process(grid({(10, 19): (100, 20), (10, 20): (50, 0)}), config(cos=cos))
    assert results['ex'] == 120
    beats = algo.pack_frame(3, 0, 0, results)
    assert (beats[1] >> 32) & 0xFFFF == 120


def test_missing_energy_saturation():
    towers = {(i, j): (254, 254) for i in range(4, 20) for j in range(4, 20)}
    cfg = config(cos=[1023] * 16, sin=[-1024] * 16, eg_seed=1000, jet_seed=2047,
                 ht_thr=32767)
    results = algo.process(grid(towers), cfg)
    assert (results['ex'], results['ey']) == (32767, -32768)
    assert results['flags'] & 1 << SUM_OVF
    assert not results['flags'] & 1 << SATURATED
    beats = algo.pack_frame(0, 0, 0, results)
    assert beats[1] >> 32 == 0x8000 << 16 | 0x7FFF


# =============================================================================
# Frame packing
# =============================================================================

def test_frame_packing():
    results = {
        'eg': [{'et': 1023, 'i': 9, 'j': 11, 'iso': 0}, {'et': 800, 'i': 10, 'j': 10, 'iso': 1}],
        'jets': [{'et': 2000, 'a': 5, 'b': 5}],
        'eg_count': 2, 'jet_count': 1, 'et': 0x1234, 'ht': 0x2345, 'ex': -2, 'ey': 300,
        'flags': 1 << SATURATED,
    }
    beats = algo.pack_frame(0x55, 1, 1 << RESYNC | 1 << INJECTED, results)
    assert beats[0] == 0x55 | 1 << 7 | 0xA2 << 8 | 2 << 16 | 1 << 24
    assert beats[1] == 0x1234 | 0x2345 << 16 | 0xFFFE << 32 | 300 << 48
    eg0 = 1023 | 5 << 10 | 7 << 14 | 1 << 31
    eg1 = 800 | 6 << 10 | 6 << 14 | 1 << 18 | 1 << 31
    assert beats[2] == eg0 | eg1 << 32
    assert beats[3] == 0
    assert beats[4] == 2000 | 3 << 15 | 3 << 18 | 1 << 31
    assert beats[5] == 0
    fields = algo.unpack_frame(beats)
    assert (fields['id'], fields['bank'], fields['ex'], fields['ey']) == (0x55, 1, -2, 300)


def test_sync_frame_is_zeroed():
    beats = algo.sync_frame(127, 0, 1 << RESYNC | 1 << SATURATED | 1 << algo.LANE_OFF)
    assert beats == [127 | (1 << SYNC | 1 << RESYNC | 1 << algo.LANE_OFF) << 8, 0, 0, 0, 0, 0]


def test_process_and_pack_single_cluster():
    towers = grid({(10, 10): (20, 0), (4, 4): (0, 3)})
    results = algo.process(towers, config())
    beats = algo.pack_frame(9, 0, 0, results)
    assert beats[0] == 9 | 1 << 16 | 1 << 24
    assert beats[1] == 23
    assert beats[2] == 20 | 5 << 10 | 5 << 14 | 1 << 18 | 1 << 31
    assert beats[4] == 20 | 3 << 15 | 3 << 18 | 1 << 31
