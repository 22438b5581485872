# =============================================================================
# test_cal_spy_window.py
# Spy command writes at the edges of the busy windows
# =============================================================================

import cocotb

from cal_env import CROSSING, EG_LOST, Regs, bring_up
from cal_towers import put

LATENCY   = 100
NO_JETS   = {'JET_SEED': 2047}
IN_WORDS  = 9
OUT_WORDS = 12
IN_ROW    = 6
IN_LANE   = 21
INPUT     = 'input'
OUTPUT    = 'output'


# =============================================================================
# Access at a fixed cycle
# =============================================================================

def schedule(env, cycle, addr, data, write=True):
    """Queue an access so that its access cycle is the given cycle."""
    setup = cycle - 1 - env.apb.waits(write, addr)
    if setup <= env.cycle:
        raise ValueError('cycle %d is too close to %d' % (cycle, env.cycle))
    holder = {'cycle': cycle}

    def hook(now):
        if now == setup:
            holder['item'] = env.apb.submit(write, addr, data)
            env.cycle_hooks.remove(hook)
    env.cycle_hooks.append(hook)
    return holder


async def finish(env, holder):
    await env.until(holder['cycle'])
    item = holder['item']
    await item['done'].wait()
    if item['cycle'] != holder['cycle']:
        env.error('access 0x%04x at %d instead of %d'
                  % (item['addr'], item['cycle'], holder['cycle']))
    return item


class Probe:
    """One spy command placed at a window edge, with the outcome the datasheet gives."""

    def __init__(self, env, name, ram, cycle, refused, write, pattern, row=None):
        self.env = env
        self.name = name
        self.ram = ram
        self.cycle = cycle
        self.refused = refused
        self.write = write
        self.pattern = pattern
        self.row = row if row is not None else IN_ROW if ram == INPUT else 0
        self.lane = IN_LANE if ram == INPUT else 0
        env.probes.append(self)

    @property
    def command(self):
        value = self.row | self.lane << 8
        if self.ram == OUTPUT:
            value |= Regs.SPY_OUTPUT
        if self.write:
            value |= Regs.SPY_WRITE
        return value

    def check(self, item):
        env = self.env
        text = '%s: %s %s command at %d' % (self.name, self.ram,
                                            'write' if self.write else 'read', self.cycle)
        model = item['expected'][0]
        if bool(item['slverr']) != self.refused:
            env.error('%s: pslverr %s, expected %d' % (text, item['slverr'], self.refused))
        if model is None or bool(model) != self.refused:
            env.error('%s: model gives pslverr %s, the datasheet %d'
                      % (text, model, self.refused))
        env.log.info('%s: pslverr %s, expected %d' % (text, item['slverr'], self.refused))


def probe(env, name, ram, cycle, refused, write, pattern, row=None):
    item = Probe(env, name, ram, cycle, refused, write, pattern, row)
    item.holder = schedule(env, cycle, Regs.SPY_CMD, item.command)
    return item


async def settle(env, *probes):
    for item in sorted(probes, key=lambda p: p.cycle):
        item.check(await finish(env, item.holder))


# =============================================================================
# Buffer and rows
# =============================================================================

async def load_buffer(env, words):
    for k, word in enumerate(words):
        await env.write(Regs.SPY_BUF(k), word)


async def read_buffer(env, count):
    return [await env.read(Regs.SPY_BUF(k)) for k in range(count)]


async def read_row(env, ram, row, lane=0):
    """Row contents through the buffer, the RAM being free."""
    command = row | lane << 8 if ram == INPUT else Regs.SPY_OUTPUT | row
    await env.write(Regs.SPY_CMD, command)
    return await read_buffer(env, IN_WORDS if ram == INPUT else OUT_WORDS)


def flags_only(ram, words):
    if ram == INPUT and words[8] is not None:
        words[8] &= 3
    return words


async def check_write_effect(env, item):
    """A taken write leaves its pattern in the row, a refused one leaves the row as it was."""
    words = flags_only(item.ram, await read_row(env, item.ram, item.row, item.lane))
    holds = words == item.pattern
    if holds == item.refused:
        env.error('%s: row %d %s the pattern of the command'
                  % (item.name, item.row, 'holds' if holds else 'lacks'))


async def check_read_effect(env, item):
    """A taken read replaces the buffer, a refused one leaves it."""
    count = IN_WORDS if item.ram == INPUT else OUT_WORDS
    words = flags_only(item.ram, await read_buffer(env, count))
    kept = words == item.pattern
    if kept != item.refused:
        env.error('%s: buffer %s after the read command'
                  % (item.name, 'kept' if kept else 'replaced'))


