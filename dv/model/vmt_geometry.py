# =============================================================================
# vmt_geometry.py
# Synthetic half-station geometry and neighbour tables
# =============================================================================

import random

NUM_SECTORS = 224
NUM_SECTIONS = 14
SECTORS_PER_SECTION = 16
NUM_REGIONS = 4
NO_SECTOR = 0xFF
FRAME = 1024
MAX_NBR = 12
MAX_M2_NBR = 4
WINDOW_SECTIONS = 4
UNUSED_SECTION = (14, 15)


class NbrEntry:
    def __init__(self, sections, mask, m2):
        self.sections = list(sections)
        self.mask = mask
        self.m2 = list(m2)

    def window_sector(self, position):
        section = self.sections[position // 16]
        if section >= NUM_SECTIONS:
            return None
        return 16 * section + position % 16

    def mask_sectors(self):
        return [self.window_sector(p) for p in range(64) if (self.mask >> p) & 1]

    def m2_sectors(self):
        return [(self.window_sector(idx), right) for valid, right, idx in self.m2 if valid]


class Geometry:
    def __init__(self, geo, nbr, m1win):
        self.geo = geo
        self.nbr = nbr
        self.m1win = m1win

    def geo_word(self, s):
        region, ox, oy = self.geo[s]
        return (region << 20) | (oy << 10) | ox

    def nbr_words(self, s):
        entry = self.nbr[s]
        word0 = 0
        for j, section in enumerate(entry.sections):
            word0 |= section << (4 * j)
        word3 = 0
        for j, (valid, right, idx) in enumerate(entry.m2):
            word3 |= ((int(valid) << 7) | (int(right) << 6) | idx) << (8 * j)
        return [word0, entry.mask & 0xFFFFFFFF, entry.mask >> 32, word3]

    def m1win_word(self, index):
        word = 0
        for j, sector in enumerate(self.m1win[index]):
            word |= sector << (8 * j)
        return word

    def extent(self, s):
        region, ox, oy = self.geo[s]
        return ox, oy, ox + 16 * (1 << region), oy + 2 * (1 << region)


# =============================================================================
# Layout
# =============================================================================

def _layout(sections, rows, x0, y0):
    """Columns of sectors per region, finer regions at small x."""
    geo = []
    heights = [rows[r] * 2 * (1 << r) for r in range(NUM_REGIONS)]
    tallest = max(heights)
    x = x0
    for r in range(NUM_REGIONS):
        width = 16 * (1 << r)
        height = 2 * (1 << r)
        base = y0 + ((tallest - heights[r]) // 2) // height * height
        columns = sections[r] * SECTORS_PER_SECTION // rows[r]
        for column in range(columns):
            for row in range(rows[r]):
                geo.append((r, x, base + row * height))
            x += width
    assert len(geo) == NUM_SECTORS
    return geo


def _touching(a, b, strict_y):
    ax0, ay0, ax1, ay1 = a
    bx0, by0, bx1, by1 = b
    if ax0 > bx1 or bx0 > ax1:
        return False
    if strict_y:
        return ay0 < by1 and by0 < ay1 and (ax1 == bx0 or bx1 == ax0)
    return ay0 <= by1 and by0 <= ay1


def _centre_x(g, s):
    x0, _, x1, _ = g.extent(s)
    return (x0 + x1) / 2


def _build_entry(g, s, rng):
    own = g.extent(s)
    touch = [t for t in range(NUM_SECTORS) if t != s and _touching(own, g.extent(t), False)]
    m2 = [t for t in touch if _touching(own, g.extent(t), True)]

    # fall back on the nearest sectors out in x at the frame edge
    if len(m2) < 2:
        cx = _centre_x(g, s)
        cy = (own[1] + own[3]) / 2

        def distance(t):
            x0, y0, x1, y1 = g.extent(t)
            overlap = y0 < own[3] and own[1] < y1
            return (not overlap, abs((x0 + x1) / 2 - cx) + abs((y0 + y1) / 2 - cy), t)
        others = [t for t in range(NUM_SECTORS)
                  if t not in m2 and (g.extent(t)[2] <= own[0] or own[2] <= g.extent(t)[0])]
        others.sort(key=distance)
        m2 += others[:2 - len(m2)]

    # keep corner contacts last so that they go first when limits bite
    def corner(t):
        x0, _, x1, _ = g.extent(t)
        return not (_touching(own, g.extent(t), True) or (x0 < own[2] and own[0] < x1))
    touch.sort(key=lambda t: (corner(t), t))
    while True:
        sections = {s // 16} | {t // 16 for t in touch} | {t // 16 for t in m2}
        if len(sections) <= WINDOW_SECTIONS and len(touch) <= MAX_NBR and len(m2) <= MAX_M2_NBR:
            break
        assert touch, f'no neighbour entry fits the limits for sector {s}'
        touch.pop()
        m2 = [t for t in m2 if t in touch] if len(m2) > 2 else m2

    section_list = sorted(sections)
    while len(section_list) < WINDOW_SECTIONS:
        section_list.append(rng.choice(UNUSED_SECTION))
    rng.shuffle(section_list)

    def position(t):
        return 16 * section_list.index(t // 16) + t % 16

    mask = 0
    for t in touch:
        mask |= 1 << position(t)
    cx = _centre_x(g, s)
    m2_entries = [(True, _centre_x(g, t) > cx, position(t)) for t in m2]
    rng.shuffle(m2_entries)
    while len(m2_entries) < MAX_M2_NBR:
        m2_entries.append((False, bool(rng.getrandbits(1)), rng.randrange(64)))
    return NbrEntry(section_list, mask, m2_entries)


def _m1_window(g, s, m2_sectors):
    """Up to four M1 sectors covering the M2-M3 line extrapolated to M1.

    The reach follows the reset field registers: M2 within 2.5 pads and M1
    within 8 pads of the seed region.
    """
    seed_low, seed_y0, seed_high, seed_y1 = g.extent(s)
    pad = 1 << g.geo[s][0]
    m2_field = 2.5 * pad
    m1_field = 8 * pad
    reach = []
    for t in m2_sectors:
        m2_low, _, m2_high, _ = g.extent(t)
        for i in range(33):
            x3 = seed_low + (seed_high - seed_low) * i / 32
            for k in range(33):
                x2 = m2_low + (m2_high - m2_low) * k / 32
                if abs(x2 - x3) <= m2_field:
                    reach.append(x2 + 3.5 * (x2 - x3))
    if not reach:
        return [NO_SECTOR] * 4
    low = min(reach) - m1_field
    high = max(reach) + m1_field
    centre = (low + high) / 2
    found = []
    for t in range(NUM_SECTORS):
        x0, y0, x1, y1 = g.extent(t)
        if x1 > low and x0 < high and y1 > seed_y0 and y0 < seed_y1:
            found.append(t)
    found.sort(key=lambda t: (abs(_centre_x(g, t) - centre), t))
    found = sorted(found[:4], key=lambda t: (g.geo[t][1], g.geo[t][2]))
    return found + [NO_SECTOR] * (4 - len(found))


def _finish(geo, rng):
    g = Geometry(geo, [], [])
    g.nbr = [_build_entry(g, s, rng) for s in range(NUM_SECTORS)]
    g.m1win = [[NO_SECTOR] * 4 for _ in range(3 * 256)]
    for s in range(NUM_SECTORS):
        left = [t for t, right in g.nbr[s].m2_sectors() if not right]
        right = [t for t, right in g.nbr[s].m2_sectors() if right]
        g.m1win[s] = _m1_window(g, s, [s])
        if left:
            g.m1win[256 + s] = _m1_window(g, s, left)
        if right:
            g.m1win[512 + s] = _m1_window(g, s, right)
    check(g)
    return g


def check(g):
    assert len(g.geo) == NUM_SECTORS and len(g.nbr) == NUM_SECTORS and len(g.m1win) == 768
    boxes = [g.extent(s) for s in range(NUM_SECTORS)]
    for s, (x0, y0, x1, y1) in enumerate(boxes):
        assert 0 <= x0 and x1 <= FRAME and 0 <= y0 and y1 <= FRAME, s
        for t in range(s):
            u0, v0, u1, v1 = boxes[t]
            assert x1 <= u0 or u1 <= x0 or y1 <= v0 or v1 <= y0, (s, t)
    assert {g.geo[s][0] for s in range(NUM_SECTORS)} == set(range(NUM_REGIONS))
    for s, entry in enumerate(g.nbr):
        sectors = entry.mask_sectors()
        assert len(sectors) <= MAX_NBR and None not in sectors and s not in sectors, s
        m2 = entry.m2_sectors()
        assert 2 <= len(m2) <= MAX_M2_NBR and all(t is not None for t, _ in m2), s
        assert s // 16 in entry.sections, s
        for t, _ in m2:
            assert boxes[t][2] <= boxes[s][0] or boxes[s][2] <= boxes[t][0], (s, t)
    for window in g.m1win:
        used = [t for t in window if t != NO_SECTOR]
        assert window[:len(used)] == used and all(t < NUM_SECTORS for t in used)
        xs = [(g.geo[t][1], g.geo[t][2]) for t in used]
        assert xs == sorted(xs) and len(set(used)) == len(used)


# =============================================================================
# Generators
# =============================================================================

def generate(rng):
    while True:
        sections = [1, 1, 1, 1]
        for _ in range(NUM_SECTIONS - 4):
            sections[rng.randrange(NUM_REGIONS)] += 1
        rows = [rng.choice((8, 16)) for _ in range(NUM_REGIONS)]
        width = sum(sections[r] * 16 // rows[r] * 16 * (1 << r) for r in range(NUM_REGIONS))
        height = max(rows[r] * 2 * (1 << r) for r in range(NUM_REGIONS))
        if width <= FRAME and height <= FRAME:
            break
    x0 = rng.randrange(FRAME - width + 1)
    y0 = rng.randrange(FRAME - height + 1)
    return _finish(_layout(sections, rows, x0, y0), rng)


def fixed():
    """Four, four, three and three sections, one 16-sector column each."""
    return _finish(_layout([4, 4, 3, 3], [16, 16, 16, 16], 0, 0), random.Random(1))
