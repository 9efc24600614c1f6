#!/usr/bin/env python3
# Fails unless every trl_tmr_reg of a synthesized hierarchical netlist keeps three flops per bit, and the whole
# top three reset synchronizers and four voters (--unit: a unit without the reset tree). parse() serves dv/gls.
import re
import sys
from collections import Counter

FLOP = re.compile(r'^\\?(\$_(S?DFF|DFFE|SDFFE|SDFFCE|ALDFF|DFFSR|DFFSRE)\w*_|(DFF|SDF|ASYNC_DFF)\w*_ASAP7\w*)$')
DECL = re.compile(r'^(input|output|inout)\s+(?:wire\s+)?(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\S+)$')
CELL = re.compile(r'^(\S+)\s+(\S+)\s*\((.*)\)$', re.S)


def parse(text):
    """Modules as {name: ({port: (direction, width)}, [(cell type, instance)])}; a statement not understood is
    an error."""
    text = re.sub(r'/\*.*?\*/|\(\*.*?\*\)|//[^\n]*', '', text, flags=re.S)
    mods = {}
    for name, body in re.findall(r'\bmodule\s+(\S+?)\s*\(.*?\);(.*?)\bendmodule\b', text, re.S):
        ports, cells = {}, []
        for stmt in (s.strip() for s in body.split(';')):
            if not stmt or re.match(r'(wire|reg|assign)\b', stmt):
                continue
            decl, cell = DECL.match(stmt), CELL.match(stmt)
            if decl:
                ports[decl[4].lstrip('\\')] = (decl[1], abs(int(decl[2]) - int(decl[3])) + 1 if decl[2] else 1)
            elif cell and not cell[2].startswith('#'):
                cells.append((cell[1].lstrip('\\'), cell[2]))
            else:
                raise SyntaxError(f'{name}: not a mapped cell: {stmt[:80]}')
        mods[name.lstrip('\\')] = (ports, cells)
    if not mods:
        raise SyntaxError('no module')
    return mods


if __name__ == '__main__':
    unit = sys.argv[1:2] == ['--unit']
    try:
        mods = parse(open(sys.argv[1 + unit]).read())
    except (OSError, IndexError, SyntaxError) as err:
        sys.exit(f'check_tmr FAIL: {err}')
    uses = Counter(c for _, cells in mods.values() for c, _ in cells)
    errors, bits, count = [], 0, Counter()
    for name, (ports, cells) in mods.items():
        base, flops = name.split('$', 1)[0], sum(1 for c, _ in cells if FLOP.match(c))  # slang adds $path
        count[base] += uses[name]
        width = ports.get('d_i', ('input', 0))[1]
        bits += width * uses[name] if base == 'trl_tmr_reg' else 0
        if uses[name] and base == 'trl_tmr_reg' and (width == 0 or flops != 3 * width):
            errors.append(f'{name}: {flops} flops for {width} bits')
        elif uses[name] and base == 'trl_rst_sync' and flops != 2:
            errors.append(f'{name}: {flops} flops, expected 2')
        elif uses[name] and base == 'trl_rst_vote' and (flops or not cells):
            errors.append(f'{name}: no voting gate')
    if not count['trl_tmr_reg']:
        errors.append('no trl_tmr_reg instance (hierarchy flattened?)')
    if not unit and (count['trl_rst_sync'], count['trl_rst_vote']) != (3, 4):
        errors.append(f'reset tree: {count["trl_rst_sync"]} synchronizers, {count["trl_rst_vote"]} voters')
    for e in errors:
        print(f'check_tmr: {e}')
    print(f'check_tmr {"FAIL" if errors else "PASS"}: {count["trl_tmr_reg"]} trl_tmr_reg instances, {bits} bits, '
          f'{3 * bits} copy flops, {count["trl_rst_sync"]} reset synchronizers, {count["trl_rst_vote"]} reset voters')
    sys.exit(1 if errors else 0)