async def arm(env, ram):
    """Buffer loaded with a pattern of its own, which is returned."""
    env.patterns += 1
    count = IN_WORDS if ram == INPUT else OUT_WORDS
    words = [0x5A000000 | env.patterns << 12 | k for k in range(count)]
    if ram == INPUT:
        words[8] = env.patterns & 3
    await load_buffer(env, words)
    return words


# =============================================================================
# Pops and commits
# =============================================================================

def pop_at_or_after(env, cycle):
    model = env.model
    assert model.state in ('read', 'inject'), 'no pops in state %s' % model.state
    pop = model.next_pop
    while pop < cycle:
        pop += CROSSING
    return pop


def commit_pop(env, earliest):
    """First pop from earliest on that can take a commit."""
    model = env.model
    pop = pop_at_or_after(env, earliest)
    while model.bank_last_beat[1 - model.active] > pop - 2:
        pop += CROSSING
    return pop


async def prepare_mode(env, opmode):
    await env.write(Regs.MODE, opmode)


def check_bank(env, cycle, opmode):
    pops = [pop for pop in env.model.pops if pop['cycle'] == cycle]
    bank = env.model.banks[env.model.active]
    if not pops or bank.opmode != opmode >> 4:
        env.error('commit for OPMODE %d did not land at pop %d' % (opmode >> 4, cycle))


async def wait_state(env, state, limit=4000):
    for _ in range(limit):
        if env.model.state == state:
            return
        await env.cycles(1)
    env.error('model never reached state %s' % state)


async def wait_output_free(env):
    await env.until(env.model.recorded_last_beat + 2)


# =============================================================================
# Mode windows
# =============================================================================

async def mode_episode(env, opmode, name, open_ram, open_late, close_ram, close_late,
                       frame_late, length=20):
    """Into a mode by a commit at pop x and out of it by a commit at pop x2.

    The opening probe is a read at x (taken) or x + 1 (refused), the closing probe
    a write at x2 (refused) or x2 + 1 (taken on the input RAM, refused on the output
    RAM while recorded frames are queued), and the output RAM is probed again at
    the last beat b of the last recorded frame (refused) or at b + 1 (taken). Each
    COMMIT write ends at x - 3, which leaves room for the setup and wait state of a
    probe at x.
    """
    await prepare_mode(env, opmode)
    words = await arm(env, open_ram)
    x = commit_pop(env, env.cycle + 30)
    commit = schedule(env, x - 3, Regs.CTRL, env.ctrl | Regs.CTRL_COMMIT)
    opening = probe(env, '%s opening' % name, open_ram, x + open_late, open_late == 1, False,
                    words)
    await finish(env, commit)
    await settle(env, opening)
    check_bank(env, x, opmode)
    await check_read_effect(env, opening)

    # out again
    await env.cycles(CROSSING * length)
    await prepare_mode(env, Regs.OP_NORMAL)
    words = await arm(env, close_ram)
    x2 = commit_pop(env, env.cycle + 30)
    commit = schedule(env, x2 - 3, Regs.CTRL, env.ctrl | Regs.CTRL_COMMIT)
    refused = close_ram == OUTPUT or not close_late
    closing = probe(env, '%s closing' % name, close_ram, x2 + close_late, refused, True, words)
    await finish(env, commit)
    await settle(env, closing)
    await env.cycles(2)
    check_bank(env, x2, Regs.OP_NORMAL)

    # the output RAM at the end of the frame window
    words = await arm(env, OUTPUT)
    last_beat = env.model.recorded_last_beat
    frames = probe(env, '%s frame window' % name, OUTPUT, last_beat + frame_late,
                   not frame_late, True, words, row=64)
    await settle(env, frames)
    await wait_output_free(env)
    if opmode == Regs.OP_INJECT:
        await wait_state(env, 'read')
    await check_write_effect(env, closing)
    await check_write_effect(env, frames)


def scattered(grid, rng):
    # no tower saturates, so that with NO_JETS no crossing holds a jet
    for _ in range(rng.randint(10, 40)):
        put(grid, rng.randint(0, 23), rng.randint(0, 23), rng.randint(0, 200),
            rng.randint(0, 200))


def crowded(grid, rng):
    # six separate clusters, so that EG_LOST is set
    scattered(grid, rng)
    for i, j in ((5, 5), (5, 11), (5, 17), (14, 5), (14, 11), (14, 17)):
        put(grid, i, j, 200, 0)
        for di in (-2, -1, 0, 1, 2):
            for dj in (-2, -1, 0, 1, 2):
                if di or dj:
                    put(grid, i + di, j + dj, 0, 0)


