# =============================================================================
# cal_algo.py
# Calorimeter trigger datapath for one crossing
# =============================================================================

# =============================================================================
# Constants
# =============================================================================
GRID          = 24
CORE_FIRST    = 4
CORE_LAST     = 19
PATCH         = 4
LANES_PER_ROW = 6
NUM_LANES     = 36
LANE_BITS     = 258
TOWER_MAX     = 255
EG_SAT_ET     = 1023
JET_SAT_ET    = 32767
BLOCK_SAT_VB  = 2047
NUM_BLOCKS    = 12
JET_FIRST     = 2
JET_LAST      = 9
NUM_SLOTS     = 4
COUNT_MAX     = 255
SUM_MAX       = 65535
COMPONENT_MIN = -32768
COMPONENT_MAX = 32767
COEFF_SCALE   = 512

SYNC, SATURATED, EG_LOST, JET_LOST, SUM_OVF, INJECTED, LANE_OFF, RESYNC = range(8)
FLAG_NAMES = ('SYNC', 'SATURATED', 'EG_LOST', 'JET_LOST', 'SUM_OVF', 'INJECTED',
              'LANE_OFF', 'RESYNC')
RESULT_FLAGS = (1 << SATURATED) | (1 << EG_LOST) | (1 << JET_LOST) | (1 << SUM_OVF)

CORE_LANES = tuple(LANES_PER_ROW * r + c for r in range(1, 5) for c in range(1, 5))

DEFAULT_CFG = {
    'eg_seed': 8, 'eg_hoe': 4, 'eg_iso': 8, 'jet_seed': 10, 'ht_thr': 60,
    'cos': [0] * 16, 'sin': [0] * 16, 'latency': 200, 'restart_id': 0, 'opmode': 0,
}


def flag_text(flags):
    return '|'.join(FLAG_NAMES[bit] for bit in range(8) if (flags >> bit) & 1) or '-'


def empty_grid():
    return [[(0, 0)] * GRID for _ in range(GRID)]


# =============================================================================
# Lanes and grid
# =============================================================================

def lane_word(towers_of_patch16, flag0, flag1):
    word = 0
    for k, (energy_e, energy_h) in enumerate(towers_of_patch16):
        word |= (energy_e & 0xFF) << (16 * k) | (energy_h & 0xFF) << (16 * k + 8)
    return word | (flag0 & 1) << 256 | (flag1 & 1) << 257


def lane_towers(word):
    return [((word >> (16 * k)) & 0xFF, (word >> (16 * k + 8)) & 0xFF) for k in range(16)]


def lanes_from_grid(towers):
    lanes = []
    for r in range(LANES_PER_ROW):
        for c in range(LANES_PER_ROW):
            lanes.append([towers[PATCH * r + a][PATCH * c + b]
                          for a in range(PATCH) for b in range(PATCH)])
    return lanes


def _as_bits(value, count):
    if isinstance(value, int):
        return value
    bits = 0
    for index, bit in enumerate(value):
        if bit:
            bits |= 1 << index
    return bits if count is None else bits & ((1 << count) - 1)


def mask_from_words(words):
    mask = 0
    for k, word in enumerate(words):
        mask |= (word & 0xFFFFFFFF) << (32 * k)
    return mask


