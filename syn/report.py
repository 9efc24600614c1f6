#!/usr/bin/env python3
# Summary of make synth from the flow's own reports: cells and area per unit, WNS and TNS at WC, the
# ten worst endpoints over all runs. Fails when a run lacks a report section.
import re
import sys
from pathlib import Path

TIMING_SECTIONS = ('reset tree', 'worst setup slack', 'total negative slack', 'ten worst paths')
RE_HIER_ROW = re.compile(r'^\s*(\d+)\s+([\d.eE+-]+)\s+(\S+)\s*$')
RE_MODULE_AREA = re.compile(r"Chip area for module '\\?(\S+)': ([\d.]+)")
RE_CHIP_AREA = re.compile(r"Chip area for top module '\\?(\S+)': ([\d.]+)")
RE_SEQ_AREA = re.compile(r'of which used for sequential elements: ([\d.]+) \(([\d.]+)%\)')
RE_TOTAL_CELLS = re.compile(r'^\s*(\d+)\s+[\d.eE+-]+\s+cells\s*$')
RE_ENDPOINT = re.compile(r'^(\S.*?)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s*'
                         r'(\((?:VIOLATED|MET)\))?\s*$')  # endpoint, required, arrival, slack


def read_stat(path, top):
    """Total cells, area and sequential share of the top; for trl_top also cells and area per unit,
    summed over the kept modules under each unit instance (local figures of the hierarchy table)."""
    text = path.read_text()
    if '=== design hierarchy ===' not in text:
        raise ValueError(f'{path}: no design hierarchy section')
    hier = text.split('=== design hierarchy ===', 1)[1]
    local_area = {m.group(1): float(m.group(2)) for m in RE_MODULE_AREA.finditer(text)}
    units = {}
    for line in hier.split('- wires', 1)[0].splitlines():
        m = RE_HIER_ROW.match(line)
        if top == 'trl_top' and m and '$' in m.group(3):
            path_parts = m.group(3).split('$', 1)[1].split('.')
            unit = path_parts[1] if len(path_parts) > 1 else path_parts[0]
            unit = 'reset tree' if unit.startswith(('g_rst', 'u_rst')) else unit
            cells, area = units.get(unit, (0, 0.0))
            units[unit] = (cells + int(m.group(1)), area + local_area.get(m.group(3), 0.0))
    cells = [int(m.group(1)) for m in map(RE_TOTAL_CELLS.match, hier.splitlines()) if m]
    area = RE_CHIP_AREA.search(text)
    seq = RE_SEQ_AREA.search(hier)
    if not cells or not area or not seq:
        raise ValueError(f'{path}: no cell count, chip area or sequential area')
    if top == 'trl_top':
        rest = cells[0] - sum(c for c, _ in units.values())
        units['top level'] = (rest, local_area.get('trl_top', 0.0))
    return cells[0], float(area.group(2)), float(seq.group(2)), units


def read_timing(path):
    """Worst slack, total negative slack and the endpoint rows of the ten worst paths."""
    text = path.read_text()
    parts = {}
    for name in TIMING_SECTIONS:
        marker = f'== {name}'
        if marker not in text:
            raise ValueError(f'{path}: no section "{name}"')
        parts[name] = text.split(marker, 1)[1].split('\n== ', 1)[0]
    wns = re.search(r'worst slack max (-?[\d.]+)', parts['worst setup slack'])
    tns = re.search(r'tns max (-?[\d.]+)', parts['total negative slack'])
    paths = [m.groups()[:4] for m in map(RE_ENDPOINT.match, parts['ten worst paths'].splitlines())
             if m]
    if not wns or not tns or not paths:
        raise ValueError(f'{path}: worst slack, TNS or path list not found')
    reset = [float(m.group(4)) for m in map(RE_ENDPOINT.match, parts['reset tree'].splitlines()) if m]
    return float(wns.group(1)), float(tns.group(1)), paths, min(reset, default=None)


def main():
    if len(sys.argv) < 4:
        print('usage: report.py WORK BUILD TOP...')
        return 2
    work, build, tops = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    rows = []
    worst = []
    errors = []
    for top in tops:
        reports = work / 'reports' / 'asap7' / top / build
        try:
            cells, area, seq, units = read_stat(reports / 'synth_stat.txt', top)
            wns, tns, paths, reset = read_timing(reports / 'timing_wc.txt')
        except (OSError, ValueError) as err:
            errors.append(str(err))
            continue
        rows.append((top, cells, area, seq, wns, tns, reset))
        for inst, (ucells, uarea) in sorted(units.items(), key=lambda kv: -kv[1][0]):
            rows.append((f'  {inst}', ucells, uarea, None, None, None, None))
        worst += [(float(slack), top, end) for end, _, _, slack in paths]

    print(f'synth {build}: WC corner, 400 MHz, after synthesis (no placement)')
    print(f'{"top / unit":<14} {"cells":>10} {"area um2":>11} {"seq %":>6} {"WNS ps":>8} {"TNS ps":>10}'
          f' {"reset tree, unbuffered: slack ps":>33}')
    for top, cells, area, seq, wns, tns, reset in rows:
        fig = '' if wns is None else f' {seq:>6.1f} {wns:>8.1f} {tns:>10.1f}'
        fig += '' if reset is None else f' {reset:>33.1f}'
        print(f'{top:<14} {cells:>10,} {area:>11,.1f}{fig}')
    if len(tops) > 1:
        total_cells = sum(r[1] for r in rows if r[4] is not None)
        total_area = sum(r[2] for r in rows if r[4] is not None)
        print(f'{"sum":<14} {total_cells:>10,} {total_area:>11,.1f}')
    print('ten worst endpoints (slack ps, run, endpoint):')
    for slack, top, end in sorted(worst)[:10]:
        print(f'  {slack:>8.1f}  {top:<10} {end}')
    for err in errors:
        print(f'missing report section: {err}')
    return 1 if errors else 0


if __name__ == '__main__':
    sys.exit(main())
