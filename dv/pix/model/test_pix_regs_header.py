# =============================================================================
# test_pix_regs_header.py
# Register header checked against the pixel datasheet
# =============================================================================

import os
import re

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', '..')
DATASHEET = os.path.join(ROOT, 'doc', 'pix', 'interface.rst')
HEADER = os.path.join(ROOT, 'sw', 'vmt_pix_regs.h')
PACKAGE = os.path.join(ROOT, 'rtl', 'pix', 'vmt_pix_pkg.sv')
PREFIX = 'VMT_PIX_'
GUARD = 'VMT_PIX_REGS_H'

# names of the header that the matrix rule checks rather than a table
GEOMETRY = {'COLS', 'ROWS', 'MASK_WORDS', 'PIXEL', 'MASK_WORD', 'MASK_BIT', 'WORD_TYPE_SHIFT'}


# =============================================================================
# Datasheet tables
# =============================================================================
def read_tables(text):
    lines = text.splitlines()
    tables = {}
    for index, line in enumerate(lines):
        match = re.match(r'^\.\. table:: (.+)$', line)
        if match:
            tables[match.group(1).strip()] = parse_table(lines, index + 1)
    return tables


def parse_table(lines, start):
    index = start
    while not lines[index].strip():
        index += 1
    body = []
    while index < len(lines) and lines[index].strip():
        body.append(lines[index])
        index += 1

    borders = [n for n, line in enumerate(body) if re.fullmatch(r' *=[= ]*', line)]
    assert len(borders) == 3, f'table at line {start} is not a simple table with a header'
    starts = [match.start() for match in re.finditer(r'=+', body[borders[0]])]

    def cells(line):
        return [line[a:b].strip() for a, b in zip(starts, starts[1:] + [None])]

    names = cells(body[borders[0] + 1])
    rows = []
    for line in body[borders[1] + 1:borders[2]]:
        values = cells(line)
        if values[0] or not rows:
            rows.append(values)
        else:
            rows[-1] = [f'{old} {new}'.strip() for old, new in zip(rows[-1], values)]
    return [dict(zip(names, row)) for row in rows]


def number(text):
    return int(text.replace('_', '').replace(',', ''), 0)


def bit_range(text):
    high, _, low = text.partition(':')
    return int(high), int(low or high)


# =============================================================================
# Header
# =============================================================================
_DEFINE = re.compile(r'^\s*#define\s+(\w+)(\(([^)]*)\))?\s*(.*?)\s*$')


def _python(expression):
    expression = re.sub(r'\b(0x[0-9A-Fa-f]+|\d+)[uU]\b', r'\1', expression)
    expression = expression.split('/*')[0]
    return re.sub(r'(?<![/*])/(?![/*])', '//', expression)


def read_header(text):
    values = {}
    functions = {}
    for line in text.splitlines():
        match = _DEFINE.match(line)
        if not match or match.group(1) == GUARD:
            continue
        name, _, params, body = match.groups()
        body = _python(body)
        if params is not None:
            functions[name] = ([p.strip() for p in params.split(',')], body)
        else:
            values[name] = eval(body, {}, dict(values))
    return values, functions


def call(functions, values, name, *args):
    params, body = functions[name]
    scope = dict(values)
    scope.update(zip(params, args))
    return eval(body, {}, scope)


# =============================================================================
# Comparison
# =============================================================================
def field_base(register, field):
    return PREFIX + register if field == register else f'{PREFIX}{register}_{field}'


def compare(tables, values):
    problems = []
    expected = set()

    def expect(name, value, what):
        expected.add(name)
        if name not in values:
            problems.append(f'{name} missing for {what}')
        elif values[name] != value:
            problems.append(f'{name} is {values[name]:#x}, the datasheet gives {value:#x} for {what}')

    # registers
    register_reset = {}
    for row in tables['Register map']:
        name = row['Name']
        expect(PREFIX + name, number(row['Offset']), f'the offset of {name}')
        if row['Reset'] != '--':
            register_reset[name] = number(row['Reset'])
            suffix = '_VALUE' if PREFIX + name + '_VALUE' in values else '_RESET'
            expect(PREFIX + name + suffix, register_reset[name], f'the reset of {name}')

    # fields
    field_resets = {}
    used = {}
    for row in tables['Register fields']:
        register, field = row['Register'], row['Field']
        if register not in register_reset and row['Reset'] != '--':
            problems.append(f'field {register}.{field} has a reset but its register has none')
        high, low = bit_range(row['Bits'])
        width_mask = (1 << (high - low + 1)) - 1
        if high > 31 or low > high:
            problems.append(f'field {register}.{field} has bits {row["Bits"]}')
        if used.get(register, 0) & (width_mask << low):
            problems.append(f'field {register}.{field} overlaps another field')
        used[register] = used.get(register, 0) | (width_mask << low)

        base = field_base(register, field)
        if high == low:
            expect(base, 1 << low, f'the bit of {register}.{field}')
        else:
            expect(base + '_SHIFT', low, f'the shift of {register}.{field}')
            expect(base + '_MASK', width_mask << low, f'the mask of {register}.{field}')
        limits = re.search(r'(\d+) to (\d+)', row['Meaning'])
        if limits:
            expect(base + '_MIN', int(limits.group(1)), f'the least value of {register}.{field}')
            expect(base + '_MAX', int(limits.group(2)), f'the largest value of {register}.{field}')
        if row['Reset'] != '--':
            field_resets[register] = field_resets.get(register, 0) | (number(row['Reset']) << low)

    for register, reset in field_resets.items():
        if register in register_reset and register_reset[register] != reset:
            problems.append(f'{register} resets to {register_reset[register]:#x} in the map, '
                            f'{reset:#x} by its fields')

    # event words
    for row in tables['Word types']:
        if row['Type'] != '--':
            expect(f'{PREFIX}WORD_{row["Type"]}', number(row['Code']), f'word type {row["Type"]}')
    for row in tables['Event flags']:
        expect(f'{PREFIX}FLAG_{row["Flag"]}', number(row['Bit']), f'event flag {row["Flag"]}')

    # every other name of the header
    geometry = {PREFIX + name for name in GEOMETRY}
    for name in sorted(set(values) - expected - geometry):
        problems.append(f'{name} is in the header but not in the datasheet')
    return problems


