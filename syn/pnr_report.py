#!/usr/bin/env python3
# Sign-off figures table of make pnr (or, with --synth, cells and area of make synth) from the flow's reports;
# fails on a missing report or section, an unparsed line or a negative slack.
import json
import re
import sys
from pathlib import Path

XING_NS = 25.0  # ten 400 MHz cycles
MODULES = {'large': 12, 'small': 4}
ONE_MODULE = ('trl_in_module', 'trl_mac_l1', 'trl_mac_l2')  # blocks that are one sensor module
RE_CORNER = re.compile(r'^corner (\w+) setup_wns (-?[\d.]+) setup_tns (-?[\d.]+) '
                       r'hold_wns (-?[\d.]+) hold_tns (-?[\d.]+)$')
RE_POWER_TOTAL = re.compile(r'^Total\s+\S+\s+\S+\s+\S+\s+([\d.eE+-]+)\s+100\.0%$')
RE_CELLS = re.compile(r'^\s*(\d+)\s+[\d.eE+-]+\s+cells$', re.M)
RE_AREA = re.compile(r"Chip area for top module '\\?\S+': ([\d.]+)")


def metric(path, key):
    value = json.loads(path.read_text()).get(key)
    if value is None:
        raise ValueError(f'{path}: no {key}')
    return float(value)


def corners(path):
    rows = {}
    for line in path.read_text().splitlines():
        m = RE_CORNER.match(line)
        if not m:
            raise ValueError(f'{path}: not understood: {line!r}')
        rows[m.group(1)] = [float(v) for v in m.groups()[1:]]
    if set(rows) != {'WC', 'BC'}:
        raise ValueError(f'{path}: corners {sorted(rows)}, expected BC and WC')
    return rows


def power(path):
    """Total power per corner (W) from the stock final report's report_power section."""
    text = path.read_text()
    if 'finish report_power' not in text:
        raise ValueError(f'{path}: no report_power section')
    section = text.split('finish report_power', 1)[1].split('=' * 20, 1)[0]
    totals, corner = {}, None
    for line in section.splitlines():
        if line.startswith('Corner: '):
            corner = line.split()[1]
        elif line.startswith('Total'):
            m = RE_POWER_TOTAL.match(line)
            if not m or corner is None:
                raise ValueError(f'{path}: power total not understood: {line!r}')
            totals[corner] = float(m.group(1))
    if set(totals) != {'WC', 'BC'}:
        raise ValueError(f'{path}: power for {sorted(totals)}, expected BC and WC')
    return totals


def pnr_row(work, build, top):
    logs, reports = (work / d / 'asap7' / top / build for d in ('logs', 'reports'))
    final = logs / '6_report.json'
    cells = metric(final, 'finish__design__instance__count__stdcell')
    area = metric(final, 'finish__design__instance__area')
    util = metric(final, 'finish__design__instance__utilization') * 100
    drc = metric(logs / '5_2_route.json', 'detailedroute__route__drc_errors')
    unrouted = (metric(logs / '5_1_grt.json', 'globalroute__route__net')
                - metric(logs / '5_2_route.json', 'detailedroute__route__net'))
    slack = corners(reports / '6_corners.rpt')
    watts = power(reports / '6_finish.rpt')
    modules = 1 if top in ONE_MODULE else MODULES[build]
    energy = watts['WC'] * XING_NS * 1e-9 / modules * 1e12  # pJ per module and crossing
    commit = (work / f'{build}.{top}.commit').read_text().strip()
    wc, bc = slack['WC'], slack['BC']
    routed = 'yes' if drc == 0 and unrouted == 0 else f'no ({unrouted:.0f} nets not in detailed route)'
    cols = [f'{top} ({build})', f'{cells:,.0f}', f'{area:,.1f}', f'{util:.1f} %',
            f'{wc[0]:+.1f}', f'{wc[1]:.1f}', f'{bc[0]:+.1f}', f'{bc[1]:.1f}',
            f'{min(wc[2], bc[2]):+.1f}', f'{drc:.0f}', routed, f'{watts["WC"] * 1e3:.3f}',
            f'{watts["BC"] * 1e3:.3f}', f'{energy:.2f} ({modules})', commit,
            f'`make pnr PNR_BLOCKS={build}.{top}`']
    failed = [f'{top}: negative slack' for v in (wc[0], wc[1], bc[0], bc[1], wc[2], bc[2]) if v < 0][:1]
    if routed != 'yes':
        failed.append(f'{top}: not routed cleanly ({drc:.0f} DRC)')
    return cols, failed


def synth_row(work, build, top):
    text = (work / 'reports' / 'asap7' / top / build / 'synth_stat.txt').read_text()
    cells, area = RE_CELLS.findall(text), RE_AREA.search(text)
    if not cells or not area:
        raise ValueError(f'{top}: no cell count or chip area in synth_stat.txt')
    return [f'{top} ({build})', f'{int(cells[-1]):,}', f'{float(area.group(1)):,.1f}'], []


def main():
    synth = sys.argv[1] == '--synth'
    args = sys.argv[2:] if synth else sys.argv[1:]
    work, blocks = Path(args[0]), args[1:]
    head = (['block', 'cells', 'area um2'] if synth else
            ['block (build)', 'cells', 'area um2', 'util', 'WNS WC ps', 'TNS WC ps', 'WNS BC ps',
             'TNS BC ps', 'hold WNS ps', 'DRC', 'routed', 'power WC mW', 'power BC mW',
             'pJ per module and crossing, WC (modules)', 'commit', 'make target'])
    print('| ' + ' | '.join(head) + ' |')
    print('|' + '---|' * len(head))
    errors = []
    for block in blocks:
        build, top = block.split('.', 1)
        try:
            cols, failed = (synth_row if synth else pnr_row)(work, build, top)
        except (OSError, ValueError) as err:
            errors.append(f'{block}: {err}')
            continue
        print('| ' + ' | '.join(cols) + ' |')
        errors += failed
    for err in errors:
        print(f'pnr_report FAIL: {err}')
    return 1 if errors else 0


if __name__ == '__main__':
    sys.exit(main())