async def start(dut, seed, plan=scattered):
    env = await bring_up(dut, seed, latency=LATENCY, plan=lambda n: {'custom': plan},
                         config=dict(NO_JETS, EG_SEED=8, EG_HOE=4))
    env.probes = []
    env.patterns = 0
    await env.wait_frames(3)
    return env


def report(env):
    refused = sum(1 for item in env.probes if item.refused)
    env.log.info('%d spy commands at window edges, %d of them refused by the datasheet'
                 % (len(env.probes), refused))
    assert env.probes
    env.assert_clean()


@cocotb.test()
async def test_spy_mode_window(dut):
    env = await start(dut, 8101)
    await mode_episode(env, Regs.OP_SPY, 'spy mode 1', INPUT, 0, INPUT, 0, 0)
    await mode_episode(env, Regs.OP_SPY, 'spy mode 2', INPUT, 1, INPUT, 1, 1)
    await mode_episode(env, Regs.OP_SPY, 'spy mode 3', OUTPUT, 0, OUTPUT, 0, 0)
    await mode_episode(env, Regs.OP_SPY, 'spy mode 4', OUTPUT, 1, OUTPUT, 1, 1)
    report(env)


@cocotb.test()
async def test_injection_window(dut):
    env = await start(dut, 8201)

    # spy rows filled from the links first, so that every injected row is known
    await mode_episode(env, Regs.OP_SPY, 'filling', INPUT, 0, INPUT, 1, 1)
    await mode_episode(env, Regs.OP_INJECT, 'injection 1', INPUT, 0, INPUT, 0, 0)
    await mode_episode(env, Regs.OP_INJECT, 'injection 2', INPUT, 1, INPUT, 1, 1)
    await mode_episode(env, Regs.OP_INJECT, 'injection 3', OUTPUT, 0, OUTPUT, 0, 0)
    await mode_episode(env, Regs.OP_INJECT, 'injection 4', OUTPUT, 1, OUTPUT, 1, 1)
    report(env)


@cocotb.test()
async def test_injection_read_window(dut):
    """ENABLE cleared at an injected pop q, whose read of the next row ends at q + 5."""
    env = await start(dut, 8301)
    await mode_episode(env, Regs.OP_SPY, 'filling', INPUT, 0, INPUT, 1, 1)
    for late in (0, 1):
        await prepare_mode(env, Regs.OP_INJECT)
        x = commit_pop(env, env.cycle + 30)
        await finish(env, schedule(env, x - 2, Regs.CTRL, env.ctrl | Regs.CTRL_COMMIT))
        await env.cycles(CROSSING * 3)
        await prepare_mode(env, Regs.OP_NORMAL)
        words = await arm(env, INPUT)

        # the idle commit lands in q + 3, so the inject window ends there
        q = commit_pop(env, env.cycle + 30)
        env.ctrl &= ~Regs.CTRL_ENABLE
        disable = schedule(env, q, Regs.CTRL, env.ctrl)
        commit = schedule(env, q + 2, Regs.CTRL, env.ctrl | Regs.CTRL_COMMIT)
        read = probe(env, 'injection read %d' % late, INPUT, q + 5 + late, not late, True,
                     words)
        await finish(env, disable)
        await finish(env, commit)
        await settle(env, read)
        injected = [pop for pop in env.model.pops if pop['cycle'] == q and pop['injected']]
        if not injected or env.model.bank.opmode != 0:
            env.error('no injected pop at %d or no commit while idle after it' % q)
        await check_write_effect(env, read)

        # back to the links
        await wait_output_free(env)
        await env.enable()
        await wait_state(env, 'read')
        await env.wait_frames(2)
    report(env)


# =============================================================================
# Freeze windows
# =============================================================================

async def spy_running(env):
    await prepare_mode(env, Regs.OP_SPY)
    x = commit_pop(env, env.cycle + 30)
    await finish(env, schedule(env, x - 2, Regs.CTRL, env.ctrl | Regs.CTRL_COMMIT))
    await env.cycles(CROSSING * 3)


def known_rows(env, ram, avoid):
    """Two rows whose contents the model knows and that differ."""
    if ram == INPUT:
        contents = {row: env.model.spy_in[row][IN_LANE] for row in range(16)}
    else:
        contents = {row: env.model.spy_out[row] for row in range(128)}
    rows = [row for row, value in contents.items() if value is not None and row not in avoid]
    for first in rows:
        for second in rows:
            if contents[first] != contents[second]:
                return first, second
    env.error('no two %s rows with known and different contents' % ram)
    return 0, 1


