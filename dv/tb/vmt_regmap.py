# =============================================================================
# vmt_regmap.py
# Register offsets parsed from the software header
# =============================================================================

import os
import re

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'sw', 'vmt_regs.h')

_DEFINE = re.compile(r'^\s*#define\s+(VMT_\w+)(\(([^)]*)\))?\s+(.+?)\s*$')


def _python(expression):
    expression = re.sub(r'\b(0x[0-9A-Fa-f]+|\d+)[uU]\b', r'\1', expression)
    return expression.replace('/*', '#').split('#')[0]


class RegMap:
    def __init__(self, path=HEADER):
        self.values = {}
        self.functions = {}
        with open(path) as header:
            for line in header:
                match = _DEFINE.match(line)
                if not match or match.group(1) == 'VMT_REGS_H':
                    continue
                name, _, params, body = match.groups()
                body = _python(body)
                if params is not None:
                    self.functions[name] = (params.replace(' ', '').split(','), body)
                else:
                    self.values[name] = eval(body, {}, dict(self.values))

    def __getattr__(self, name):
        key = 'VMT_' + name
        if key in self.values:
            return self.values[key]
        if key in self.functions:
            params, body = self.functions[key]

            def call(*args):
                scope = dict(self.values)
                scope.update(zip(params, args))
                return eval(body, {}, scope)
            return call
        raise AttributeError(name)
