#!/usr/bin/env python3
# Reads a synthesized hierarchical netlist (Yosys write_verilog) and fails unless every
# trl_tmr_reg keeps three flops per bit, and the reset tree keeps three synchronizers and four voters
# (--unit: a unit synthesized as its own top, without the reset tree of trl_top).
import re
import sys

TMR_COPIES = 3
SYNC_STAGES = 2
RST_VOTERS = TMR_COPIES + 1  # one per copy, one for the single-copy flops
# ASAP7 flops (DFFHQN, DFFLQN, SDF*, ASYNC_DFF*) and Yosys' own gate-level flops
FLOP_CELL = re.compile(r'^(\\?\$_(S?DFF|DFFE|SDFFE|SDFFCE|ALDFF|DFFSR|DFFSRE)\w*_|'
                       r'(DFF|SDF|ASYNC_DFF)\w*_ASAP7\w*$)')
IDENT = r'(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)'
RE_MODULE = re.compile(r'^module\s+' + IDENT + r'\s*\(.*$')
RE_PORT = re.compile(r'^(input|output|inout)\s+(?:wire\s+)?(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?'
                     + IDENT + r'\s*;$')
RE_WIRE = re.compile(r'^(wire|reg)\s+(?:signed\s+)?(?:\[\d+:\d+\]\s+)?' + IDENT + r'\s*(=.*)?;$')
RE_CELL = re.compile(r'^' + IDENT + r'\s+' + IDENT + r'\s*\($')
RE_PARAM_CELL = re.compile(r'^' + IDENT + r'\s+#\($')
RE_CONN = re.compile(r'^\.' + IDENT + r'\s*\(.*\)\s*,?$')
RE_END_CELL = re.compile(r'^\);$')
RE_ASSIGN = re.compile(r'^assign\s+.*;$')
RE_ATTR = re.compile(r'^\(\*.*\*\)$')
RE_MODPORTS = re.compile(r'^,?\s*(' + IDENT + r'\s*,?\s*)+\)?;?$')


def base_name(mod):
    """Module name before the per-instance suffix slang adds (name$path)."""
    return mod.lstrip('\\').split('$', 1)[0]


def parse(path):
    mods = {}
    cur = None
    in_header = False
    in_cell = False
    with open(path) as f:
        for num, raw in enumerate(f, 1):
            line = raw.strip()
            line = re.sub(r'/\*.*?\*/', '', line).strip()
            if not line or line.startswith('//') or RE_ATTR.match(line):
                continue
            m = RE_MODULE.match(line)
            if m and cur is None:
                cur = {'ports': {}, 'cells': [], 'logic': 0}
                mods[m.group(1).lstrip('\\')] = cur
                in_header = not line.endswith(');')
                continue
            if cur is None:
                raise SyntaxError(f'{path}:{num}: outside a module: {line}')
            if in_header:
                if RE_MODPORTS.match(line):
                    in_header = not line.endswith(');')
                    continue
                raise SyntaxError(f'{path}:{num}: module header: {line}')
            if in_cell:
                if RE_CONN.match(line):
                    continue
                if RE_END_CELL.match(line):
                    in_cell = False
                    continue
                raise SyntaxError(f'{path}:{num}: cell connection: {line}')
            if line == 'endmodule':
                cur = None
                continue
            m = RE_PORT.match(line)
            if m:
                width = abs(int(m.group(2)) - int(m.group(3))) + 1 if m.group(2) else 1
                cur['ports'][m.group(4).lstrip('\\')] = width
                continue
            if RE_WIRE.match(line) or RE_ASSIGN.match(line):
                continue
            m = RE_CELL.match(line)
            if m:
                cur['cells'].append(m.group(1).lstrip('\\'))
                in_cell = True
                continue
            if RE_PARAM_CELL.match(line):
                raise SyntaxError(f'{path}:{num}: parameterized cell (not a mapped netlist): {line}')
            raise SyntaxError(f'{path}:{num}: not understood: {line}')
    if cur is not None:
        raise SyntaxError(f'{path}: ends inside a module')
    return mods


def main():
    args = sys.argv[1:]
    unit = '--unit' in args
    args = [a for a in args if a != '--unit']
    if len(args) != 1:
        print('usage: check_tmr.py [--unit] NETLIST')
        return 2
    path = args[0]
    try:
        mods = parse(path)
    except (OSError, SyntaxError) as err:
        print(f'check_tmr FAIL: {err}')
        return 1

    # flops per module, then instance counts from every parent
    flops = {}
    for name, mod in mods.items():
        flops[name] = sum(1 for c in mod['cells'] if FLOP_CELL.match(c))
    uses = {name: 0 for name in mods}
    for mod in mods.values():
        for c in mod['cells']:
            if c in mods:
                uses[c] += 1

    errors = []
    kinds = {'trl_tmr_reg': [], 'trl_rst_sync': [], 'trl_rst_vote': []}
    for name in mods:
        if base_name(name) in kinds and uses[name] > 0:
            kinds[base_name(name)].append(name)

    tmr_bits = 0
    for name in sorted(kinds['trl_tmr_reg']):
        width = mods[name]['ports'].get('d_i')
        if width is None:
            errors.append(f'{name}: no d_i port')
            continue
        tmr_bits += width * uses[name]
        if flops[name] != TMR_COPIES * width:
            errors.append(f'{name}: {flops[name]} flops for WIDTH {width}, '
                          f'expected {TMR_COPIES * width}')
    n_tmr = sum(uses[n] for n in kinds['trl_tmr_reg'])
    if n_tmr == 0:
        errors.append('no trl_tmr_reg instance (hierarchy flattened, or not the synthesized netlist)')

    n_sync = sum(uses[n] for n in kinds['trl_rst_sync'])
    n_vote = sum(uses[n] for n in kinds['trl_rst_vote'])
    for name in kinds['trl_rst_sync']:
        if flops[name] != SYNC_STAGES:
            errors.append(f'{name}: {flops[name]} flops, expected {SYNC_STAGES}')
    for name in kinds['trl_rst_vote']:
        if flops[name] != 0 or not [c for c in mods[name]['cells'] if c not in mods]:
            errors.append(f'{name}: no voting gate (a wire?)')
    if not unit and n_sync != TMR_COPIES:
        errors.append(f'{n_sync} trl_rst_sync instances, expected {TMR_COPIES}')
    if not unit and n_vote != RST_VOTERS:
        errors.append(f'{n_vote} trl_rst_vote instances, expected {RST_VOTERS}')

    for e in errors:
        print(f'check_tmr: {e}')
    verdict = 'FAIL' if errors else 'PASS'
    print(f'check_tmr {verdict}: {n_tmr} trl_tmr_reg instances ({len(kinds["trl_tmr_reg"])} '
          f'modules, {tmr_bits} bits, {TMR_COPIES * tmr_bits} copy flops expected), '
          f'{n_sync} reset synchronizers, {n_vote} reset voters in {path}')
    return 1 if errors else 0


if __name__ == '__main__':
    sys.exit(main())
