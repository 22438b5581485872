# =============================================================================
# test_vmt_algo.py
# Hand-worked checks of the reference model
# =============================================================================

import random

import vmt_algo as algo
import vmt_geometry as geometry

FOI_X = [16, 5, 3, 5]
FOI_Y = [1, 1, 1, 1]


def hits(m2=(), m3=(), m4=(), m5=()):
    value = 0
    for k, sectors in enumerate((m2, m3, m4, m5)):
        for s in sectors:
            value |= 1 << (224 * k + s)
    return value


def table(entries):
    values = [0] * 4096
    for index, value in entries.items():
        values[index] = value
    return values


def small_geometry(geo, m1win):
    """Sector 0 is the seed, the rest as given."""
    g = geometry.Geometry([(0, 0, 0)] * 224, [], [[0xFF] * 4 for _ in range(768)])
    for s, entry in geo.items():
        g.geo[s] = entry
    for index, window in m1win.items():
        g.m1win[index] = window
    return g


# =============================================================================
# Worked example
# =============================================================================

def test_worked_example():
    g = geometry.fixed()
    assert g.geo[70] == (1, 64, 120) and g.geo[71] == (1, 64, 124) and g.geo[86] == (1, 96, 120)
    assert g.geo_word(70) == (1 << 20) | (120 << 10) | 64
    entry = g.nbr[70]
    assert entry.sections == [15, 4, 5, 3]
    assert entry.mask_sectors() == [69, 71, 85, 86, 87, 51, 52, 53, 54]
    assert entry.m2_sectors() == [(86, True), (53, False), (52, False)]
    assert g.m1win[512 + 70] == [70, 86, 102, 0xFF]

    # identification
    crossing = hits(m2=[86], m3=[70], m4=[70], m5=[71])
    assert crossing >> (16 * 18) & 0xFFFF == 1 << 6
    assert crossing >> (16 * 46) & 0xFFFF == 1 << 7
    cands, count, overflow = algo.identify(crossing, g, 0, 12)
    assert cands == [algo.Cand(seed=70, m2=86, m4=70, m5=71, side=2)]
    assert (count, overflow) == (1, False)

    # requests
    lanes, sectors = algo.crossing_requests(g, cands, 1)
    assert lanes == [[326], [342], [358], [], [342], [326], [326], [327]]
    assert sectors[0]['m1'] == [(70, 0), (86, 1), (102, 2), None]

    # tracking
    pads = {'m1': [0x8000, 0x0060, 0, None], 'm2': 0x00010003,
            'm3': 0x0080, 'm4': 0x0080, 'm5': 0x0040}
    foi_y = [1, 1, 1, 4]
    detail = algo.track_detail(g, cands[0], pads, FOI_X, foi_y, table({1029: 77}))
    assert len(detail) == 1
    step = detail[0]
    assert (step['x3'], step['y3']) == (188, 242)
    assert step['m4'] == 7 and step['m5'] == 6
    assert step['m2'] == 0 and step['x2'] == 194
    assert step['e'] == 430
    assert step['m1'] == (1, 5) and step['x1'] == 214 and step['r1'] == 1
    assert step['index'] == 1029 and step['pt'] == 77
    assert algo.track(g, cands[0], pads, FOI_X, foi_y, table({1029: 77})) == (77, 0, 1)

    # M5 pad 8 half units above the seed needs four half pads in y
    assert algo.track(g, cands[0], pads, FOI_X, [1, 1, 1, 3], table({1029: 77})) == (0, 0, 0)


# =============================================================================
# Identification
# =============================================================================

def test_station_maps():
    maps = algo.station_maps(hits(m2=[0], m3=[223], m4=[17], m5=[100]))
    assert maps == {'M2': 1, 'M3': 1 << 223, 'M4': 1 << 17, 'M5': 1 << 100}


def test_two_neighbours_hit():
    g = geometry.fixed()
    # 69 and 71 are both M5 neighbours of 70
    crossing = hits(m2=[70], m3=[70], m4=[70], m5=[69, 71])
    assert algo.identify(crossing, g, 0, 12) == ([], 0, False)
    crossing = hits(m2=[70], m3=[70], m4=[70], m5=[69, 71, 70])
    assert algo.identify(crossing, g, 0, 12)[1] == 1


