# =============================================================================
# vmt_env.py
# Top-level testbench components and environment
# =============================================================================

import os
import random
import sys
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', 'model'))

import vmt_geometry  # noqa: E402
from vmt_model import (VmtModel, word_text, unpack_decision, RESYNC, TIMEOUT, BUSY,  # noqa: E402
                       MISSING, LATE, MISMATCH, SYNC, OVERFLOW, REJECTING)
from vmt_regmap import RegMap  # noqa: E402
from vmt_traffic import Traffic  # noqa: E402
from vmt_links import FrontEnd, LaneDriver, Responder  # noqa: E402

PERIOD_NS = 2.5
NUM_REQ_LANES = 8

# A fault can stall a test for good, for example on an APB transfer that never
# completes, so every test fails once it runs past its own length. That length
# is an allowance for bring-up and directed steps plus three times the cycles of
# the crossings the test asks for through crossings_param.
WATCHDOG_BASE       = 100000
WATCHDOG_PER_XING   = 30
WATCHDOG_STEP       = 1000
_watch = {'env': None, 'crossings': 0}


def value_of(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


# =============================================================================
# APB4 master
# =============================================================================

class ApbDriver:
    def __init__(self):
        self.queue = deque()
        self.current = None
        self.phase = 'idle'
        self.selected = True
        self.driven = {}

    def _set(self, dut, name, value):
        # pins keep their value between transfers, so only changes are written
        if self.driven.get(name) != value:
            getattr(dut, name).value = value
            self.driven[name] = value

    def submit(self, write, addr, data=0, check=True, strb=0xF):
        done = cocotb.triggers.Event()
        item = {'write': write, 'addr': addr, 'data': data, 'done': done, 'check': check,
                'strb': strb}
        self.queue.append(item)
        return item

    def drive(self, dut, cycle=None):
        if self.phase == 'idle' and self.queue:
            self.current = self.queue.popleft()
            self.phase = 'setup'
            item = self.current
            item['setup'] = cycle
            self._set(dut, 'psel', 1)
            self._set(dut, 'penable', 0)
            self._set(dut, 'pwrite', int(item['write']))
            self._set(dut, 'paddr', item['addr'])
            self._set(dut, 'pwdata', item['data'] if item['write'] else 0)
            self._set(dut, 'pstrb', item.get('strb', 0xF) if item['write'] else 0)
            self._set(dut, 'pprot', item.get('prot', 0))
        elif self.phase == 'setup':
            self.phase = 'access'
            self._set(dut, 'penable', 1)
        elif self.phase == 'idle' and self.selected:
            self._set(dut, 'psel', 0)
            self._set(dut, 'penable', 0)
        self.selected = self.phase != 'idle'

    def sample(self, dut):
        """Returns the finished transfer in this cycle, if any."""
        if self.phase != 'access':
            return None
        if value_of(dut.pready) != 1:
            return None
        item = self.current
        item['rdata'] = value_of(dut.prdata)
        item['slverr'] = value_of(dut.pslverr)
        self.phase = 'idle'
        self.current = None
        return item

    def abort(self):
        self.current = None
        self.phase = 'idle'


# =============================================================================
# Environment
# =============================================================================

class Env:
    def __init__(self, dut, seed, geometry=None, traffic_plan=None, restart_id=0, skew=140,
                 jitter=2, round_trip=24, spread=8, backpressure=0.0, reply_gap=0.0, loose=False,
                 phases=None, loose_rule=None, margin=0):
        self.dut = dut
        self.seed = seed
        self.log = dut._log
        self.regs = RegMap()
        self.geom = geometry or vmt_geometry.generate(random.Random(seed))
        self.traffic = Traffic(self.geom, seed, traffic_plan)
        self.front_end = FrontEnd(first_id=0, restart_id=restart_id)
        self.lanes = LaneDriver(self.traffic, self.front_end, seed + 1, base=0, skew=skew,
                                jitter=jitter, phases=phases)
        self.responder = Responder(self.traffic, self.lanes, seed + 2, round_trip=round_trip,
                                   spread=spread, backpressure=backpressure, gap=reply_gap)
        self.apb = ApbDriver()
        self.model = VmtModel(self.geom, log=self._model_log)
        self.model.loose = loose
        self.model.loose_rule = loose_rule
        self.model.margin = margin
        self.cycle = 0
        self.in_reset = True
        self.errors = []
        self.words = []
        self.last_word = None
        self.stats = {'words': 0, 'rejected': 0, 'timeout': 0, 'busy': 0, 'sync': 0,
                      'overflow': 0, 'missing': 0, 'mismatch': 0, 'late': 0, 'resync': 0,
                      'decisions': 0, 'alternative': 0, 'candidates': 0, 'tracks': 0}
        self.word_hooks = []
        self.margins = []
        self.cycle_hooks = []
        self.verbose_model = False
        self.max_errors = 20
        self._sec_driven = False
        self._rep_driven = False
        self.rst_value = 0
        self.pending_reset = None
        self.reset_cycles = 0
        self._ready_driven = None
        self.check_irq = False
        self.irq_checks = 0
        self.irq_levels = {}
        self.dec_valid_pin = dut.dec_valid
        self.req_valid_pin = dut.req_valid
        self.watch_crossings = _watch['crossings']
        _watch['crossings'] = 0
        _watch['env'] = self

    def _model_log(self, text):
        if self.verbose_model:
            self.log.info(text)

    def error(self, text):
        self.errors.append('cycle %d: %s' % (self.cycle, text))
        if len(self.errors) <= self.max_errors:
            self.log.error('cycle %d: %s' % (self.cycle, text))

    # =========================================================================
    # Start and reset
    # =========================================================================
    async def start(self, reset_cycles=8, settle=8):
        dut = self.dut
        Clock(dut.clk, PERIOD_NS, unit='ns', impl='gpi').start()
        dut.rst_n.value = 0
        self.rst_value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.sec_valid.value = 0
        dut.sec_data.value = 0
        dut.req_ready.value = 0
        dut.rep_valid.value = 0
        dut.rep_data.value = 0
        await FallingEdge(dut.clk)
        cocotb.start_soon(self._run())
        cocotb.start_soon(self._watchdog())
        await self.cycles(reset_cycles)
        self.release_reset()
        await self.cycles(settle)

    def assert_reset(self):
        self.pending_reset = 0

    def release_reset(self):
        self.pending_reset = 1

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def until(self, cycle):
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk)

    # =========================================================================
    # Cycle watchdog
    # =========================================================================
    def cycle_bound(self):
        return WATCHDOG_BASE + WATCHDOG_PER_XING * self.watch_crossings

    async def _watchdog(self):
        try:
            while self.cycle <= self.cycle_bound():
                await Timer(WATCHDOG_STEP * PERIOD_NS, unit='ns')
            raise AssertionError('cycle watchdog: test still running after %d cycles'
                                 % self.cycle_bound())
        finally:
            if _watch['env'] is self:
                _watch['env'] = None

    # =========================================================================
    # Cycle loop
    # =========================================================================
    async def _run(self):
        dut = self.dut
        clock_fall = FallingEdge(dut.clk)
        read_only = ReadOnly()
        sec_valid = dut.sec_valid
        sec_data = dut.sec_data
        req_ready = dut.req_ready
        rep_valid_pin = dut.rep_valid
        rep_data_pin = dut.rep_data
        lanes = self.lanes
        responder = self.responder
        while True:
            self.cycle += 1
            cycle = self.cycle
            if self.cycle_hooks:
                for hook in list(self.cycle_hooks):
                    hook(cycle)

            # reset pin
            if self.pending_reset is not None:
                dut.rst_n.value = self.pending_reset
                self.rst_value = self.pending_reset
                if self.pending_reset == 0:
                    self.model.reset(cycle)
                    responder.flush()
                    self.apb.abort()
                    self.last_word = None
                self.pending_reset = None
            in_reset = self.rst_value == 0

            # section lanes
            words = lanes.words(cycle)
            if words and not in_reset:
                valid = 0
                data = 0
                for lane, word in words.items():
                    valid |= 1 << lane
                    data |= word << (18 * lane)
                sec_valid.value = valid
                sec_data.value = data
                self._sec_driven = True
            elif self._sec_driven:
                sec_valid.value = 0
                self._sec_driven = False
            responder.update_ring(cycle)

            # request ready and replies
            ready = responder.ready(cycle)
            if ready != self._ready_driven:
                req_ready.value = ready
                self._ready_driven = ready
            if in_reset:
                rep_valid, rep_data = 0, 0
            else:
                rep_valid, rep_data = responder.drive(cycle)
            if rep_valid or self._rep_driven:
                rep_valid_pin.value = rep_valid
                rep_data_pin.value = rep_data
                self._rep_driven = bool(rep_valid)

            self.apb.drive(dut, cycle)

            await read_only
            self._sample(cycle, words if not in_reset else {}, rep_valid, rep_data, ready, in_reset)
            await clock_fall

    def _sample(self, cycle, words, rep_valid, rep_data, ready, in_reset):
        dut = self.dut
        model = self.model
        dec_valid = value_of(self.dec_valid_pin)
        req_valid = value_of(self.req_valid_pin)

        if in_reset:
            self.reset_cycles += 1
            # the asynchronous reset needs one edge to reach flops that start at random
            if self.reset_cycles > 2 and (dec_valid or req_valid or value_of(dut.irq)
                                          or value_of(dut.pready)):
                self.error('output active in reset: dec_valid %s req_valid %s irq %s pready %s'
                           % (dec_valid, req_valid, value_of(dut.irq), value_of(dut.pready)))
            return
        self.reset_cycles = 0
        if dec_valid is None or req_valid is None:
            self.error('unknown dec_valid or req_valid')
            return

        for lane, word in words.items():
            model.lane_word(lane, word)
        if rep_valid:
            for lane in range(NUM_REQ_LANES):
                if (rep_valid >> lane) & 1:
                    model.reply_beat(lane, (rep_data >> (32 * lane)) & 0xFFFFFFFF)

        taken = []
        if req_valid:
            # only lanes with req_valid are read, since an idle lane's data may be unknown
            req_bits = str(dut.req_data.value)
            for lane in range(NUM_REQ_LANES):
                if (req_valid >> lane) & 1:
                    end = len(req_bits) - 16 * lane
                    try:
                        word = int(req_bits[end - 16:end], 2)
                    except ValueError:
                        self.error('unknown req_data on lane %d with req_valid' % lane)
                        word = 0
                    if (ready >> lane) & 1:
                        model.request_taken(lane, word)
                        taken.append((lane, word))
                    else:
                        model.request_presented(lane, word)

        done = self.apb.sample(dut)
        if done is not None:
            model.cycle = cycle
            if done['write'] and done['strb'] != 0xF:
                slverr, rdata = True, None
            else:
                slverr, rdata = model.apb_access(done['write'], done['addr'], done['data'],
                                                 done['setup'])
            done['expected'] = (slverr, rdata)
            done['cycle'] = cycle
            if done['check']:
                if slverr is not None and bool(done['slverr']) != bool(slverr):
                    self.error('APB %s 0x%04x: pslverr %s, expected %s'
                               % ('write' if done['write'] else 'read', done['addr'],
                                  done['slverr'], int(slverr)))
                if (not done['write'] and rdata is not None and not slverr
                        and not read_matches(done['rdata'], rdata)):
                    self.error('APB read 0x%04x: 0x%08x, expected %s'
                               % (done['addr'], done['rdata'] or 0, expected_text(rdata)))
            done['done'].set()

        if self.check_irq:
            levels = model.irq_choices(cycle)
            level = value_of(dut.irq)
            if levels is not None:
                self.irq_checks += 1
                self.irq_levels[level] = self.irq_levels.get(level, 0) + 1
                if level not in levels:
                    self.error('irq %s, expected %s' % (level, ' or '.join(map(str, sorted(levels)))))

        released = model.step(cycle)
        for text in model.errors:
            self.error(text)
        model.errors = []

        for lane, word in taken:
            self.responder.taken(lane, word, cycle)

        dut_word = value_of(dut.dec_data) if dec_valid else None
        if dec_valid and dut_word is None:
            self.error('dec_valid with unknown dec_data')
        self._score(cycle, dut_word if dec_valid else None, released)

    # =========================================================================
    # Scoreboard
    # =========================================================================
    def _score(self, cycle, dut_word, released):
        expected = released[0] if released else None
        if len(released) > 1:
            self.error('model releases %d words in one cycle' % len(released))
        if dut_word is not None:
            self._order(dut_word)
        if expected is None:
            if dut_word is not None:
                self.error('unexpected word %s' % word_text(dut_word))
            return
        if dut_word is None:
            self.error('missing word, expected %s (t=%d)' % (word_text(expected.word), expected.t))
            return
        self.words.append((cycle, dut_word, expected))
        fields = unpack_decision(dut_word)
        flags = fields['flags']
        if dut_word in (expected.word,) + tuple(expected.alternatives):
            self.model.resolve_word(expected, dut_word)
        else:
            self.model.resolve_word(expected, expected.word)
        if dut_word == expected.word:
            pass
        elif dut_word in expected.alternatives:
            self.stats['alternative'] += 1
            self.margins.append(expected.deadline - expected.last_reply)
        else:
            self.error('word %s, expected %s (t=%d, n=%d, last reply %d, d=%d)'
                       % (word_text(dut_word), word_text(expected.word), expected.t, expected.n,
                          expected.last_reply, expected.deadline))
        self.stats['words'] += 1
        self.stats['candidates'] += expected.n
        self.stats['tracks'] += expected.ntracks
        self.stats['decisions'] += fields['decision']
        for name, bit in (('timeout', TIMEOUT), ('busy', BUSY), ('sync', SYNC),
                          ('overflow', OVERFLOW), ('missing', MISSING), ('mismatch', MISMATCH),
                          ('late', LATE), ('resync', RESYNC)):
            if (flags >> bit) & 1:
                self.stats[name] += 1
        if flags & REJECTING:
            self.stats['rejected'] += 1
        for hook in self.word_hooks:
            hook(cycle, dut_word, expected)

    def _order(self, word):
        fields = unpack_decision(word)
        if self.last_word is not None:
            previous = unpack_decision(self.last_word)
            if fields['id'] != (previous['id'] + 1) % 128 and not (fields['flags'] >> RESYNC) & 1:
                self.error('identifier %d follows %d without RESYNC' % (fields['id'], previous['id']))
        self.last_word = word

    # =========================================================================
    # APB access
    # =========================================================================
    async def write(self, addr, data, check=True):
        item = self.apb.submit(True, addr, data, check)
        await item['done'].wait()
        return item

    async def read(self, addr, check=True):
        item = self.apb.submit(False, addr, 0, check)
        await item['done'].wait()
        return item['rdata']

    async def write_expect(self, addr, data, slverr):
        item = await self.write(addr, data, check=False)
        if bool(item['slverr']) != bool(slverr):
            self.error('APB write 0x%04x: pslverr %s, expected %d' % (addr, item['slverr'], slverr))
        return item

    async def program_tables(self):
        regs = self.regs
        for s in range(224):
            await self.write(regs.GEO(s), self.geom.geo_word(s))
        for s in range(224):
            for w, word in enumerate(self.geom.nbr_words(s)):
                await self.write(regs.NBR(s, w), word)
        for side in range(3):
            for s in range(224):
                await self.write(regs.M1WIN(side, s), self.geom.m1win_word(256 * side + s))

    async def program_pt(self, table):
        for a in range(1024):
            word = 0
            for k in range(4):
                word |= (table[4 * a + k] & 0xFF) << (8 * k)
            await self.write(self.regs.PT(a), word)

    async def commit(self, **fields):
        regs = self.regs
        for name, value in fields.items():
            await self.write(getattr(regs, name.upper()), value)
        return await self.write(regs.CTRL, self.ctrl_value(commit=True))

    def ctrl_value(self, enable=None, commit=False, swap=False, freeze=None):
        enable = self.model.enable if enable is None else enable
        freeze = self.model.freeze if freeze is None else freeze
        return (int(enable) | (int(commit) << 1) | (int(swap) << 2) | (int(freeze) << 3))

    async def lut_swap(self):
        return await self.write(self.regs.CTRL, self.ctrl_value(swap=True))

    async def enable(self, on=True):
        return await self.write(self.regs.CTRL, self.ctrl_value(enable=on))

    async def wait_commit_applied(self, limit=20000):
        for _ in range(limit):
            if self.model.commit_at is None and self.model.lut_swap_at is None:
                return
            await self.cycles(1)
        self.error('commit never applied in the model')

    async def setup(self, pt_table=None, **bank):
        """Tables, pT table, shadow bank and enable."""
        await self.program_tables()
        table = pt_table or random_pt_table(random.Random(self.seed + 7))
        await self.program_pt(table)
        await self.lut_swap()
        fields = {'restart_id': self.front_end.restart_id}
        fields.update(bank)
        await self.commit(**fields)
        await self.wait_commit_applied()
        self.pt_table = table

    async def enable_when_quiet(self):
        """Sets ENABLE at a cycle where no lane marker is within a few cycles."""
        while True:
            if self._quiet(self.cycle + 1, 6):
                break
            await self.cycles(1)
        await self.enable(True)

    def _quiet(self, cycle, margin):
        for c in range(cycle - margin, cycle + 3 + margin):
            slot = self.lanes.schedule.get(c, {})
            for word in slot.values():
                if (word >> 17) & 1:
                    return False
        return True

    async def drain_standby_lut(self, limit=4000):
        model = self.model
        for _ in range(limit):
            if not model._standby_busy('lut_bank', 1 - model.lut_active, self.cycle):
                return
            await self.cycles(1)
        self.error('standby pT bank never drained')

    async def drain(self, limit=2000):
        for _ in range(limit):
            if self.model.outstanding() == 0:
                return
            await self.cycles(1)
        self.error('%d crossings never released' % self.model.outstanding())

    async def wait_first_word(self, limit=3000):
        start = self.stats['words']
        for _ in range(limit):
            if self.stats['words'] > start:
                return
            await self.cycles(1)
        self.error('no word within %d cycles of enable' % limit)

    async def wait_resync(self, limit=4000):
        start = self.stats['resync']
        for _ in range(limit):
            if self.stats['resync'] > start:
                return
            await self.cycles(1)
        self.error('no RESYNC word within %d cycles' % limit)

    async def wait_words(self, count, limit=None):
        target = self.stats['words'] + count
        limit = limit or 20 * count + 4000
        for _ in range(limit):
            if self.stats['words'] >= target:
                return
            await self.cycles(1)
        self.error('only %d of %d words arrived' % (self.stats['words'] - target + count, count))

    # =========================================================================
    # Spy rows
    # =========================================================================
    async def check_output_spy(self, rows=None):
        """Freezes the spy, then compares output rows with the model."""
        await self.write(self.regs.CTRL, self.ctrl_value(freeze=True))
        for _ in range(600):
            status = await self.read(self.regs.STATUS, check=False)
            if status is not None and status & self.regs.STATUS_SPY_FROZEN:
                break
            await self.cycles(8)
        else:
            self.error('SPY_FROZEN never set')
        checked = 0
        dispatched = 0
        for row, crossing in sorted(self.model.spy_out.items()):
            if rows is not None and row not in rows:
                continue
            await self.write(self.regs.SPY_CMD, self.regs.SPY_CMD_OUTPUT | row)
            low = await self.read(self.regs.SPY_BUF(0), check=False)
            high = await self.read(self.regs.SPY_BUF(1), check=False)
            if low != crossing.word and low not in crossing.alternatives:
                self.error('spy row %d word %s, expected %s'
                           % (row, word_text(low or 0), word_text(crossing.word)))
            if not crossing.timed_out and low == crossing.word:
                count = high & 0xFFFF
                received = (high >> 16) & 0xF
                if count != crossing.count_word:
                    self.error('spy row %d count word 0x%04x, expected 0x%04x'
                               % (row, count, crossing.count_word))
                if received != crossing.results_received:
                    self.error('spy row %d results %d, expected %d'
                               % (row, received, crossing.results_received))
                dispatched += crossing.n
            checked += 1
        return checked, dispatched

    async def check_input_spy(self, rows):
        """Compares input rows of a frozen spy with the crossings the model recorded."""
        checked = 0
        for row in rows:
            crossing = self.model.spy_in_rows.get(row)
            if crossing is None:
                continue
            await self.write(self.regs.SPY_CMD, row)
            value = 0
            for k in range(self.regs.SPY_IN_WORDS):
                word = await self.read(self.regs.SPY_BUF(k), check=False)
                value |= (word or 0) << (32 * k)
            hits = value & ((1 << 896) - 1)
            ident = (value >> 896) & 0x7F
            sync = (value >> 903) & 1
            resync = (value >> 904) & 1
            if (hits, ident, sync, resync) != (crossing.hits, crossing.ident, int(crossing.sync),
                                               int(crossing.resync)):
                self.error('input spy row %d: id %d sync %d resync %d hits %s, expected id %d '
                           'sync %d resync %d hits %s'
                           % (row, ident, sync, resync, hits == crossing.hits, crossing.ident,
                              crossing.sync, crossing.resync, True))
            checked += 1
        return checked

    async def check_counters(self):
        """Event counters against the words seen since reset and the model's events."""
        regs = self.regs

        # the datasheet gives no update cycle for counters, so let the last word settle
        await self.cycles(16)
        flags = [0] * 8
        for _, word, _ in self.words:
            for bit in range(8):
                flags[bit] += (word >> (24 + bit)) & 1
        expected = [(regs.CNT_WORDS, 'CNT_WORDS', len(self.words)),
                    (regs.CNT_LOST, 'CNT_LOST', self.model.counters['lost']),
                    (regs.CNT_RECOVERY, 'CNT_RECOVERY', self.model.counters['recovery']),
                    (regs.CNT_LATE, 'CNT_LATE', self.model.counters['late'])]
        expected += [(regs.CNT_FLAG(bit), 'CNT_FLAG%d' % bit, flags[bit]) for bit in range(8)]
        for addr, name, value in expected:
            read = await self.read(addr, check=False)
            if read != value:
                self.error('%s reads %s, expected %d' % (name, read, value))

    def report(self):
        self.log.info('cycles %d stats %s' % (self.cycle, self.stats))
        if self.margins:
            self.log.info('accepted rejections: cycles from last reply to deadline min %d max %d'
                          % (min(self.margins), max(self.margins)))

    def assert_clean(self):
        self.report()
        assert not self.errors, '%d errors, first: %s' % (len(self.errors), self.errors[0])


def read_matches(value, expected):
    if isinstance(expected, frozenset):
        return value in expected
    return value == expected


def expected_text(expected):
    if isinstance(expected, frozenset):
        return ' or '.join('0x%08x' % v for v in sorted(expected)[:4]) + (
            ' ...' if len(expected) > 4 else '')
    return '0x%08x' % expected


def crossings_param(default):
    crossings = int(os.environ.get('VMT_XINGS', default))
    if _watch['env'] is not None:
        _watch['env'].watch_crossings += crossings
    else:
        _watch['crossings'] += crossings
    return crossings


async def bring_up(dut, seed, bank=None, half=0, pt_table=None, **env_options):
    """Reset, program every table and bank, and enable the links."""
    env = Env(dut, seed, **env_options)
    await env.start()
    if half:
        await env.write(env.regs.HALF, half)
    await env.setup(pt_table=pt_table, **(bank or {}))
    await env.enable_when_quiet()
    await env.wait_first_word()
    return env


def random_pt_table(rng):
    return [rng.randrange(256) for _ in range(4096)]
