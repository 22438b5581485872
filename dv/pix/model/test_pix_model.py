# =============================================================================
# test_pix_model.py
# Hand-worked checks of the pixel readout model
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pix_model as pm  # noqa: E402
from pix_model import (HIT_LOST, TRIG_LOST, INJECTED, STROBE_ERR, pixel_bit,  # noqa: E402
                       record_word)

START = 1000


class Bench:
    """Strobes every ten cycles; with drain set every trailer is taken in the
    cycle after its trigger's decision."""

    def __init__(self, latency=16, hold='late', enable=True, trig_en=True, drain=True):
        self.model = pm.PixModel(hold)
        self.model.reset(0)
        self.cycle = START
        self.writes = 0
        self.drain = drain
        assert self.write(pm.LATENCY, latency) is False
        self.write(pm.CTRL, (pm.CTRL_ENABLE if enable else 0) | (pm.CTRL_TRIG_EN if trig_en else 0))

    def write(self, addr, data):
        self.writes += 1
        return self.model.apb_write(self.cycle + self.writes, addr, data)

    def crossing(self, hits=(), trig=0, bcr=0, ecr=0, gap=10):
        self.cycle += gap
        self.writes = 0
        kind = self.model.strobe(self.cycle, hits, trig, bcr, ecr)
        self.model.advance(self.cycle)
        if self.drain:
            while self.model.pending():
                self.model.trailer_taken(self.cycle + 1)
        return kind

    def idle(self, count):
        for _ in range(count):
            self.crossing()

    def take(self, count=1, at=None):
        for _ in range(count):
            self.model.trailer_taken(at if at is not None else self.cycle + 1)

    @property
    def events(self):
        return self.model.events


def region_of(col, row):
    return row * pm.REGION_COLS + col


