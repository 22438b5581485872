# =============================================================================
# vmt_gather_model.py
# Reply pairing, fan-out and reply errors of the gatherer
# =============================================================================

NUM_SLOTS = 24
PAIRED_LANES = 5


class Slot:
    def __init__(self, number, order, fields, half):
        self.number = number
        self.order = order
        self.id = fields['id']
        self.bank = fields['bank']
        self.lut_bank = fields['lut_bank']
        self.geo = list(fields['geo'])
        self.m1_valid = fields['m1_valid']
        self.pads = {}
        self.complete_cycle = None
        # (lane, sector address) -> position, positions 0-3 M1, 4-7 M2 to M5
        self.wants = {}
        for j in range(4):
            if (self.m1_valid >> j) & 1:
                self.wants[(fields['m1_lane'][j], (half << 8) | fields['sector'][j])] = j
        for k in range(4, 8):
            self.wants[(k, (half << 8) | fields['sector'][k])] = k

    def waiting(self):
        return len(self.pads) < len(self.wants)

    def engine_fields(self):
        """eng_cand_t fields, with unused M1 positions left out."""
        m1_pads = [self.pads.get(j) for j in range(4)]
        return dict(id=self.id, bank=self.bank, lut_bank=self.lut_bank, m1_valid=self.m1_valid,
                    geo=[g if k >= 4 or (self.m1_valid >> k) & 1 else None
                         for k, g in enumerate(self.geo)],
                    m1_pads=[p if (self.m1_valid >> j) & 1 else None
                             for j, p in enumerate(m1_pads)],
                    m2_pads=self.pads.get(4), m3_pads=self.pads.get(5),
                    m4_pads=self.pads.get(6), m5_pads=self.pads.get(7))


class GatherModel:
    def __init__(self, half):
        self.half = half
        self.slots = {}
        self.low = [None] * PAIRED_LANES
        self.events = []

    # ------------------------------------------------------------------
    # Slots
    # ------------------------------------------------------------------
    def write(self, number, order, fields):
        assert number not in self.slots
        self.slots[number] = Slot(number, order, fields, self.half)

    def waiting(self, ident):
        return any(slot.id == ident and slot.waiting() for slot in self.slots.values())

    def abort(self, ident):
        gone = [n for n, slot in self.slots.items() if slot.id == ident]
        for n in gone:
            del self.slots[n]
        return gone

    def complete_slots(self):
        return [slot for slot in self.slots.values() if slot.complete_cycle is not None]

    def oldest_complete(self):
        done = self.complete_slots()
        return min(done, key=lambda slot: (slot.order, slot.number)) if done else None

    def take(self, number):
        return self.slots.pop(number)

    # ------------------------------------------------------------------
    # Replies
    # ------------------------------------------------------------------
    def beat(self, lane, ident, sector, pads, cycle, is_open):
        """One reply beat taken in this cycle; events are (kind, value, cycle)."""
        if lane >= PAIRED_LANES:
            self._reply(lane, ident, sector, pads, cycle, is_open)
            return
        low = self.low[lane]
        if low is None:
            self.low[lane] = (ident, sector, pads)
            return
        if low[0] == ident and low[1] == sector:
            self.low[lane] = None
            self._reply(lane, ident, sector, low[2] | (pads << 16), cycle, is_open)
            return
        if is_open(low[0]):
            self.events.append(('mismatch', low[0], cycle))
        else:
            self.events.append(('late', lane, cycle))
        self.low[lane] = (ident, sector, pads)

    def _reply(self, lane, ident, sector, pads, cycle, is_open):
        if not is_open(ident):
            self.events.append(('late', lane, cycle))
            return
        written = False
        for slot in self.slots.values():
            position = slot.wants.get((lane, sector))
            if slot.id == ident and position is not None and position not in slot.pads:
                slot.pads[position] = pads
                written = True
                if not slot.waiting():
                    slot.complete_cycle = cycle
        if not written:
            self.events.append(('mismatch', ident, cycle))

    def flags(self, cycle):
        """Mismatch and late vectors of the replies of one cycle."""
        mismatch = 0
        late = 0
        for kind, value, when in self.events:
            if when == cycle:
                if kind == 'mismatch':
                    mismatch |= 1 << value
                else:
                    late |= 1 << value
        return mismatch, late

    def forget(self, before):
        self.events = [event for event in self.events if event[2] >= before]
