# =============================================================================
# pix_env.py
# Pixel readout top-level testbench environment
# =============================================================================

import os
import random
import time
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge

import pix_model as pm
from pix_model import HEADER, HITS, TRAILER, HIT_LOST, PixBounds, word_text
from pix_traffic import SHAPES, HitTraffic, Ready, TriggerTraffic

PERIOD_NS = 2.5
XING      = pm.XING_CYCLES

# A fault can stall the output or the APB for good, so the cycle loop fails the
# test once no word is taken and no transfer completes for WATCHDOG_STALL
# cycles in which out_ready is high and the model still owes words, or an
# access is open. The longest honest stall is a full-matrix event waiting on
# its column reads, about 1,000 cycles.
WATCHDOG_STALL = 5000
WATCHDOG_BASE  = 100000
WATCHDOG_XING  = 3 * XING


def value_of(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


def bits_value(bits):
    value = 0
    for bit in bits:
        value |= 1 << bit
    return value


def crossings_param(default):
    """Crossings of a run, shortened only through PIX_XINGS for bring-up."""
    return int(os.environ.get('PIX_XINGS', default))


# =============================================================================
# APB4 master
# =============================================================================

class ApbDriver:
    def __init__(self, handles, rng, gap_share=0.0):
        self.h = handles
        self.rng = rng
        self.gap_share = gap_share
        self.queue = deque()
        self.current = None
        self.phase = 'idle'
        self.selected = True
        self.hold_until = 0

    def submit(self, write, addr, data=0, check=True, strb=0xF, at=None):
        item = {'write': bool(write), 'addr': addr, 'data': data, 'check': check, 'strb': strb,
                'done': Event(), 'waits': 0, 'at': at}
        self.queue.append(item)
        return item

    def drive(self, cycle):
        h = self.h
        if self.phase == 'access':
            return
        if self.phase == 'setup':
            self.phase = 'access'
            h['penable'].value = 1
            return
        item = self.queue[0] if self.queue else None
        start = item is not None and cycle >= self.hold_until
        if item is not None and item['at'] is not None:
            start = cycle >= item['at']
            if cycle > item['at']:
                item['late'] = True
        if start:
            self.queue.popleft()
            self.current = item
            self.phase = 'setup'
            item['setup'] = cycle
            h['psel'].value = 1
            h['penable'].value = 0
            h['pwrite'].value = int(item['write'])
            h['paddr'].value = item['addr']
            h['pwdata'].value = item['data'] if item['write'] else 0
            h['pstrb'].value = item['strb'] if item['write'] else 0
            self.selected = True
        elif self.selected:
            h['psel'].value = 0
            h['penable'].value = 0
            self.selected = False

    def finish(self, cycle):
        item = self.current
        self.current = None
        self.phase = 'idle'
        if self.gap_share and self.rng.random() < self.gap_share:
            self.hold_until = cycle + 1 + self.rng.randint(1, 6)
        return item

    def abort(self):
        if self.current is not None:
            self.current['aborted'] = True
            self.current['done'].set()
        self.current = None
        self.phase = 'idle'
        self.selected = True


# =============================================================================
# Environment
# =============================================================================

class Env:
    def __init__(self, dut, seed, traffic=None, triggers=None, ready=None, noise=True,
                 apb_gaps=0.3):
        self.dut = dut
        self.seed = seed
        self.log = dut._log
        self.rng = random.Random(seed)
        self.model = PixBounds()
        self.traffic = traffic
        self.triggers = triggers
        self.ready = ready or Ready(seed + 3)
        self.noise = noise
        names = ('clk', 'rst_n', 'psel', 'penable', 'pwrite', 'paddr', 'pwdata', 'pstrb', 'pprot',
                 'prdata', 'pready', 'pslverr', 'bx_strobe', 'pix_hit', 'trig', 'bcr', 'ecr',
                 'out_valid', 'out_ready', 'out_data', 'out_last', 'irq')
        self.h = {name: getattr(dut, name) for name in names}
        self.apb = ApbDriver(self.h, random.Random(seed + 4), apb_gaps)
        self.cycle = 0
        self.errors = []
        self.max_errors = 20
        self.cycle_hooks = []
        self.injecting = False
        self.trailers = 0

        # reset
        self.rst_value = 0
        self.pending_reset = None
        self.release_cycle = None
        self.sample_from = None
        self.reset_cycles = 0
        self.first_reset = True
        self.release_hook = None

        # strobes
        self.strobing = False
        self.next_strobe = None
        self.strobe_index = 0
        self.gaps = {}
        self.extra = {}
        self.source = self.random_crossing
        self.hits_on = traffic is not None
        self.triggers_on = triggers is not None
        self.strobe_high = False
        self.noise_high = False
        self.hit_value = 0
        self.strobes = []
        self.applied = 0

        # output
        self.ready_now = None
        self.held_word = None
        self.current = None
        self.done = deque()
        self.received = 0
        self.event_log = []
        self.word_cycles = []
        self.ready_log = []
        self.stall = 0
        self.cycle_limit = WATCHDOG_BASE
        self.stats = {'words': 0, 'events': 0, 'exact': 0, 'bound': 0, 'bad': 0, 'records': 0,
                      'flags': [0, 0, 0, 0], 'lost_in_triggered': 0, 'lost_flagged': 0,
                      'apb': 0, 'apb_waits': 0, 'cut_short': 0, 'injections': 0,
                      'bound_late': 0, 'bound_early': 0}
        self.wall_start = None
        self.cpu_start = None

    def error(self, text):
        self.errors.append('cycle %d: %s' % (self.cycle, text))
        if len(self.errors) <= self.max_errors:
            self.log.error('cycle %d: %s' % (self.cycle, text))

    # =========================================================================
    # Start and reset
    # =========================================================================
    async def start(self, reset_cycles=8, settle=6, strobe_phase=None):
        h = self.h
        h['rst_n'].value = 0
        for name in ('psel', 'penable', 'pwrite', 'paddr', 'pwdata', 'pstrb', 'pprot',
                     'bx_strobe', 'pix_hit', 'trig', 'bcr', 'ecr', 'out_ready'):
            h[name].value = 0
        Clock(h['clk'], PERIOD_NS, unit='ns').start()
        self.wall_start = time.time()
        self.cpu_start = time.process_time()
        cocotb.start_soon(self._run())
        await self.cycles(reset_cycles)
        self.release_reset()
        await self.cycles(settle)
        if strobe_phase is not None:
            self.start_strobes(self.cycle + strobe_phase)

    def assert_reset(self):
        self.pending_reset = 0

    def release_reset(self):
        self.pending_reset = 1

    async def cycles(self, count):
        falling = FallingEdge(self.h['clk'])
        for _ in range(count):
            await falling

    async def until(self, cycle):
        falling = FallingEdge(self.h['clk'])
        while self.cycle < cycle:
            await falling

    async def wait_for(self, condition, limit, what):
        falling = FallingEdge(self.h['clk'])
        for _ in range(limit):
            if condition():
                return True
            await falling
        self.error('%s not seen within %d cycles' % (what, limit))
        return False

    def start_strobes(self, cycle=None):
        self.strobing = True
        self.next_strobe = cycle if cycle is not None else self.cycle + 1

    # =========================================================================
    # Crossing inputs
    # =========================================================================
    def random_crossing(self, index):
        hits = self.traffic.next() if self.traffic is not None and self.hits_on else ()
        trig = self.triggers.next() if self.triggers is not None and self.triggers_on else 0
        return hits, trig, 0, 0

    # =========================================================================
    # Cycle loop
    # =========================================================================
    async def _run(self):
        falling = FallingEdge(self.h['clk'])
        while True:
            await falling
            self.cycle += 1
            self._step(self.cycle)

    def _step(self, cycle):
        h = self.h
        for hook in self.cycle_hooks:
            hook(cycle)

        # reset pin
        if self.pending_reset is not None:
            value = self.pending_reset
            self.pending_reset = None
            h['rst_n'].value = value
            if value == 0 and self.rst_value == 1:
                self._enter_reset(cycle)
            elif value == 1 and self.rst_value == 0:
                self.release_cycle = cycle
                self.sample_from = cycle + 2
                if self.release_hook is not None:
                    self.release_hook(cycle)
            self.rst_value = value
        in_reset = self.rst_value == 0

        if cycle > self.cycle_limit:
            raise AssertionError('cycle watchdog: test still running after %d cycles'
                                 % self.cycle_limit)

        self._drive_strobe(cycle, in_reset)

        if in_reset:
            self._in_reset(cycle)
            return

        progress = self._apb_step(cycle)
        progress = self._output(cycle) or progress

        model = self.model
        model.advance(cycle)
        if self.done:
            self._compare()

        # cycle watchdog
        if progress:
            self.stall = 0
        elif self.apb.phase == 'access' or (self.ready_now and self._owed()):
            self.stall += 1
            if self.stall > WATCHDOG_STALL:
                raise AssertionError(
                    'cycle watchdog: no word taken and no APB transfer completed for %d '
                    'cycles, %d events owed, APB %s' % (self.stall, self._owed(), self.apb.phase))

    def _owed(self):
        return len(self.model.events) - self.model.late.first_event - self.received

    # =========================================================================
    # Strobes
    # =========================================================================
    def _drive_strobe(self, cycle, in_reset):
        h = self.h
        inputs = None
        if self.strobing and cycle == self.next_strobe:
            inputs = self.source(self.strobe_index)
            gap = self.gaps.pop(self.strobe_index, XING)
            self.strobe_index += 1
            self.next_strobe = cycle + gap
        elif cycle in self.extra:
            inputs = self.extra.pop(cycle)
        if inputs is not None:
            hits, trig, bcr, ecr = inputs
            value = bits_value(hits)
            h['bx_strobe'].value = 1
            if value != self.hit_value:
                h['pix_hit'].value = value
                self.hit_value = value
            h['trig'].value = int(trig)
            h['bcr'].value = int(bcr)
            h['ecr'].value = int(ecr)
            self.strobe_high = True
            self.noise_high = bool(trig or bcr or ecr)
            if not in_reset and self.sample_from is not None and cycle >= self.sample_from:
                kind = self.model.strobe(cycle, hits, trig, bcr, ecr)
                self.strobes.append((cycle, kind))
                if kind != 'early':
                    self.applied += 1
            return
        if self.strobe_high:
            h['bx_strobe'].value = 0
            self.strobe_high = False
        # trig, bcr and ecr toggle between strobes, where they must be ignored
        if self.noise and self.rng.random() < 0.1:
            level = not self.noise_high
            for name in ('trig', 'bcr', 'ecr'):
                h[name].value = int(level and self.rng.random() < 0.5)
            self.noise_high = level
        elif self.noise_high and not self.noise:
            for name in ('trig', 'bcr', 'ecr'):
                h[name].value = 0
            self.noise_high = False

    # =========================================================================
    # Reset
    # =========================================================================
    def _enter_reset(self, cycle):
        self.model.reset(cycle)
        self.apb.abort()
        if self.current is not None:
            self.stats['cut_short'] += 1
        self.current = None
        self.held_word = None
        self.done.clear()
        self.received = 0
        self.first_reset = False
        self.reset_cycles = 0
        self.sample_from = None

    def _in_reset(self, cycle):
        h = self.h
        self.reset_cycles += 1

        # an access is held open in reset and must not complete
        h['psel'].value = 1
        h['penable'].value = int(cycle % 3 != 0)
        h['pwrite'].value = 0
        h['paddr'].value = pm.ID
        self.apb.selected = True
        ready = self.ready.next()
        if ready != self.ready_now:
            h['out_ready'].value = ready
            self.ready_now = ready

        # flops that start at random see the asynchronous reset at once, but
        # the first cycles of the run come before any edge
        if self.first_reset and self.reset_cycles <= 2:
            return

        # rst_n falls at this edge, and the outputs read here are still the
        # ones before it
        if self.reset_cycles == 1:
            return
        valid, pready, irq = value_of(h['out_valid']), value_of(h['pready']), value_of(h['irq'])
        if valid != 0 or pready != 0 or irq != 0:
            self.error('in reset: out_valid %s pready %s irq %s' % (valid, pready, irq))

    # =========================================================================
    # APB
    # =========================================================================
    def _apb_step(self, cycle):
        apb = self.apb
        apb.drive(cycle)
        if apb.phase != 'access':
            return False
        item = apb.current
        ready = value_of(self.h['pready'])
        if ready is None:
            self.error('unknown pready in an access phase')
            return False
        if not ready:
            item['waits'] += 1
            return False
        apb.finish(cycle)
        item['cycle'] = cycle
        item['slverr'] = value_of(self.h['pslverr'])
        item['rdata'] = value_of(self.h['prdata'])
        self.stats['apb'] += 1
        self.stats['apb_waits'] += item['waits']
        # wait states: none, two or one when set up in the first two cycles
        # after release, and up to 16 on a MASK_DATA read
        release = self.release_cycle if self.release_cycle is not None else -10
        waits = max(0, 2 - (item['setup'] - release))
        if not item['write'] and item['addr'] == pm.MASK_DATA:
            waits = None if item['waits'] <= 16 else 16
        if cycle < release + 3:
            self.error('APB transfer completed in cycle %d, before release + 3' % cycle)
        if waits is not None and item['waits'] != waits:
            self.error('%d wait states on %s 0x%02x set up in cycle %d, expected %d'
                       % (item['waits'], 'write' if item['write'] else 'read', item['addr'],
                          item['setup'], waits))
        if item['write']:
            expected = self.model.apb_write(cycle, item['addr'], item['data'], item['strb'],
                                            item['slverr'])
            item['expected'] = (expected, None)
        else:
            expected, data = self.model.apb_read(cycle, item['addr'])
            item['expected'] = (expected, data)
        kind = 'write' if item['write'] else 'read'
        if item['check']:
            slverr, data = item['expected']
            if item['slverr'] is None:
                self.error('unknown pslverr on %s 0x%02x' % (kind, item['addr']))
            elif slverr is not None and bool(item['slverr']) != bool(slverr):
                self.error('%s 0x%02x data 0x%x: pslverr %d, expected %d'
                           % (kind, item['addr'], item['data'], item['slverr'], slverr))
            if not item['write'] and data is not None and not slverr:
                if item['rdata'] != data:
                    self.error('read 0x%02x: %s, expected 0x%08x'
                               % (item['addr'], 'unknown' if item['rdata'] is None else
                                  '0x%08x' % item['rdata'], data))
        item['done'].set()
        return True

    async def access(self, write, addr, data=0, check=True, strb=0xF, at=None):
        item = self.apb.submit(write, addr, data, check, strb, at)
        await item['done'].wait()
        return item

    async def write(self, addr, data, check=True, strb=0xF, at=None):
        return await self.access(True, addr, data, check, strb, at)

    async def read(self, addr, check=True):
        return (await self.access(False, addr, 0, check))['rdata']

    async def write_expect(self, addr, data, slverr, strb=0xF):
        """A write whose pslverr the test states, checked against the model too."""
        item = await self.write(addr, data, check=False, strb=strb)
        if item.get('aborted'):
            return item
        if bool(item['slverr']) != bool(slverr):
            self.error('write 0x%02x <- 0x%x: pslverr %s, expected %d'
                       % (addr, data, item['slverr'], slverr))
        model = item['expected'][0]
        if model is not None and bool(model) != bool(slverr):
            self.error('model gives pslverr %d for write 0x%02x, the test %d'
                       % (model, addr, slverr))
        return item

    # =========================================================================
    # Output stream
    # =========================================================================
    def _output(self, cycle):
        h = self.h
        ready = self.ready.next()
        if ready != self.ready_now:
            h['out_ready'].value = ready
            self.ready_now = ready
            self.ready_log.append((cycle, ready))
        valid = value_of(h['out_valid'])
        if valid is None:
            self.error('unknown out_valid')
            return False
        held = self.held_word
        if not valid:
            if held is not None:
                self.error('out_valid fell before the word 0x%016x was taken' % held[0])
                self.held_word = None
            return False
        data = value_of(h['out_data'])
        last = value_of(h['out_last'])
        if data is None or last is None:
            self.error('unknown out_data or out_last with out_valid')
            data, last = data or 0, last or 0
        if held is not None and held != (data, last):
            self.error('word changed while out_ready was low: 0x%016x to 0x%016x'
                       % (held[0], data))
        if not ready:
            self.held_word = (data, last)
            return False
        self.held_word = None
        self._word(cycle, data, last)
        return True

    def _word(self, cycle, data, last):
        self.stats['words'] += 1
        self.word_cycles.append(cycle)
        kind = data >> 62
        if last != (kind == TRAILER):
            self.error('out_last %d with %s' % (last, word_text(data)))
        if kind == HEADER:
            if self.current is not None:
                self.error('header before the trailer of the event at %d' % self.current[1][0])
            self.current = ([data], [cycle])
        elif kind in (HITS, TRAILER):
            if self.current is None:
                self.error('%s outside an event' % word_text(data))
                if kind == TRAILER:
                    self._trailer(cycle)
                return
            self.current[0].append(data)
            self.current[1].append(cycle)
            if kind == TRAILER:
                self._trailer(cycle)
                self.done.append(self.current)
                self.current = None
        else:
            self.error('word of type 0: 0x%016x' % data)

    def _trailer(self, cycle):
        self.trailers += 1
        self.model.trailer_taken(cycle)

    # =========================================================================
    # Scoreboard
    # =========================================================================
    def _compare(self):
        model = self.model
        while self.done:
            index = model.late.first_event + self.received
            if index >= len(model.events):
                if not model.late.queue:
                    words, cycles = self.done.popleft()
                    self.error('event with no accepted trigger in the model: %s'
                               % word_text(words[0]))
                    self.received += 1
                    continue
                return
            words, cycles = self.done.popleft()
            self.received += 1
            self._judge(index, words, cycles)

    def _judge(self, index, words, cycles):
        model = self.model
        verdict = model.judge(index, words)

        # the lost hits of the bound that the event follows
        event = model.late.events[index]
        if verdict == 'bound' and words != event.words:
            event = model.early.events[index]
            self.stats['bound_early'] += 1
        elif verdict == 'bound':
            self.stats['bound_late'] += 1
        self.stats['events'] += 1
        self.stats['records'] += len(event.records)
        flags = words[0] & 0xF
        for bit in range(4):
            self.stats['flags'][bit] += (flags >> bit) & 1
        if event.lost_pixels:
            self.stats['lost_in_triggered'] += 1
            if flags & HIT_LOST:
                self.stats['lost_flagged'] += 1
            else:
                self.error('event %d lost %d pixel hits of its crossing without HIT_LOST'
                           % (index, event.lost_pixels))
        self.event_log.append((index, cycles[0], cycles[-1], len(words)))
        if verdict == 'exact':
            self.stats['exact'] += 1
            return
        if verdict == 'bound':
            self.stats['bound'] += 1
            return
        self.stats['bad'] += 1
        late, early = model.expected(index)
        lines = ['event %d (strobe %d, crossing %s) differs: %d words, expected %d'
                 % (index, event.cycle, event.crossing, len(words), len(late))]
        for k in range(max(len(words), len(late))):
            seen = words[k] if k < len(words) else None
            want = late[k] if k < len(late) else None
            if seen != want:
                lines.append('  word %d seen %s, expected %s'
                             % (k, word_text(seen) if seen is not None else 'none',
                                word_text(want) if want is not None else 'none'))
            if len(lines) > 6:
                break
        if early != late:
            lines.append('  (the early slot-hold bound predicts another event too)')
        self.error('\n'.join(lines))

    def scripted(self, hits=None, trig=(), bcr=(), ecr=(), background=True):
        """Crossing inputs by strobe index over the background traffic."""
        hits = {} if hits is None else hits

        def source(index):
            base = self.random_crossing(index) if background else ((), 0, 0, 0)
            bits = list(base[0]) + list(hits.get(index, ()))
            return (bits, int(index in trig or bool(base[1])), int(index in bcr),
                    int(index in ecr))
        self.source = source

    # =========================================================================
    # Traffic control
    # =========================================================================
    async def crossings(self, count):
        """Waits for count more regular strobes."""
        target = self.strobe_index + count
        falling = FallingEdge(self.h['clk'])
        while self.strobe_index < target:
            await falling

    async def drain(self, limit=None, idle=False):
        """Stops hits and triggers, raises out_ready and waits until every event
        is out and the counters have settled."""
        self.hits_on = False
        self.triggers_on = False
        self.injecting = False
        self.ready.set(level=1)
        limit = limit or 20000 + 1100 * max(1, self._owed())
        await self.cycles(4 * XING)
        await self.wait_for(lambda: not self._owed() and not self.done and self.current is None
                            and not self.model.late.queue, limit, 'drained output')
        await self.cycles(pm.SETTLE_CYCLES + 2)
        if idle:
            latency = self.model.late.latency
            await self.cycles(XING * (latency + 2))

    async def configure(self, latency=None, enable=True, trig_en=True, inj_width=None,
                        inj_trig=None):
        if latency is not None:
            await self.write_expect(pm.LATENCY, latency, 0)
        if inj_width is not None or inj_trig is not None:
            value = (inj_width or 1) | (pm.INJ_TRIG_BIT if inj_trig else 0)
            await self.write(pm.INJ_CTRL, value)
        ctrl = (pm.CTRL_ENABLE if enable else 0) | (pm.CTRL_TRIG_EN if trig_en else 0)
        await self.write(pm.CTRL, ctrl)

    async def write_mask(self, select, words):
        """Mask words from a dict of word index to value, in runs of ascending
        words that rely on the address advance."""
        expected = None
        for word in sorted(words):
            if word != expected:
                await self.write(pm.MASK_ADDR, word | (pm.MASK_INJECT if select else 0))
            await self.write(pm.MASK_DATA, words[word])
            expected = (word + 1) % pm.MASK_WORDS

    async def set_inject_pixels(self, bits):
        words = {}
        for bit in bits:
            words[bit // 32] = words.get(bit // 32, 0) | (1 << (bit % 32))
        await self.write_mask(1, words)

    async def inject(self, bits, width, trig=True, previous=None):
        """Inject mask of bits (earlier words cleared), INJ_CTRL and INJ_CMD."""
        words = {word: 0 for word in previous or ()}
        for bit in bits:
            words[bit // 32] = words.get(bit // 32, 0) | (1 << (bit % 32))
        await self.write_mask(1, words)
        await self.write(pm.INJ_CTRL, width | (pm.INJ_TRIG_BIT if trig else 0))
        await self.write(pm.INJ_CMD, 1)
        self.stats['injections'] += 1
        return words

    async def injections(self, seed, every):
        """Injections of random clusters with random widths, about one every
        `every` crossings, until drain."""
        rng = random.Random(seed)
        previous = None
        self.injecting = True
        while True:
            await self.crossings(rng.randint(every // 2, every + every // 2))
            if not self.injecting:
                return
            row, col = rng.randrange(pm.PIX_ROWS - 3), rng.randrange(pm.PIX_COLS - 3)
            bits = [pm.pixel_bit(row + d_row, col + d_col) for d_row, d_col in rng.choice(SHAPES)]
            previous = await self.inject(bits, rng.randint(1, 15), previous=previous)

    async def check_counters(self):
        """Counters, ERR and STATUS against the model once the output is quiet.
        A read that meets a change still on its way through the pipeline is
        taken again a little later."""
        values = {}
        for addr in (pm.CNT_TRIG, pm.CNT_REFUSED, pm.CNT_EVENTS, pm.CNT_HIT_LOST, pm.ERR,
                     pm.STATUS):
            for _ in range(6):
                item = await self.access(False, addr, check=False)
                data = item['expected'][1]
                if data is not None or addr == pm.CNT_HIT_LOST:
                    break
                await self.cycles(pm.SETTLE_CYCLES // 2 + 3)
            values[addr] = item['rdata']
            if item['slverr']:
                self.error('read of 0x%02x ends with PSLVERR' % addr)
            if data is not None:
                if item['rdata'] != data:
                    self.error('register 0x%02x reads %s, expected 0x%x'
                               % (addr, item['rdata'], data))
            elif addr == pm.CNT_HIT_LOST:
                low, high = self.model.counter_range('hit_lost')
                if not low <= (item['rdata'] or 0) <= high:
                    self.error('CNT_HIT_LOST %s outside %d to %d' % (item['rdata'], low, high))
            else:
                self.error('register 0x%02x read while the model has no settled value' % addr)
        return values

    # =========================================================================
    # Results
    # =========================================================================
    def speed(self):
        """Cycles a second of wall time and of the simulator's own processor
        time, which the load of the machine does not change."""
        wall = time.time() - self.wall_start if self.wall_start else 0.0
        cpu = time.process_time() - self.cpu_start if self.cpu_start is not None else 0.0
        return (self.cycle / wall if wall > 0 else 0.0, wall,
                self.cycle / cpu if cpu > 0 else 0.0)

    def report(self):
        rate, wall, cpu_rate = self.speed()
        totals = self.model.late.totals
        stats = dict(self.stats)
        stats['flags'] = ' '.join('%s %d' % (name, count)
                                  for name, count in zip(pm.FLAG_NAMES, self.stats['flags']))
        self.log.info('cycles %d in %.0f s (%.0f cycles/s, %.0f cycles per processor second), '
                      'strobes %d applied, model %s, %s'
                      % (self.cycle, wall, rate, cpu_rate, self.applied, totals, stats))
        if self.traffic is not None:
            self.log.info('hit traffic %s' % self.traffic.counts)

    def assert_clean(self):
        if self.current is not None:
            self.error('event left open: %s' % word_text(self.current[0][0]))
        self.report()
        assert not self.errors, '%d errors, first: %s' % (len(self.errors), self.errors[0])


# =============================================================================
# Bring-up
# =============================================================================

async def bring_up(dut, seed, latency, traffic=None, triggers=None, ready=None, noise=True,
                   start_traffic=True):
    """Reset, latency and enables, then strobes with traffic."""
    env = Env(dut, seed, traffic=traffic, triggers=triggers, ready=ready, noise=noise)
    await env.start()
    await env.configure(latency=latency)
    if start_traffic:
        env.start_strobes(env.cycle + 3)
    return env


def design_traffic(seed, long_share=0.05, dense_regions=(), clusters=None):
    return HitTraffic(seed, clusters=clusters if clusters is not None else 2.0,
                      long_share=long_share, dense_regions=dense_regions)


def random_triggers(seed, mean=1 / 40, burst_share=0.3):
    return TriggerTraffic(seed, mean=mean, burst_share=burst_share)


# =============================================================================
# Directed cases
# =============================================================================

def region_bits(col, row, pixels=range(4)):
    """pix_hit bits of pixels p of region (col, row)."""
    return [pm.pixel_bit(2 * row + p // 2, 2 * col + p % 2) for p in pixels]


def region_record(tots):
    """(region, record word) from {pix_hit bit: ToT} of one region."""
    region = pm.PLACE[next(iter(tots))][0]
    hit_map, values = 0, [0, 0, 0, 0]
    for bit, tot in tots.items():
        place, pixel = pm.PLACE[bit]
        assert place == region, 'pixels of two regions in one record'
        hit_map |= 1 << pixel
        values[pixel] = tot
    return region, pm.record_word(region, hit_map, values)


def datasheet_words(tag, l1id, bcid, flags, records=()):
    """Words of an event from (region, record) pairs in any order."""
    ordered = [record for _, record in sorted(records, key=lambda pair: pm.ORDER[pair[0]])]
    return pm.event_words(tag, l1id, bcid, flags, ordered)


def keep_events(env):
    """Keeps (model index, words, cycles) of every judged event in env.kept."""
    env.kept = []
    judge = env._judge

    def keeping(index, words, cycles):
        env.kept.append((index, words, cycles))
        judge(index, words, cycles)
    env._judge = keeping


def expect_words(env, what, words, want):
    if words == want:
        return True
    lines = ['%s differs' % what]
    for k in range(max(len(words), len(want))):
        seen = word_text(words[k]) if k < len(words) else 'none'
        expected = word_text(want[k]) if k < len(want) else 'none'
        if seen != expected:
            lines.append('  word %d seen %s, expected %s' % (k, seen, expected))
    env.error('\n'.join(lines))
    return False


def strobe_cycle(env, index):
    """Cycle of regular strobe index, with no gap changed before it."""
    return env.next_strobe + XING * (index - env.strobe_index)


async def write_in(env, addr, data, cycle, check=True, strb=0xF):
    """A write set up in cycle - 1, so that it completes in cycle."""
    item = await env.write(addr, data, check=check, strb=strb, at=cycle - 1)
    if item.get('cycle') != cycle:
        env.error('write 0x%02x completed in cycle %s, not %d' % (addr, item.get('cycle'), cycle))
    return item


def level_log(env, name):
    """Records the level of an output in every cycle, in a dict by cycle."""
    log = {}
    handle = env.h[name]

    def hook(cycle):
        log[cycle] = value_of(handle)
    env.cycle_hooks.append(hook)
    return log