def read_all():
    with open(DATASHEET) as datasheet:
        text = datasheet.read()
    with open(HEADER) as header:
        values, functions = read_header(header.read())
    return text, read_tables(text), values, functions


def package_parameters():
    parameters = {}
    with open(PACKAGE) as package:
        for match in re.finditer(r"localparam\s+[^=;]*?\b(PIX_\w+)\s*=\s*(\d+)?'h([0-9A-Fa-f_]+)\s*;",
                                 package.read()):
            parameters[match.group(1)] = int(match.group(3).replace('_', ''), 16)
    with open(PACKAGE) as package:
        for match in re.finditer(r'localparam\s+int\s+unsigned\s+(PIX_\w+)\s*=\s*(\d+)\s*;',
                                 package.read()):
            parameters[match.group(1)] = int(match.group(2))
    return parameters


# =============================================================================
# Tests
# =============================================================================
def test_tables_are_read():
    _, tables, values, _ = read_all()
    assert len(tables['Register map']) >= 16
    assert len(tables['Register fields']) >= 20
    for row in tables['Register map']:
        assert re.fullmatch(r'0x[0-9A-F]{2}', row['Offset']), row
        assert row['Access'] in {'RO', 'RW', 'W1C', 'WO', 'WC'}, row
    assert len(values) > 50


def test_header_matches_datasheet():
    _, tables, values, _ = read_all()
    problems = compare(tables, values)
    assert not problems, '\n'.join(problems)


def test_comparison_finds_faults():
    _, tables, values, _ = read_all()

    wrong_offset = dict(values, VMT_PIX_LATENCY=0x0C)
    assert any('VMT_PIX_LATENCY is' in p for p in compare(tables, wrong_offset))

    missing_field = {k: v for k, v in values.items() if k != 'VMT_PIX_CTRL_TRIG_EN'}
    assert any('VMT_PIX_CTRL_TRIG_EN missing' in p for p in compare(tables, missing_field))

    extra_name = dict(values, VMT_PIX_CTRL_FREEZE=1 << 3)
    assert any('VMT_PIX_CTRL_FREEZE is in the header' in p for p in compare(tables, extra_name))

    wrong_reset = [dict(row) for row in tables['Register fields']]
    for row in wrong_reset:
        if row['Register'] == 'INJ_CTRL' and row['Field'] == 'INJ_WIDTH':
            row['Reset'] = '2'
    changed = dict(tables, **{'Register fields': wrong_reset})
    assert any('INJ_CTRL resets to' in p for p in compare(changed, values))


def test_matrix_rule():
    text, _, values, functions = read_all()
    parameters = package_parameters()
    cols, rows = parameters['PIX_COLS'], parameters['PIX_ROWS']
    assert values['VMT_PIX_COLS'] == cols
    assert values['VMT_PIX_ROWS'] == rows

    words = re.search(r'Each mask has (\d+) words of 32 bits', text)
    assert words, 'the datasheet gives no mask size'
    assert values['VMT_PIX_MASK_WORDS'] == int(words.group(1)) == cols * rows // 32

    for row in range(rows):
        for col in range(cols):
            pixel = call(functions, values, 'VMT_PIX_PIXEL', row, col)
            assert pixel == cols * row + col
            assert call(functions, values, 'VMT_PIX_MASK_WORD', pixel) == pixel // 32
            assert call(functions, values, 'VMT_PIX_MASK_BIT', pixel) == 1 << (pixel % 32)


def test_word_type_field():
    _, tables, values, _ = read_all()
    for title in ('Header word', 'Hit word', 'Trailer word'):
        types = [row for row in tables[title] if row['Field'] == 'type']
        assert len(types) == 1, title
        assert bit_range(types[0]['Bits']) == (63, values['VMT_PIX_WORD_TYPE_SHIFT']), title


def test_package_matches_datasheet():
    _, tables, _, _ = read_all()
    parameters = package_parameters()
    offsets = {row['Name']: number(row['Offset']) for row in tables['Register map']}
    package = {name[len('PIX_REG_'):]: value for name, value in parameters.items()
               if name.startswith('PIX_REG_')}
    assert package == offsets

    reset = {row['Name']: row['Reset'] for row in tables['Register map']}
    assert parameters['PIX_ID_VALUE'] == number(reset['ID'])
    latency = [row for row in tables['Register fields'] if row['Field'] == 'LATENCY'][0]
    assert parameters['PIX_LAT_RESET'] == number(latency['Reset'])
    least, largest = re.search(r'(\d+) to (\d+)', latency['Meaning']).groups()
    assert (parameters['PIX_LAT_MIN'], parameters['PIX_LAT_MAX']) == (int(least), int(largest))
