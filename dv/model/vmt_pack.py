# =============================================================================
# vmt_pack.py
# Packed struct layouts of the shared package
# =============================================================================

# Fields are listed first to last as declared, so the first field lands in the
# most significant bits. An array field is (name, width, count) with element k
# at the k-th slice from bit 0.


class Struct:
    def __init__(self, *fields):
        self.fields = [f if len(f) == 3 else (f[0], f[1], 0) for f in fields]
        self.width = sum(w * max(n, 1) for _, w, n in self.fields)

    def pack(self, **values):
        word = 0
        for name, width, count in self.fields:
            value = values.get(name, [0] * count if count else 0)
            if count:
                element = 0
                for k in reversed(range(count)):
                    element = (element << width) | _fit(value[k], width, name)
                word = (word << (width * count)) | element
            else:
                word = (word << width) | _fit(value, width, name)
        return word

    def unpack(self, word):
        out = {}
        shift = self.width
        for name, width, count in self.fields:
            size = width * max(count, 1)
            shift -= size
            chunk = (word >> shift) & ((1 << size) - 1)
            if count:
                out[name] = [(chunk >> (width * k)) & ((1 << width) - 1) for k in range(count)]
            else:
                out[name] = chunk
        return out


def _fit(value, width, name):
    value = int(value)
    assert 0 <= value < (1 << width), (name, value, width)
    return value


# =============================================================================
# Package types
# =============================================================================

XING = Struct(('ts', 12), ('id', 7), ('bank', 1), ('lut_bank', 1), ('sync_err', 1), ('resync', 1))

CFG_BANK = Struct(('opmode', 2), ('coinc', 1), ('restart_id', 7), ('latency', 9), ('cap', 4),
                  ('threshold', 8), ('foi_y', 3, 4), ('foi_x', 5, 4))

CAND = Struct(('side', 2), ('m5', 8), ('m4', 8), ('m2', 8), ('seed', 8))

CAND_LIST = Struct(('cand', CAND.width, 12), ('n', 4), ('count', 8), ('overflow', 1),
                   ('sync_err', 1), ('bank', 1), ('lut_bank', 1), ('ts', 12), ('id', 7))

TBL_WR = Struct(('valid', 1), ('table_sel', 2), ('index', 10), ('word', 2), ('data', 32))

PT_WR = Struct(('valid', 1), ('bank', 1), ('addr', 10), ('data', 32))

GEO = Struct(('region', 2), ('oy', 10), ('ox', 10))

SLOT_CAND = Struct(('geo', GEO.width, 8), ('m1_lane', 2, 4), ('m1_valid', 4), ('sector', 8, 8),
                   ('bank', 1), ('lut_bank', 1), ('id', 7))

ENG_CAND = Struct(('m1_pads', 32, 4), ('m5_pads', 16), ('m4_pads', 16), ('m3_pads', 16),
                  ('m2_pads', 32), ('m1_valid', 4), ('geo', GEO.width, 8), ('bank', 1),
                  ('lut_bank', 1), ('id', 7))

RESULT = Struct(('tracks', 5), ('pt2', 8), ('pt1', 8), ('id', 7))

REPLY = Struct(('id', 7), ('sector', 9), ('pads', 16))

TBL_NBR = 0
TBL_GEO = 1
TBL_M1WIN = 2

assert XING.width == 23 and CFG_BANK.width == 63 and CAND.width == 34
assert CAND_LIST.width == 443 and TBL_WR.width == 47 and PT_WR.width == 44
assert SLOT_CAND.width == 261 and ENG_CAND.width == 397 and RESULT.width == 28


def cfg_bank(coinc=0, cap=12, latency=200, threshold=0, restart_id=0, opmode=0,
             foi_x=(16, 5, 3, 5), foi_y=(1, 1, 1, 1)):
    return CFG_BANK.pack(opmode=opmode, coinc=coinc, restart_id=restart_id, latency=latency,
                         cap=cap, threshold=threshold, foi_y=list(foi_y), foi_x=list(foi_x))


def cfg_banks(bank0, bank1):
    """cfg_bank_t [1:0], bank k at slice k."""
    return bank0 | (bank1 << CFG_BANK.width)


def geo_word(entry):
    region, ox, oy = entry
    return GEO.pack(region=region, ox=ox, oy=oy)