def pixel(region_col, region_row, p):
    return pixel_bit(2 * region_row + p // 2, 2 * region_col + p % 2)


# =============================================================================
# Word layout
# =============================================================================

def test_word_layout():
    record = record_word(region_of(5, 9), 0b1001, [3, 0, 0, 15])
    assert record == (5 << 25) | (9 << 20) | (0b1001 << 16) | (15 << 12) | 3
    words = pm.event_words(7, 0x1234, 0xABC, HIT_LOST | STROBE_ERR, [record, record, record])
    assert len(words) == 4
    assert words[0] == ((1 << 62) | (7 << 57) | (0x1234 << 41) | (0xABC << 29) | (3 << 18)
                        | 0b1001)
    assert words[1] == (2 << 62) | (((1 << 30) | record) << 31) | (1 << 30) | record
    assert words[2] == (2 << 62) | (((1 << 30) | record) << 31)
    assert words[3] == (3 << 62) | (7 << 57) | (0x34 << 49) | (3 << 38) | 0b1001


def test_pixel_mapping():
    # pixel (row 3, col 10) is region column 5, region row 1, pixel 2
    region, index = pm.pixel_place(pixel_bit(3, 10))
    assert pm.region_coords(region) == (5, 1) and index == 2
    region, index = pm.pixel_place(pixel_bit(2, 11))
    assert pm.region_coords(region) == (5, 1) and index == 1


# =============================================================================
# ToT
# =============================================================================

def test_tot_closes_on_zero():
    bench = Bench(latency=16)
    hit = pixel(0, 0, 0)
    for _ in range(3):
        bench.crossing([hit])
    bench.idle(13)
    bench.crossing(trig=1)
    event = bench.events[0]
    assert event.records == [record_word(0, 1, [3, 0, 0, 0])]


def test_tot_cap_and_rearm():
    bench = Bench(latency=40)
    hit = pixel(2, 3, 1)
    for _ in range(20):
        bench.crossing([hit])
    bench.crossing()
    bench.crossing([hit])
    bench.crossing([hit])
    # first hit started at crossing 0, the second at 21
    bench.idle(40 - 23)
    bench.crossing(trig=1)
    bench.idle(20)
    bench.crossing(trig=1)
    first, second = bench.events
    assert first.records == [record_word(region_of(2, 3), 0b0010, [0, 15, 0, 0])]
    assert second.records == [record_word(region_of(2, 3), 0b0010, [0, 2, 0, 0])]
    assert first.flags == 0 and second.flags == 0


def test_no_start_while_held_high():
    bench = Bench(latency=16)
    hit = pixel(1, 1, 2)
    for _ in range(30):
        bench.crossing([hit])
    bench.idle(2)
    # crossing 15 would start a hit if the pixel re-armed after its cap
    assert bench.model.totals['pixel_hits'] == 1


def test_tot_per_pixel():
    bench = Bench(latency=20)
    a, b = pixel(4, 4, 0), pixel(4, 4, 3)
    bench.crossing([a, b])
    bench.crossing([a, b])
    bench.crossing([a])
    bench.crossing([a])
    bench.idle(16)
    bench.crossing(trig=1)
    assert bench.events[0].records == [record_word(region_of(4, 4), 0b1001, [4, 0, 0, 2])]


# =============================================================================
# Slots
# =============================================================================

def test_lowest_free_slot_shared():
    bench = Bench(latency=16)
    region = region_of(7, 7)
    bench.crossing([pixel(7, 7, 0), pixel(7, 7, 2)])
    bench.crossing([pixel(7, 7, 1)])
    slots = bench.model.regions[region]
    assert slots[0].hit_map == 0b0101 and slots[1].hit_map == 0b0010
    assert slots[2:] == [None] * 6
    bench.idle(14)
    # slot 0 expires untriggered at this strobe, and the new hit takes it
    bench.crossing([pixel(7, 7, 3)])
    slots = bench.model.regions[region]
    assert slots[0].hit_map == 0b1000 and slots[1].hit_map == 0b0010


def fill_region(bench, col, row, count):
    """count hit starts in one region on consecutive crossings."""
    for k in range(count):
        bench.crossing([pixel(col, row, k % 4)] if (k // 4) % 2 == 0 else
                       [pixel(col, row, 3 - k % 4)])


def test_ninth_hit_lost():
    bench = Bench(latency=20)
    # four pixels on alternate crossings give a start every crossing
    starts = [[pixel(3, 3, 0), pixel(3, 3, 1)], [pixel(3, 3, 2), pixel(3, 3, 3)]]
    for k in range(9):
        bench.crossing(starts[k % 2])
    assert bench.model.totals['lost_regions'] == 1
    assert bench.model.totals['lost_pixels'] == 2
    assert bench.model.counters['hit_lost'] == 1
    assert bench.model.err & pm.ERR_HIT_LOST
    bench.idle(20 - 9)
    for _ in range(9):
        bench.crossing(trig=1)
    events = bench.events
    assert [len(event.records) for event in events] == [1] * 8 + [0]
    assert [event.flags for event in events] == [0] * 8 + [HIT_LOST]
    assert events[8].lost_pixels == 2
    assert events[0].records == [record_word(region_of(3, 3), 0b0011, [1, 1, 0, 0])]


def test_lost_pixel_starts_nothing_until_low():
    bench = Bench(latency=30)
    others = [pixel(0, 1, k) for k in range(4)]
    for k in range(8):
        bench.crossing([others[k % 2]] if k % 4 < 2 else [others[2 + k % 2]])
    lost = pixel(0, 1, 0)
    for _ in range(3):
        bench.crossing([lost])
    assert bench.model.totals['lost_pixels'] == 1
    # the lost hit is held open, so no start while it stays high
    assert bench.model.totals['pixel_hits'] == 9


def test_slot_hold_bounds():
    """A region filled while its triggered slot waits for the trailer."""
    early = Bench(latency=16, hold='early', drain=False)
    late = Bench(latency=16, hold='late', drain=False)
    for bench in (early, late):
        bench.crossing([pixel(9, 9, 0)])
        bench.idle(15)
        bench.crossing(trig=1)
        fill = [[pixel(9, 9, 1)], [pixel(9, 9, 2)]]
        for k in range(8):
            bench.crossing(fill[k % 2])
    assert early.model.totals['lost_regions'] == 0
    assert late.model.totals['lost_regions'] == 1


# =============================================================================
# Triggers
# =============================================================================

def test_ecr_with_trig():
    bench = Bench(latency=16)
    bench.idle(20)
    bench.crossing(trig=1)
    bench.crossing(trig=1)
    bench.crossing(trig=1, ecr=1)
    bench.crossing(trig=1)
    bench.crossing(ecr=1)
    bench.crossing(trig=1)
    assert [event.l1id for event in bench.events] == [0, 1, 0, 1, 0]


def test_refused_33rd_trigger():
    bench = Bench(latency=16, drain=False)
    bench.idle(20)
    for _ in range(33):
        bench.crossing(trig=1)
    assert len(bench.events) == 32
    assert bench.model.counters['trig'] == 33 and bench.model.counters['refused'] == 1
    assert bench.model.err & pm.ERR_TRIG_REFUSED
    assert [event.tag for event in bench.events] == list(range(32))
    bench.take(1)
    bench.crossing(trig=1)
    event = bench.events[32]
    assert event.tag == 0 and event.l1id == 33 and event.flags == TRIG_LOST


def fill_tags(bench, trailer_offset):
    """32 tags held, then a trailer taken trailer_offset cycles after the next strobe."""
    bench.idle(20)
    for _ in range(32):
        bench.crossing(trig=1)
    strobe = bench.cycle + 10
    bench.take(1, at=strobe + trailer_offset)
    bench.crossing(trig=1)
    bench.model.advance(strobe + 50)


def test_trailer_against_tag_limit():
    for offset, accepted in ((-2, True), (-1, True), (0, False), (3, False)):
        bench = Bench(latency=16, drain=False)
        fill_tags(bench, offset)
        assert (len(bench.events) == 33) == accepted


def test_refused_trigger_frees_slots():
    bench = Bench(latency=16, drain=False)
    for _ in range(32):
        bench.crossing(trig=1)
    bench.crossing([pixel(1, 0, 0)])
    bench.idle(15)
    bench.crossing(trig=1)
    assert len(bench.events) == 32
    assert bench.model.regions[region_of(1, 0)] == [None] * pm.SLOTS


def test_bcid_and_bcr():
    bench = Bench(latency=16)
    bench.idle(19)
    bench.crossing(bcr=1)
    bench.idle(15)
    bench.crossing(trig=1)
    bench.crossing(trig=1)
    # crossing 19 carried bcr, the triggered ones are crossings 19 and 20
    assert [event.bcid for event in bench.events] == [0, 1]


def test_trigger_before_latency_reads_empty_entry():
    bench = Bench(latency=100)
    bench.crossing([pixel(0, 0, 0)], bcr=1)
    bench.idle(10)
    bench.crossing(trig=1)
    event = bench.events[0]
    assert event.bcid == 0 and event.flags == 0 and not event.records
    assert event.crossing is None


def test_trig_en_clear():
    bench = Bench(latency=16, trig_en=False)
    bench.idle(20)
    bench.crossing(trig=1)
    assert not bench.events and bench.model.counters['trig'] == 0


# =============================================================================
# Readout order
# =============================================================================

def test_readout_order_across_columns_and_cores():
    bench = Bench(latency=16)
    # region (column, row): reader 1 core 0, reader 0 core 1, reader 0 core 0 index 5,
    # reader 0 core 0 index 2, reader 7 core 7 index 15
    regions = [(4, 0), (0, 4), (1, 1), (2, 0), (31, 31)]
    bench.crossing([pixel(col, row, 0) for col, row in regions])
    bench.idle(15)
    bench.crossing(trig=1)
    cols_rows = [(record >> 25, (record >> 20) & 0x1F) for record in bench.events[0].records]
    assert cols_rows == [(2, 0), (1, 1), (0, 4), (4, 0), (31, 31)]


def test_odd_count_words():
    bench = Bench(latency=16)
    bench.crossing([pixel(0, 0, 0), pixel(8, 0, 0), pixel(16, 0, 0)])
    bench.idle(15)
    bench.crossing(trig=1)
    words = bench.events[0].words
    assert len(words) == 4
    assert [word >> 62 for word in words] == [1, 2, 2, 3]
    assert words[2] & 0x7FFFFFFF == 0
    assert (words[0] >> 18) & 0x7FF == 3 and (words[3] >> 38) & 0x7FF == 3


def test_empty_event():
    bench = Bench(latency=16)
    bench.idle(20)
    bench.crossing(trig=1)
    words = bench.events[0].words
    assert words == [pm.header_word(0, 0, 4, 0, 0), pm.trailer_word(0, 0, 0, 0)]


def test_full_matrix_event():
    bench = Bench(latency=16)
    bench.crossing(range(pm.PIX_PIXELS))
    bench.idle(15)
    bench.crossing(trig=1)
    event = bench.events[0]
    assert len(event.records) == 1024 and len(event.words) == 514
    first = pm.decode_record(event.records[0])
    assert (first['col'], first['row'], first['hit_map']) == (0, 0, 0xF)
    # the last record of reader 0 is core row 7 region index 15
    assert pm.decode_record(event.records[127])['col'] == 3
    assert pm.decode_record(event.records[127])['row'] == 31


# =============================================================================
# Strobes
# =============================================================================

def test_early_strobe_ignored_and_late_applied():
    bench = Bench(latency=16)
    bench.idle(20)
    assert bench.crossing(gap=10) == 'applied'
    assert bench.crossing(trig=1, gap=4) == 'early'
    assert not bench.events and bench.model.err & pm.ERR_STROBE
    assert bench.crossing(gap=6) == 'applied'
    bench.crossing(trig=1)
    assert bench.events[0].flags == STROBE_ERR
    bench.crossing(trig=1)
    assert bench.events[1].flags == 0
    assert bench.crossing(trig=1, gap=12) == 'late'
    assert bench.events[2].flags == STROBE_ERR


def test_first_strobe_unchecked():
    model = pm.PixModel()
    model.reset(0)
    assert model.strobe(5) == 'applied'
    assert model.strobe(15) == 'applied'
    assert model.err == 0


# =============================================================================
# Registers, masks and injection
# =============================================================================

def test_register_write_in_strobe_cycle():
    bench = Bench(latency=16, enable=False)
    hit = pixel(6, 6, 0)
    strobe = bench.cycle + 10
    bench.model.strobe(strobe, [hit])
    # a write completing in the cycle of the strobe acts from the next one
    bench.model.apb_write(strobe, pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_TRIG_EN)
    bench.cycle = strobe
    bench.model.advance(strobe + 20)
    bench.crossing([])
    bench.crossing([hit])
    assert bench.model.totals['pixel_hits'] == 1


def test_enable_mask_and_closing():
    bench = Bench(latency=16)
    hit = pixel(10, 10, 0)
    bench.crossing([hit])
    bench.crossing([hit])
    bench.write(pm.MASK_ADDR, hit // 32)
    bench.write(pm.MASK_DATA, 0xFFFFFFFF & ~(1 << (hit % 32)))
    assert bench.model.mask_word == hit // 32 + 1
    bench.crossing([hit])
    bench.crossing([hit])
    bench.idle(12)
    bench.crossing(trig=1)
    assert bench.events[0].records == [record_word(region_of(10, 10), 1, [2, 0, 0, 0])]
    assert bench.model.totals['pixel_hits'] == 1


def test_disable_closes_open_hits():
    bench = Bench(latency=16)
    hit = pixel(11, 2, 2)
    bench.crossing([hit])
    bench.write(pm.CTRL, pm.CTRL_TRIG_EN)
    bench.crossing([hit])
    bench.write(pm.CTRL, pm.CTRL_TRIG_EN | pm.CTRL_ENABLE)
    bench.crossing([hit])
    bench.idle(13)
    bench.crossing(trig=1)
    bench.crossing()
    bench.crossing(trig=1)
    assert bench.events[0].records == [record_word(region_of(11, 2), 4, [0, 0, 1, 0])]
    assert bench.events[1].records == [record_word(region_of(11, 2), 4, [0, 0, 1, 0])]


def test_injection_with_trigger():
    bench = Bench(latency=16, trig_en=False)
    targets = [pixel(0, 0, 0), pixel(20, 20, 3)]
    for bit in targets:
        bench.write(pm.MASK_ADDR, pm.MASK_INJECT | bit // 32)
        bench.write(pm.MASK_DATA, 1 << (bit % 32))
    bench.write(pm.INJ_CTRL, 3 | pm.INJ_TRIG_BIT)
    bench.idle(20)
    assert bench.write(pm.INJ_CMD, 1) is False
    assert bench.write(pm.INJ_CMD, 1) is True
    bench.idle(17)
    assert len(bench.events) == 1
    event = bench.events[0]
    assert event.flags == INJECTED and event.bcid == 20
    assert event.records == [record_word(region_of(0, 0), 1, [3, 0, 0, 0]),
                             record_word(region_of(20, 20), 8, [0, 0, 0, 3])]
    assert bench.model.counters['trig'] == 1


def test_injection_restart_and_external_trigger():
    bench = Bench(latency=16)
    bit = pixel(5, 5, 1)
    bench.write(pm.MASK_ADDR, pm.MASK_INJECT | bit // 32)
    bench.write(pm.MASK_DATA, 1 << (bit % 32))
    bench.write(pm.INJ_CTRL, 4 | pm.INJ_TRIG_BIT)
    bench.idle(20)
    bench.write(pm.INJ_CMD, 1)
    bench.crossing()
    bench.crossing()
    bench.write(pm.INJ_CMD, 1)
    # the restart at crossing 22 runs the pulse through crossing 25
    bench.idle(14)
    bench.crossing(trig=1)
    assert len(bench.events) == 1
    first = bench.events[0]
    assert first.flags == INJECTED and first.bcid == 20
    assert first.records == [record_word(region_of(5, 5), 2, [0, 6, 0, 0])]
    bench.crossing()
    bench.crossing()
    assert len(bench.events) == 2
    second = bench.events[1]
    assert second.flags == INJECTED and second.bcid == 22 and not second.records
    assert bench.model.counters['trig'] == 2


def test_inj_cmd_in_start_strobe_cycle():
    bench = Bench(latency=16)
    bench.idle(2)
    assert bench.write(pm.INJ_CMD, 1) is False
    strobe = bench.cycle + 10
    bench.model.strobe(strobe)
    assert bench.model.apb_write(strobe, pm.INJ_CMD, 1) is True
    assert bench.model.apb_write(strobe + 1, pm.INJ_CMD, 1) is False
    assert bench.model.apb_write(strobe + 2, pm.INJ_CMD, 0) is True
    bench.model.strobe(strobe + 10)
    assert bench.model.apb_write(strobe + 10, pm.INJ_CMD, 0) is True
    assert bench.model.apb_write(strobe + 11, pm.INJ_CMD, 0) is False


def test_datasheet_example():
    bench = Bench(latency=100)
    bench.idle(200)
    a, b, c = pixel_bit(0, 0), pixel_bit(13, 42), pixel_bit(12, 43)
    for k in range(20):
        bench.crossing([a, b, c] if k == 0 else [b, c] if k < 3 else [c])
    bench.idle(80)
    bench.crossing(trig=1)
    assert bench.events[0].words == [0x4000_0019_0008_0000, 0xA000_8000_EA66_03F0,
                                     0xC000_0080_0000_0000]


def test_register_refusals():
    model = pm.PixModel()
    model.reset(0)
    assert model.apb_write(100, pm.LATENCY, 15) is True
    assert model.apb_write(101, pm.LATENCY, 512) is True
    assert model.apb_write(102, pm.LATENCY, 0x10010) is True
    assert model.apb_write(103, pm.LATENCY, 16) is False and model.latency == 16
    assert model.apb_write(104, pm.ID, 0) is True
    assert model.apb_write(105, pm.CTRL, 1, strb=0x7) is True
    assert model.apb_write(106, 0x40, 0) is True
    assert model.apb_write(107, pm.INJ_CTRL, 0x100) is True
    assert model.apb_write(108, pm.CTRL, 1) is False
    assert model.apb_write(109, pm.LATENCY, 20) is True
    assert model.apb_read(110, pm.INJ_CMD) == (True, None)
    assert model.apb_read(111, pm.ID) == (False, pm.ID_VALUE)
    assert model.apb_read(112, pm.CNT_TRIG) == (False, 0)


def test_mask_window_and_err():
    model = pm.PixModel()
    model.reset(0)
    model.apb_write(100, pm.MASK_ADDR, pm.MASK_INJECT | 127)
    model.apb_write(101, pm.MASK_DATA, 0x8000_0001)
    assert model.apb_read(102, pm.MASK_ADDR) == (False, pm.MASK_INJECT)
    model.apb_write(103, pm.MASK_ADDR, pm.MASK_INJECT | 127)
    assert model.apb_read(104, pm.MASK_DATA) == (False, 0x8000_0001)
    assert model.apb_read(105, pm.MASK_DATA) == (False, 0)
    assert model.inject_mask == (0x8000_0001 << (32 * 127))
    model.apb_write(106, pm.MASK_ADDR, 3)
    assert model.apb_write(106, pm.INJ_CMD, 0) is False
    assert model.apb_read(107, pm.MASK_DATA) == (False, 0xFFFF_FFFF)
    assert model.apb_write(108, pm.MASK_DATA, 0, strb=0x3) is True
    assert model.mask_word == 4
    model.err = pm.ERR_STROBE | pm.ERR_HIT_LOST
    model.apb_write(109, pm.ERR, pm.ERR_STROBE | pm.ERR_TRIG_REFUSED)
    assert model.err == pm.ERR_HIT_LOST
