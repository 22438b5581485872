# =============================================================================
# vmt_scenarios.py
# Directed crossing contents built from the geometry
# =============================================================================

from vmt_algo import pad_centre, m1_window, Cand

NUM_SECTORS = 224


def seeds_with_far_neighbours(geom, count=2):
    """Seeds whose M4 and M5 mask lists at least count sectors."""
    return [s for s in range(NUM_SECTORS) if len(geom.nbr[s].mask_sectors()) >= count]


def seeds_with_m2_neighbours(geom, count=2):
    return [s for s in range(NUM_SECTORS) if len(geom.nbr[s].m2_sectors()) >= count]


def two_far_neighbours(geom, seed):
    """Event filler: M2, M3, M5 central hit, M4 central empty and two neighbours hit."""
    first, second = geom.nbr[seed].mask_sectors()[:2]

    def fill(event, rng):
        event.add('M2', seed, 1)
        event.add('M3', seed, 1)
        event.add('M5', seed, 1)
        event.add('M4', first, 1)
        event.add('M4', second, 1)
    return fill


def one_far_neighbour(geom, seed):
    first = geom.nbr[seed].mask_sectors()[0]

    def fill(event, rng):
        event.add('M2', seed, 1)
        event.add('M3', seed, 1)
        event.add('M5', seed, 1)
        event.add('M4', first, 1)
    return fill


def m2_neighbours_hit(geom, seed, hit_count):
    """Event filler: M3, M4, M5 central hit, M2 central empty, hit_count M2 neighbours hit."""
    neighbours = [t for t, _ in geom.nbr[seed].m2_sectors()][:hit_count]

    def fill(event, rng):
        event.add('M3', seed, 1 << 3)
        event.add('M4', seed, 1 << 3)
        event.add('M5', seed, 1 << 3)
        for t in neighbours:
            event.add('M2', t, 0xFFFFFFFF)
        for sector in geom.m1win[seed] + geom.m1win[256 + seed] + geom.m1win[512 + seed]:
            if sector != 0xFF:
                event.add('M1', sector, 0xFFFFFFFF)
    return fill


def m2_tie(geom, seed, bit3=2):
    """M2 pads at columns 2c and 2c + 1 sit at equal distance from the M3 pad."""
    column = bit3 % 8
    row = bit3 // 8

    def fill(event, rng):
        event.add('M3', seed, 1 << bit3)
        event.add('M4', seed, 1 << bit3)
        event.add('M5', seed, 1 << bit3)
        event.add('M2', seed, (1 << (2 * column + 16 * row)) | (1 << (2 * column + 1 + 16 * row)))
        for sector in geom.m1win[seed]:
            if sector != 0xFF:
                event.add('M1', sector, 0xFFFFFFFF)
    return fill


def find_m1_tie(geom, foi_m1=31, foi_m2=31, foi_y=7):
    """Seed, side, M3 pad, M2 sector and pad, and two M1 pads at equal distance from E.

    Only pads of different x make the tie visible in the pT value.
    """
    for seed in range(NUM_SECTORS):
        geo = geom.geo[seed]
        r3 = geo[0]
        half = 1 << r3
        choices = [(0, seed)] + [(2 if right else 1, t) for t, right in geom.nbr[seed].m2_sectors()]
        for side, m2 in choices:
            window = m1_window(geom, Cand(seed, m2, seed, seed, side))
            if not window:
                continue
            for bit3 in range(16):
                x3, y3, _ = pad_centre(geo, bit3, False)
                for bit2 in range(32):
                    x2, y2, _ = pad_centre(geom.geo[m2], bit2, True)
                    if abs(x2 - x3) > foi_m2 * half or abs(y2 - y3) > foi_y * half:
                        continue
                    target = 9 * x2 - 7 * x3
                    by_distance = {}
                    for j, sector in window:
                        for bit in range(32):
                            x, y, _ = pad_centre(geom.geo[sector], bit, True)
                            distance = abs(2 * x - target)
                            if distance <= 2 * foi_m1 * half and abs(y - y3) <= foi_y * half:
                                by_distance.setdefault(distance, {})[x] = (x, sector, bit)
                    for distance in sorted(by_distance):
                        pads = list(by_distance[distance].values())
                        if len(pads) >= 2:
                            return seed, side, m2, bit3, bit2, pads[:2]
                        break
    return None


def m1_tie(geom, tie):
    seed, side, m2, bit3, bit2, pads = tie

    def fill(event, rng):
        event.add('M3', seed, 1 << bit3)
        event.add('M4', seed, 1 << bit3)
        event.add('M5', seed, 1 << bit3)
        event.add('M2', m2, 1 << bit2)
        for _, sector, bit in pads:
            event.add('M1', sector, 1 << bit)
    return fill


def directed_plan(fills, every=4, background=None):
    """Crossing n carries fills[k] when n = every * k, others are empty or background."""
    def plan(n):
        if n % every == 0:
            return {'custom': fills[(n // every) % len(fills)]}
        return background or {'empty': True}
    return plan


def central_seeds(count, offset=0):
    seeds = [(offset + 17 * k) % 224 for k in range(count)]

    def fill(event, rng):
        for seed in seeds:
            for station in ('M2', 'M3', 'M4', 'M5'):
                event.add(station, seed, 1 << 4)
    return fill


def flagged(crossing, bit):
    return (crossing.word >> (24 + bit)) & 1


def released(env):
    return [expected for _, _, expected in env.words]
