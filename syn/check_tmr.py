#!/usr/bin/env python3
# Fails unless every trl_tmr_reg of a synthesized hierarchical netlist keeps three flops per bit, and
# the whole top three reset synchronizers and four voters (--unit: a unit without the reset tree).
import re
import sys
from collections import Counter

COPIES = 3
FLOP = re.compile(r'^\\?(\$_(S?DFF|DFFE|SDFFE|SDFFCE|ALDFF|DFFSR|DFFSRE)\w*_|(DFF|SDF|ASYNC_DFF)\w*_ASAP7\w*)$')
DECL = re.compile(r'^(input|output|inout)\s+(?:wire\s+)?(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\S+)$')
CELL = re.compile(r'^(\S+)\s+(\S+)\s*\((.*)\)$', re.S)


def parse(text):
    """Modules as {name: ({port: (direction, width)}, [(cell type, instance)])}; any statement not
    understood is an error."""
    text = re.sub(r'/\*.*?\*/|\(\*.*?\*\)|//[^\n]*', '', text, flags=re.S)
    mods = {}
    for name, body in re.findall(r'\bmodule\s+(\S+?)\s*\(.*?\);(.*?)\bendmodule\b', text, re.S):
        ports, cells = {}, []
        for stmt in (s.strip() for s in body.split(';')):
            if not stmt or re.match(r'(wire|reg|assign)\b', stmt):
                continue
            m = DECL.match(stmt)
            if m:
                width = abs(int(m.group(2)) - int(m.group(3))) + 1 if m.group(2) else 1
                ports[m.group(4).lstrip('\\')] = (m.group(1), width)
                continue
            m = CELL.match(stmt)
            if not m or m.group(2).startswith('#'):
                raise SyntaxError(f'{name}: not a mapped cell: {stmt[:80]}')
            cells.append((m.group(1).lstrip('\\'), m.group(2)))
        mods[name.lstrip('\\')] = (ports, cells)
    if not mods:
        raise SyntaxError('no module')
    return mods


def main():
    unit = '--unit' in sys.argv
    path = [a for a in sys.argv[1:] if a != '--unit'][0]
    mods = parse(open(path).read())
    types = Counter(c for _, cells in mods.values() for c, _ in cells)
    uses = {name: types[name] for name in mods}
    flops = {name: sum(1 for c, _ in cells if FLOP.match(c)) for name, (_, cells) in mods.items()}
    kind = {name: name.split('$', 1)[0] for name in mods if uses[name]}  # slang adds $path
    errors, bits, count = [], 0, {'trl_tmr_reg': 0, 'trl_rst_sync': 0, 'trl_rst_vote': 0}
    for name, base in kind.items():
        if base in count:
            count[base] += uses[name]
        if base == 'trl_tmr_reg':
            width = mods[name][0].get('d_i', ('input', 0))[1]
            bits += width * uses[name]
            if width == 0 or flops[name] != COPIES * width:
                errors.append(f'{name}: {flops[name]} flops for {width} bits')
        elif base == 'trl_rst_sync' and flops[name] != 2:
            errors.append(f'{name}: {flops[name]} flops, expected 2')
        elif base == 'trl_rst_vote' and (flops[name] or not mods[name][1]):
            errors.append(f'{name}: no voting gate')
    if not count['trl_tmr_reg']:
        errors.append('no trl_tmr_reg instance (hierarchy flattened?)')
    if not unit and (count['trl_rst_sync'], count['trl_rst_vote']) != (COPIES, COPIES + 1):
        errors.append(f'reset tree: {count["trl_rst_sync"]} synchronizers, {count["trl_rst_vote"]} voters')
    for e in errors:
        print(f'check_tmr: {e}')
    print(f'check_tmr {"FAIL" if errors else "PASS"}: {count["trl_tmr_reg"]} trl_tmr_reg instances, '
          f'{bits} bits, {COPIES * bits} copy flops, {count["trl_rst_sync"]} reset synchronizers, '
          f'{count["trl_rst_vote"]} reset voters in {path}')
    return 1 if errors else 0


if __name__ == '__main__':
    try:
        sys.exit(main())
    except (OSError, IndexError, SyntaxError) as err:
        print(f'check_tmr FAIL: {err}')
        sys.exit(1)