def test_threefold_m2():
    g = geometry.fixed()
    base = dict(m3=[70], m4=[70], m5=[70])
    # no M2 neighbour hit takes the seed sector, central
    assert algo.identify(hits(**base), g, 1, 12)[0] == [algo.Cand(70, 70, 70, 70, 0)]
    assert algo.identify(hits(**base), g, 0, 12)[1] == 0
    # two hit takes the first in entry order (86 right, then 53 left)
    cands = algo.identify(hits(m2=[53, 86], **base), g, 1, 12)[0]
    assert cands == [algo.Cand(70, 86, 70, 70, 2)]
    cands = algo.identify(hits(m2=[52, 53], **base), g, 1, 12)[0]
    assert cands == [algo.Cand(70, 53, 70, 70, 1)]
    assert algo.identify(hits(m2=[52, 53], **base), g, 0, 12)[1] == 0


def test_cap():
    g = geometry.fixed()
    seeds = list(range(0, 26, 2))
    crossing = hits(m2=seeds, m3=seeds, m4=seeds, m5=seeds)
    cands, count, overflow = algo.identify(crossing, g, 0, 13 - 1)
    assert (cands, count, overflow) == ([], 13, True)
    cands, count, overflow = algo.identify(crossing, g, 0, 12)
    assert overflow and count == 13
    crossing = hits(m2=seeds[:12], m3=seeds[:12], m4=seeds[:12], m5=seeds[:12])
    cands, count, overflow = algo.identify(crossing, g, 0, 12)
    assert [c.seed for c in cands] == seeds[:12] and not overflow


def test_empty_window_part():
    entry = geometry.NbrEntry([15, 4, 14, 4], (1 << 1) | (1 << 17) | (1 << 33) | (1 << 49),
                              [(True, False, 1), (True, True, 49), (True, False, 17),
                               (False, False, 0)])
    g = geometry.Geometry([(0, 0, 0)] * 224, [entry] * 224, [])
    # sector 65 sits at window bits 17 and 49, so a hit counts twice
    crossing = hits(m2=[5], m3=[5], m4=[5], m5=[65])
    assert algo.identify(crossing, g, 0, 12)[1] == 0
    crossing = hits(m2=[5], m3=[5], m4=[5], m5=[64 + 16])
    assert algo.identify(crossing, g, 0, 12)[1] == 0
    crossing = hits(m2=[65], m3=[5], m4=[5], m5=[5])
    assert algo.identify(crossing, g, 0, 12)[1] == 0
    assert algo.identify(crossing, g, 1, 12)[0] == [algo.Cand(5, 65, 5, 5, 2)]


# =============================================================================
# Requests
# =============================================================================

def test_duplicate_requests():
    g = geometry.fixed()
    a = algo.Cand(70, 70, 70, 70, 0)
    b = algo.Cand(86, 70, 86, 70, 1)
    assert g.m1win[70] == [52, 53, 70, 86]
    window_b = g.m1win[256 + 86]
    lanes, sectors = algo.crossing_requests(g, [a, b], 0)
    assert lanes[4] == [70] and lanes[5] == [70, 86] and lanes[6] == [70, 86] and lanes[7] == [70]
    shared = [s for s in window_b if s in (52, 53, 70, 86)]
    for j, s in enumerate(window_b):
        if s in shared:
            assert sectors[1]['m1'][j] == (s, [52, 53, 70, 86].index(s))
        elif s != 0xFF:
            assert sectors[1]['m1'][j] == (s, j) and s in lanes[j]


# =============================================================================
# Tracking
# =============================================================================

def test_pt_index():
    assert algo.pt_index(0, 100, 102, 1) == 0xFF
    assert algo.pt_index(3, 1100, 1000, 0) == (3 << 10) | (1 << 8) | 50
    assert algo.pt_index(2, 1024 + 6, 1024 + 6 + 254, 0) == (2 << 10) | (1 << 8) | 0x81