def grid_from_lanes(words, lane_en, tower_mask):
    """Towers of one crossing; a disabled lane, a missing word or a masked tower is zero."""
    enabled = _as_bits(lane_en, NUM_LANES)
    if not isinstance(tower_mask, int):
        tower_mask = mask_from_words(tower_mask)
    grid = empty_grid()
    for lane in range(NUM_LANES):
        word = words[lane]
        if not (enabled >> lane) & 1 or not word:
            continue
        row0 = PATCH * (lane // LANES_PER_ROW)
        col0 = PATCH * (lane % LANES_PER_ROW)
        for k in range(16):
            tower = (word >> (16 * k)) & 0xFFFF
            if tower:
                grid[row0 + (k >> 2)][col0 + (k & 3)] = (tower & 0xFF, tower >> 8)
    if tower_mask:
        for i in range(GRID):
            row_bits = (tower_mask >> (GRID * i)) & 0xFFFFFF
            if row_bits:
                row = grid[i]
                for j in range(GRID):
                    if (row_bits >> j) & 1:
                        row[j] = (0, 0)
    return grid


def core_lane_off(lane_en):
    enabled = _as_bits(lane_en, NUM_LANES)
    return any(not (enabled >> lane) & 1 for lane in CORE_LANES)


# =============================================================================
# Slot words
# =============================================================================

def eg_slot(candidate):
    return ((candidate['et'] & 0x3FF) | ((candidate['i'] - 4) & 0xF) << 10
            | ((candidate['j'] - 4) & 0xF) << 14 | candidate['iso'] << 18 | 1 << 31)


def jet_slot(candidate):
    return ((candidate['et'] & 0x7FFF) | ((candidate['a'] - 2) & 0x7) << 15
            | ((candidate['b'] - 2) & 0x7) << 18 | 1 << 31)


# =============================================================================
# Finders, sorting and sums
# =============================================================================

def _local_maximum(values, i, j):
    # earlier neighbours in raster order must be strictly smaller, later ones not larger
    v = values[i][j]
    above = values[i - 1]
    below = values[i + 1]
    row = values[i]
    return (v > above[j - 1] and v > above[j] and v > above[j + 1] and v > row[j - 1]
            and v >= row[j + 1] and v >= below[j - 1] and v >= below[j] and v >= below[j + 1])


def _egamma(energy_e, energy_h, cfg):
    # cluster values over anchors 3 to 20, the outer ring as neighbours only
    values = [[0] * GRID for _ in range(GRID)]
    sums = [[0] * GRID for _ in range(GRID)]
    hcal = [[0] * GRID for _ in range(GRID)]
    saturated = [[False] * GRID for _ in range(GRID)]
    for i in range(3, 21):
        e0 = energy_e[i]
        e1 = energy_e[i + 1]
        h0 = energy_h[i]
        h1 = energy_h[i + 1]
        for j in range(3, 21):
            c = e0[j] + e0[j + 1] + e1[j] + e1[j + 1]
            sat = (e0[j] == TOWER_MAX or e0[j + 1] == TOWER_MAX
                   or e1[j] == TOWER_MAX or e1[j + 1] == TOWER_MAX)
            sums[i][j] = c
            hcal[i][j] = h0[j] + h0[j + 1] + h1[j] + h1[j + 1]
            saturated[i][j] = sat
            values[i][j] = EG_SAT_ET if sat else c

    seed = cfg['eg_seed']
    hoe = cfg['eg_hoe']
    iso_limit = cfg['eg_iso']
    candidates = []
    for i in range(CORE_FIRST, CORE_LAST + 1):
        row = values[i]
        for j in range(CORE_FIRST, CORE_LAST + 1):
            v = row[j]
            if v < seed or v == 0 or not _local_maximum(values, i, j):
                continue
            c = sums[i][j]
            if not saturated[i][j] and 16 * hcal[i][j] > hoe * c:
                continue
            square = 0
            for row_e in energy_e[i - 1:i + 3]:
                square += row_e[j - 1] + row_e[j] + row_e[j + 1] + row_e[j + 2]
            candidates.append({'et': v, 'i': i, 'j': j, 'iso': int(square - c <= iso_limit),
                               'saturated': saturated[i][j], 'c': c, 'hc': hcal[i][j]})
    return candidates


def _jets(tower_sum, tower_sat, cfg):
    # tower blocks and their compare values
    blocks = [[0] * NUM_BLOCKS for _ in range(NUM_BLOCKS)]
    block_sat = [[False] * NUM_BLOCKS for _ in range(NUM_BLOCKS)]
    values = [[0] * NUM_BLOCKS for _ in range(NUM_BLOCKS)]
    for a in range(NUM_BLOCKS):
        t0 = tower_sum[2 * a]
        t1 = tower_sum[2 * a + 1]
        s0 = tower_sat[2 * a]
        s1 = tower_sat[2 * a + 1]
        for b in range(NUM_BLOCKS):
            j = 2 * b
            blocks[a][b] = t0[j] + t0[j + 1] + t1[j] + t1[j + 1]
            block_sat[a][b] = s0[j] or s0[j + 1] or s1[j] or s1[j + 1]
            values[a][b] = BLOCK_SAT_VB if block_sat[a][b] else blocks[a][b]

    # seeds on the central block, ET over the 6 by 6 towers around it
    seed = cfg['jet_seed']
    candidates = []
    for a in range(JET_FIRST, JET_LAST + 1):
        for b in range(JET_FIRST, JET_LAST + 1):
            if values[a][b] < seed or not _local_maximum(values, a, b):
                continue
            total = 0
            sat = False
            for row, row_sat in zip(blocks[a - 1:a + 2], block_sat[a - 1:a + 2]):
                total += row[b - 1] + row[b] + row[b + 1]
                sat = sat or row_sat[b - 1] or row_sat[b] or row_sat[b + 1]
            candidates.append({'et': JET_SAT_ET if sat else total, 'a': a, 'b': b,
                               'saturated': sat, 'j': total, 'tb': blocks[a][b],
                               'vb': values[a][b]})
    return candidates


def _clip(value, low, high):
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def process(towers, cfg):
    energy_e = [[tower[0] for tower in row] for row in towers]
    energy_h = [[tower[1] for tower in row] for row in towers]
    tower_sum = [[e + h for e, h in zip(row_e, row_h)] for row_e, row_h in zip(energy_e, energy_h)]
    tower_sat = [[e == TOWER_MAX or h == TOWER_MAX for e, h in zip(row_e, row_h)]
                 for row_e, row_h in zip(energy_e, energy_h)]

    # finders and sorting
    eg_all = _egamma(energy_e, energy_h, cfg)
    jet_all = _jets(tower_sum, tower_sat, cfg)
    eg_top = sorted(eg_all, key=lambda cand: (-cand['et'], cand['i'], cand['j']))[:NUM_SLOTS]
    jet_top = sorted(jet_all, key=lambda cand: (-cand['et'], cand['a'], cand['b']))[:NUM_SLOTS]

    # sums
    core = range(CORE_FIRST, CORE_LAST + 1)
    columns = [sum(tower_sum[i][j] for i in core) for j in core]
    et_raw = sum(columns)
    ht_raw = sum(cand['et'] for cand in jet_all if cand['et'] >= cfg['ht_thr'])
    ex_raw = sum(s * c for s, c in zip(columns, cfg['cos'])) // COEFF_SCALE
    ey_raw = sum(s * c for s, c in zip(columns, cfg['sin'])) // COEFF_SCALE
    et, et_ovf = _clip(et_raw, 0, SUM_MAX)
    ht, ht_ovf = _clip(ht_raw, 0, SUM_MAX)
    ex, ex_ovf = _clip(ex_raw, COMPONENT_MIN, COMPONENT_MAX)
    ey, ey_ovf = _clip(ey_raw, COMPONENT_MIN, COMPONENT_MAX)

    # saturation over the core and over the towers of every reported object
    saturated = any(tower_sat[i][j] for i in core for j in core)
    for cand in eg_top:
        i, j = cand['i'], cand['j']
        saturated = saturated or any(tower_sat[i + di][j + dj] for di in (0, 1) for dj in (0, 1))
    for cand in jet_top:
        first_row, first_col = 2 * cand['a'] - 2, 2 * cand['b'] - 2
        saturated = saturated or any(tower_sat[i][j] for i in range(first_row, first_row + 6)
                                     for j in range(first_col, first_col + 6))

    flags = 0
    if saturated:
        flags |= 1 << SATURATED
    if len(eg_all) > NUM_SLOTS:
        flags |= 1 << EG_LOST
    if len(jet_all) > NUM_SLOTS:
        flags |= 1 << JET_LOST
    if et_ovf or ht_ovf or ex_ovf or ey_ovf:
        flags |= 1 << SUM_OVF

    return {
        'eg': eg_top, 'jets': jet_top, 'eg_candidates': eg_all, 'jet_candidates': jet_all,
        'eg_count': min(len(eg_all), COUNT_MAX), 'jet_count': min(len(jet_all), COUNT_MAX),
        'et': et, 'ht': ht, 'ex': ex, 'ey': ey, 'columns': columns,
        'flags': flags,
    }


# =============================================================================
# Frame packing
# =============================================================================

def _header(ident, bank, flags, eg_count, jet_count):
    return ((ident & 0x7F) | (bank & 1) << 7 | (flags & 0xFF) << 8
            | (eg_count & 0xFF) << 16 | (jet_count & 0xFF) << 24)


def _pair(low, high):
    return (low & 0xFFFFFFFF) | (high & 0xFFFFFFFF) << 32


def pack_frame(ident, bank, flags, results):
    """Six beats; the result flags of the crossing are added to flags."""
    eg_words = [eg_slot(cand) for cand in results['eg']] + [0] * NUM_SLOTS
    jet_words = [jet_slot(cand) for cand in results['jets']] + [0] * NUM_SLOTS
    flags = (flags & ~RESULT_FLAGS) | results['flags']
    return [
        _header(ident, bank, flags, results['eg_count'], results['jet_count']),
        (results['et'] & 0xFFFF) | (results['ht'] & 0xFFFF) << 16
        | (results['ex'] & 0xFFFF) << 32 | (results['ey'] & 0xFFFF) << 48,
        _pair(eg_words[0], eg_words[1]),
        _pair(eg_words[2], eg_words[3]),
        _pair(jet_words[0], jet_words[1]),
        _pair(jet_words[2], jet_words[3]),
    ]


def sync_frame(ident, bank, flags):
    flags = (flags | 1 << SYNC) & ~RESULT_FLAGS
    return [_header(ident, bank, flags, 0, 0), 0, 0, 0, 0, 0]


def unpack_frame(beats):
    header = beats[0]
    fields = {
        'id': header & 0x7F, 'bank': (header >> 7) & 1, 'flags': (header >> 8) & 0xFF,
        'eg_count': (header >> 16) & 0xFF, 'jet_count': (header >> 24) & 0xFF,
        'et': beats[1] & 0xFFFF, 'ht': (beats[1] >> 16) & 0xFFFF,
        'ex': _signed16(beats[1] >> 32), 'ey': _signed16(beats[1] >> 48),
        'eg': [], 'jets': [],
    }
    for beat in beats[2:4]:
        for word in (beat & 0xFFFFFFFF, beat >> 32):
            fields['eg'].append({'valid': word >> 31, 'et': word & 0x3FF,
                                 'eta': (word >> 10) & 0xF, 'phi': (word >> 14) & 0xF,
                                 'iso': (word >> 18) & 1})
    for beat in beats[4:6]:
        for word in (beat & 0xFFFFFFFF, beat >> 32):
            fields['jets'].append({'valid': word >> 31, 'et': word & 0x7FFF,
                                   'eta': (word >> 15) & 0x7, 'phi': (word >> 18) & 0x7})
    return fields


def _signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value
