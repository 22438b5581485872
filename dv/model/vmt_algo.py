# =============================================================================
# vmt_algo.py
# Identification, request and tracking reference model
# =============================================================================

from dataclasses import dataclass

NUM_SECTORS = 224
NUM_SECTIONS = 14
NO_SECTOR = 0xFF
SIDE_CENTRAL = 0
SIDE_LEFT = 1
SIDE_RIGHT = 2
FOI_M1 = 0
FOI_M2 = 1
FOI_M4 = 2
FOI_M5 = 3
STATIONS = ('M2', 'M3', 'M4', 'M5')
SECTOR_MASK = (1 << NUM_SECTORS) - 1


@dataclass(frozen=True)
class Cand:
    seed: int
    m2: int
    m4: int
    m5: int
    side: int


# =============================================================================
# Identification
# =============================================================================

def station_maps(hits896):
    return {name: (hits896 >> (NUM_SECTORS * k)) & SECTOR_MASK for k, name in enumerate(STATIONS)}


def _window_sector(entry, position):
    section = entry.sections[position // 16]
    if section >= NUM_SECTIONS:
        return None
    return 16 * section + position % 16


def _hit(hits, sector):
    return sector is not None and (hits >> sector) & 1 == 1


def _match_far(hits, entry, s):
    if _hit(hits, s):
        return s
    found = [_window_sector(entry, p) for p in range(64)
             if (entry.mask >> p) & 1 and _hit(hits, _window_sector(entry, p))]
    return found[0] if len(found) == 1 else None


def _m2_hits(hits, entry):
    found = []
    for valid, right, idx in entry.m2:
        sector = _window_sector(entry, idx)
        if valid and _hit(hits, sector):
            found.append((sector, SIDE_RIGHT if right else SIDE_LEFT))
    return found


def identify(hits896, geom, coinc, cap):
    maps = station_maps(hits896)
    cands = []
    for s in range(NUM_SECTORS):
        if not _hit(maps['M3'], s):
            continue
        entry = geom.nbr[s]
        m4 = _match_far(maps['M4'], entry, s)
        m5 = _match_far(maps['M5'], entry, s)
        if m4 is None or m5 is None:
            continue
        neighbours = _m2_hits(maps['M2'], entry)
        if _hit(maps['M2'], s):
            m2 = (s, SIDE_CENTRAL)
        elif len(neighbours) == 1:
            m2 = neighbours[0]
        elif coinc == 0:
            continue
        elif neighbours:
            m2 = neighbours[0]
        else:
            m2 = (s, SIDE_CENTRAL)
        cands.append(Cand(s, m2[0], m4, m5, m2[1]))
    count = len(cands)
    overflow = count > cap
    return ([] if overflow else cands), count, overflow


# =============================================================================
# Dispatch
# =============================================================================

def m1_window(geom, cand):
    window = geom.m1win[256 * cand.side + cand.seed]
    return [(j, sector) for j, sector in enumerate(window) if sector != NO_SECTOR]


def crossing_requests(geom, cands, half):
    lanes = [[] for _ in range(8)]
    m1_lane = {}
    requested = {name: set() for name in STATIONS}
    cand_sectors = []
    for cand in cands:
        sectors = {'m1': [None] * 4}
        for j, sector in m1_window(geom, cand):
            if sector not in m1_lane:
                m1_lane[sector] = j
                lanes[j].append((half << 8) | sector)
            sectors['m1'][j] = (sector, m1_lane[sector])
        for lane, name, sector in ((4, 'M2', cand.m2), (5, 'M3', cand.seed),
                                   (6, 'M4', cand.m4), (7, 'M5', cand.m5)):
            if sector not in requested[name]:
                requested[name].add(sector)
                lanes[lane].append((half << 8) | sector)
            sectors[name.lower()] = sector
        cand_sectors.append(sectors)
    return lanes, cand_sectors


# =============================================================================
# Tracking
# =============================================================================

def pad_centre(geo_entry, bit, large):
    region, ox, oy = geo_entry
    if large:
        column, row = bit % 16, bit // 16
        x = 2 * ox + (2 * column + 1) * (1 << region)
    else:
        column, row = bit % 8, bit // 8
        x = 2 * ox + (2 * column + 1) * (1 << (region + 1))
    y = 2 * oy + (2 * row + 1) * (1 << region)
    return x, y, row


def pt_index(r1, x1, x2, r3):
    offset = (x1 - x2) >> (r3 + 1)
    assert -128 <= offset <= 127
    return (r1 << 10) | (((x1 >> 10) & 3) << 8) | (offset & 0xFF)


def _bits(value, width):
    return [b for b in range(width) if value is not None and (value >> b) & 1]


def track_detail(geom, cand, pads, foi_x, foi_y, pt_table):
    """One dict per M3 seed pad, in pad order."""
    seed_geo = geom.geo[cand.seed]
    r3 = seed_geo[0]
    half = 1 << r3
    window = dict(m1_window(geom, cand))
    m1_pads = [(j, geom.geo[window[j]], _bits(pads['m1'][j], 32))
               for j in range(4) if j in window and pads['m1'][j] is not None]
    out = []
    for b in _bits(pads['m3'], 16):
        x3, y3, _ = pad_centre(seed_geo, b, False)
        step = {'pad': b, 'x3': x3, 'y3': y3}

        for name, sector, k in (('m4', cand.m4, FOI_M4), ('m5', cand.m5, FOI_M5)):
            found = None
            for p in _bits(pads[name], 16):
                x, y, _ = pad_centre(geom.geo[sector], p, False)
                if abs(x - x3) <= foi_x[k] * 2 * half and abs(y - y3) <= foi_y[k] * half:
                    found = p
                    break
            step[name] = found

        best = None
        for p in _bits(pads['m2'], 32):
            x, y, row = pad_centre(geom.geo[cand.m2], p, True)
            if abs(x - x3) <= foi_x[FOI_M2] * half and abs(y - y3) <= foi_y[FOI_M2] * half:
                key = (abs(x - x3), x, row, p)
                if best is None or key < best[0]:
                    best = (key, p, x)
        step['m2'] = None if best is None else best[1]
        step['x2'] = None if best is None else best[2]

        if best is not None:
            x2 = best[2]
            extrapolated = 9 * x2 - 7 * x3
            step['e'] = extrapolated
            chosen = None
            for j, geo_entry, bits in m1_pads:
                for p in bits:
                    x, y, row = pad_centre(geo_entry, p, True)
                    distance = abs(2 * x - extrapolated)
                    if distance <= 2 * foi_x[FOI_M1] * half and abs(y - y3) <= foi_y[FOI_M1] * half:
                        key = (distance, x, row, j, p)
                        if chosen is None or key < chosen[0]:
                            chosen = (key, j, p, x, geo_entry[0])
            if chosen is not None:
                step['m1'] = (chosen[1], chosen[2])
                step['x1'] = chosen[3]
                step['r1'] = chosen[4]
        step['track'] = (step['m4'] is not None and step['m5'] is not None
                         and step['m2'] is not None and 'm1' in step)
        if step['track']:
            step['index'] = pt_index(step['r1'], step['x1'], step['x2'], r3)
            step['pt'] = pt_table[step['index']]
        out.append(step)
    return out


def track(geom, cand, pads, foi_x, foi_y, pt_table):
    values = sorted((step['pt'] for step in track_detail(geom, cand, pads, foi_x, foi_y, pt_table)
                     if step['track']), reverse=True)
    pt1 = values[0] if values else 0
    pt2 = values[1] if len(values) > 1 else 0
    return pt1, pt2, len(values)