def test_m2_tie():
    # seed pad 7 at X3 = 14, M2 pads 14 and 15 at X = 13 and 15
    g = small_geometry({0: (0, 0, 0), 1: (0, 0, 0)}, {0: [1, 0xFF, 0xFF, 0xFF]})
    cand = algo.Cand(0, 0, 0, 0, 0)
    pads = {'m1': [0xFFFFFFFF, None, None, None], 'm2': (1 << 14) | (1 << 15) | (1 << 30),
            'm3': 0x80, 'm4': 0x80, 'm5': 0x80}
    step = algo.track_detail(g, cand, pads, FOI_X, [1, 2, 1, 1], table({}))[0]
    assert step['x3'] == 30 and step['m2'] == 14 and step['x2'] == 29
    pads['m2'] = (1 << 30) | (1 << 15) | (1 << 29)
    step = algo.track_detail(g, cand, pads, FOI_X, [1, 2, 1, 1], table({}))[0]
    assert step['m2'] == 30 and step['x2'] == 29


def test_m1_tie():
    # E = 9 * 29 - 7 * 30 = 51, M1 pads at X = 26 and 25 are both 1 off in 2X
    g = small_geometry({0: (0, 0, 0), 1: (1, 12, 0), 2: (0, 0, 0), 3: (0, 0, 0)},
                       {0: [1, 2, 0xFF, 0xFF], 256: [2, 3, 0xFF, 0xFF]})
    cand = algo.Cand(0, 0, 0, 0, 0)
    pads = {'m1': [1 << 0, 1 << 12, None, None], 'm2': 1 << 14,
            'm3': 0x80, 'm4': 0x80, 'm5': 0x80}
    step = algo.track_detail(g, cand, pads, FOI_X, FOI_Y, table({}))[0]
    assert step['e'] == 51 and step['m1'] == (1, 12) and step['x1'] == 25 and step['r1'] == 0

    # same X in two rows goes to the lower row
    pads['m1'] = [0, (1 << 12) | (1 << 28), None, None]
    step = algo.track_detail(g, cand, pads, FOI_X, [2, 1, 1, 1], table({}))[0]
    assert step['m1'] == (1, 12)

    # same pad in two windows goes to the lower window position
    side_cand = algo.Cand(0, 0, 0, 0, 1)
    pads['m1'] = [1 << 13, 1 << 13, None, None]
    step = algo.track_detail(g, side_cand, pads, FOI_X, FOI_Y, table({}))[0]
    assert step['m1'] == (0, 13)
    pads['m1'] = [0, 1 << 13, None, None]
    step = algo.track_detail(g, side_cand, pads, FOI_X, FOI_Y, table({}))[0]
    assert step['m1'] == (1, 13)

    # an M1 sector that was not fetched takes no part
    pads['m1'] = [None, 1 << 13, None, None]
    step = algo.track_detail(g, side_cand, pads, FOI_X, FOI_Y, table({}))[0]
    assert step['m1'] == (1, 13)


def test_top_two_after_lookup():
    # three tracks, the highest pT on the largest offset
    g = small_geometry({0: (0, 0, 0), 1: (0, 0, 0)}, {0: [1, 0xFF, 0xFF, 0xFF]})
    cand = algo.Cand(0, 0, 0, 0, 0)
    pads = {'m1': [(1 << 4) | (1 << 6) | (1 << 12), None, None, None],
            'm2': (1 << 2) | (1 << 3) | (1 << 6),
            'm3': (1 << 1) | (1 << 2) | (1 << 3), 'm4': 0xFF, 'm5': 0xFF}
    detail = algo.track_detail(g, cand, pads, FOI_X, FOI_Y, table({}))
    indices = [step['index'] for step in detail]
    entries = {indices[0]: 30, indices[1]: 20, indices[2]: 45}
    assert len(set(indices)) == 3
    assert algo.track(g, cand, pads, FOI_X, FOI_Y, table(entries)) == (45, 30, 3)


def test_random_geometries():
    for seed in range(4):
        g = geometry.generate(random.Random(seed))
        for s in range(224):
            words = g.nbr_words(s)
            assert words[0] & 0xF == g.nbr[s].sections[0]
            assert words[1] | (words[2] << 32) == g.nbr[s].mask
