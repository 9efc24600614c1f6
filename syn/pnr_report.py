#!/usr/bin/env python3
# Sign-off figures table of make pnr (with --synth: cells and area of make synth) from the flow's reports; fails on a
# missing report or section, an unparsed line, a negative slack, a DRC violation or a net not in detailed route.
import json
import re
import sys

MODULES = {"large": 12, "small": 4}
# blocks that are one sensor module's instance (one bank and its scrubber for the context store)
ONE_MODULE = ("trl_in_module", "trl_mac_l1", "trl_mac_l2", "trl_regarray", "trl_ctx_scrub")
PARTS = ("trl_regfile_cal",)  # one of many instances per module: no energy per module
# size taken: the unit of trl_top that a block is part of; any other block is a whole unit
PART_OF = {"trl_i2c_target": "trl_i2c", "trl_regfile_read": "trl_i2c", "trl_regfile_cal": "trl_i2c",
           "trl_ctx_clear": "trl_ctx", "trl_ctx_commit": "trl_ctx", "trl_ctx_acc": "trl_ctx",
           "trl_ctx_scrub": "trl_ctx", "trl_ctx_scrub_staging": "trl_ctx", "trl_regarray": "trl_ctx",
           "trl_pack_lane": "trl_pack", "trl_in_module": "trl_in", "trl_mac_l1": "trl_mac", "trl_mac_l2": "trl_mac"}


def metrics(path, *keys):
    data = json.load(open(path))
    missing = [k for k in keys if data.get(k) is None]
    if missing:
        raise ValueError(f"{path}: no {missing[0]}")
    return [float(data[k]) for k in keys]


def pnr_row(work, build, top):
    logs, reports = (f"{work}/{d}/asap7/{top}/{build}" for d in ("logs", "reports"))
    cells, area, util = metrics(f"{logs}/6_report.json", "finish__design__instance__count__stdcell",
                                "finish__design__instance__area", "finish__design__instance__utilization")
    drc, routed_nets = metrics(f"{logs}/5_2_route.json", "detailedroute__route__drc_errors",
                               "detailedroute__route__net")
    unrouted = metrics(f"{logs}/5_1_grt.json", "globalroute__route__net")[0] - routed_nets
    # syn/corners.tcl: setup WNS, TNS, hold WNS, TNS per corner (ps)
    slack = {}
    for line in open(f"{reports}/6_corners.rpt").read().splitlines():
        m = re.fullmatch(r"corner (\w+) setup_wns (-?[\d.]+) setup_tns (-?[\d.]+) "
                         r"hold_wns (-?[\d.]+) hold_tns (-?[\d.]+)", line)
        if not m:
            raise ValueError(f"6_corners.rpt: not understood: {line!r}")
        slack[m[1]] = [float(v) for v in m.groups()[1:]]
    # total power per corner (W), the report_power section of the flow's final report
    text = open(f"{reports}/6_finish.rpt").read()
    if "finish report_power" not in text:
        raise ValueError("6_finish.rpt: no report_power section")
    watts, corner = {}, None
    for line in text.split("finish report_power", 1)[1].split("=" * 20, 1)[0].splitlines():
        corner = line.split()[1] if line.startswith("Corner: ") else corner
        m = re.fullmatch(r"Total\s+\S+\s+\S+\s+\S+\s+([\d.eE+-]+)\s+100\.0%", line)
        if line.startswith("Total") and (not m or corner is None):
            raise ValueError(f"6_finish.rpt: power total not understood: {line!r}")
        if m:
            watts[corner] = float(m[1])
    if set(slack) != {"WC", "BC"} or set(watts) != {"WC", "BC"}:
        raise ValueError(f"corners {sorted(slack)}, power {sorted(watts)}; expected BC and WC")
    modules = 1 if top in ONE_MODULE else MODULES[build]
    wc, bc = slack["WC"], slack["BC"]
    routed = "yes" if drc == 0 and unrouted == 0 else f"no ({unrouted:.0f} nets not in detailed route)"
    failed = [f"{top}: negative slack"] if min(wc[:3] + bc[:3]) < 0 else []
    failed += [] if routed == "yes" else [f"{top}: not routed cleanly ({drc:.0f} DRC)"]
    taken = f"unit of {PART_OF[top]}" if top in PART_OF else "whole"
    return [f"{top} ({build})", taken, f"{cells:,.0f}", f"{area:,.1f}", f"{util * 100:.1f} %",
            f"{wc[0]:+.1f}", f"{wc[1]:.1f}", f"{bc[0]:+.1f}", f"{bc[1]:.1f}", f"{min(wc[2], bc[2]):+.1f}",
            f"{drc:.0f}", routed,
            f"{watts['WC'] * 1e3:.3f}", f"{watts['BC'] * 1e3:.3f}",
            "-" if top in PARTS else f"{watts['WC'] * 25e-9 / modules * 1e12:.2f} ({modules})",  # per 25 ns crossing
            open(f"{work}/{build}.{top}.commit").read().strip(), f"`make pnr PNR_BLOCKS={build}.{top}`"], failed


def synth_row(work, build, top):
    text = open(f"{work}/reports/asap7/{top}/{build}/synth_stat.txt").read()
    # the last count and area are the whole block's: the hierarchy's total, or the only module's
    cells = re.findall(r"^\s*(\d+)\s+[\d.eE+-]+\s+cells$", text, re.M)
    area = re.findall(r"Chip area for (?:top )?module '\\?\S+': ([\d.]+)", text)
    if not cells or not area:
        raise ValueError(f"{top}: no cell count or chip area in synth_stat.txt")
    return [f"{top} ({build})", f"{int(cells[-1]):,}", f"{float(area[-1]):,.1f}"], []


synth = sys.argv[1] == "--synth"
work, blocks = sys.argv[1 + synth], sys.argv[2 + synth:]
print("| block | cells | area um2 |" if synth else "| block (build) | size taken | cells | area um2 | util | "
      "WNS WC ps | TNS WC ps | WNS BC ps | TNS BC ps | hold WNS ps | DRC | routed | power WC mW | power BC mW | "
      "pJ per module and crossing, WC (modules) | commit | make target |")
print("|---|---|---|" if synth else "|" + "---|" * 17)
errors = []
for block in blocks:
    try:
        cols, failed = (synth_row if synth else pnr_row)(work, *block.split(".", 1))
        print("| " + " | ".join(cols) + " |")
        errors += failed
    except (OSError, ValueError) as err:
        errors.append(f"{block}: {err}")
for err in errors:
    print(f"pnr_report FAIL: {err}")
sys.exit(1 if errors else 0)