async def freeze_episode(env, ram):
    """FREEZE set eight cycles after a pop t, so that the row write of t is over.

    The CTRL write holds access cycle a and a probe waits one cycle, so the probes go to
    a - 2 and a + 3.
    """
    words = await arm(env, ram)
    t = pop_at_or_after(env, env.cycle + 30)
    a = t + 8
    ident = (env.model.counter + 1 + (t - env.model.next_pop) // CROSSING) % 128
    rows = (IN_ROW, IN_ROW + 1) if ram == INPUT else ((ident + 40) % 128, (ident + 41) % 128)
    inside = probe(env, 'freeze set inside', ram, a - 2, True, True, words, rows[0])
    env.ctrl |= Regs.CTRL_FREEZE
    freeze = schedule(env, a, Regs.CTRL, env.ctrl)
    after = probe(env, 'freeze set after', ram, a + 3, ram == OUTPUT, True, words, rows[1])
    await settle(env, inside)
    await finish(env, freeze)
    await settle(env, after)

    # queued frames hold the output RAM up to the last beat of the last recorded one
    if ram == OUTPUT:
        await env.cycles(2)
        words = await arm(env, OUTPUT)
        last = probe(env, 'frames after freeze', OUTPUT, env.model.recorded_last_beat + 1,
                     False, True, words, (ident + 42) % 128)
        await settle(env, last)
        await check_write_effect(env, last)
    else:
        await env.cycles(CROSSING)
    await check_write_effect(env, inside)
    await check_write_effect(env, after)

    # FREEZE cleared in a2, a read of one row before it and of another after it
    first, second = known_rows(env, ram, rows)
    content = flags_only(ram, await read_row(env, ram, first, IN_LANE))
    await arm(env, ram)
    a2 = env.cycle + 20
    before = probe(env, 'freeze cleared before', ram, a2 - 2, False, False, None, first)
    env.ctrl &= ~Regs.CTRL_FREEZE
    thaw = schedule(env, a2, Regs.CTRL, env.ctrl)
    inside = probe(env, 'freeze cleared inside', ram, a2 + 3, True, False, None, second)
    await settle(env, before)
    await finish(env, thaw)
    await settle(env, inside)
    words = flags_only(ram, await read_buffer(env, IN_WORDS if ram == INPUT else OUT_WORDS))
    if words != content:
        env.error('freeze cleared: buffer does not hold row %d read before the thaw' % first)
    await env.cycles(CROSSING * 3)


@cocotb.test()
async def test_freeze_window(dut):
    env = await start(dut, 8401)
    await spy_running(env)
    await freeze_episode(env, INPUT)
    await freeze_episode(env, OUTPUT)
    report(env)


@cocotb.test()
async def test_flag_freeze_and_row_write_windows(dut):
    """An EG_LOST frame freezes the spy, and a pop's row write holds the input RAM."""
    env = await start(dut, 8501, plan=crowded)
    await spy_running(env)
    for late in (0, 1):
        words = await arm(env, INPUT)

        # the mask lands five cycles before a last beat b, the freeze ends at b + 1
        frames = [env.model.current] if env.model.current else []
        beats = sorted(frame.last_beat for frame in frames + list(env.model.queue)
                       if frame.last_beat > env.cycle + 30)
        b = beats[0]
        mask = schedule(env, b - 5, Regs.FREEZE_MASK, 1 << EG_LOST)
        flag = probe(env, 'flag freeze %d' % late, INPUT, b + 1 + late, not late, True, words)
        await finish(env, mask)
        await settle(env, flag)
        env.ctrl |= Regs.CTRL_FREEZE
        await check_write_effect(env, flag)
        await env.write(Regs.FREEZE_MASK, 0)
        env.ctrl &= ~Regs.CTRL_FREEZE
        await env.write(Regs.CTRL, env.ctrl)
        await env.cycles(CROSSING * 3)

    # FREEZE in pop cycle t still records t, whose row write ends at t + 4
    for late in (0, 1):
        words = await arm(env, INPUT)
        t = pop_at_or_after(env, env.cycle + 30)
        slot = (env.model.counter + 1 + (t - env.model.next_pop) // CROSSING) % 16
        env.ctrl |= Regs.CTRL_FREEZE
        freeze = schedule(env, t, Regs.CTRL, env.ctrl)
        row = probe(env, 'row write %d' % late, INPUT, t + 4 + late, not late, True, words, slot)
        await finish(env, freeze)
        await settle(env, row)
        await check_write_effect(env, row)
        env.ctrl &= ~Regs.CTRL_FREEZE
        await env.write(Regs.CTRL, env.ctrl)
        await env.cycles(CROSSING * 3)
    report(env)
