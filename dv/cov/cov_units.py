#!/usr/bin/env python3
# Sums verilator_coverage's design-unit report per unit of trl_top against the 90 % floor and checks its cover
# bins against their exclusions; a miss passes only where waivers.txt lists it ("miss <unit> <reason>",
# "miss-bin <regex> <reason>").
import re
import sys

FLOOR = 90.0
# design unit (module, or <module>__<suffix> for a parameterised copy) -> unit; first match wins
UNITS = [("trl_fc", "trl_fc"), ("trl_in", "trl_in|trl_in_module|trl_ram_1r1w"), ("trl_mac", r"trl_mac\w*"),
         ("trl_fmt", "trl_fmt"), ("trl_pack", r"trl_pack\w*"), ("trl_ctx", r"trl_ctx\w*|trl_secded_\w+|trl_regarray"),
         ("trl_i2c with the register file", r"trl_i2c\w*|trl_regfile\w*|trl_sync2"), ("trl_health", "trl_health"),
         ("shared: trl_top, reset tree, TMR register", r"trl_\w+")]
# bench code of dv/sva (checkers, formal properties, bound assertion modules), not counted
BENCH = r"(trl_\w+_checker|trl_formal_\w+|trl_\w+_sva|trl_sva_\w+)(__\w+)?"

report, waivers = open(sys.argv[1]).read().splitlines(), open(sys.argv[2]).read().splitlines()
sums = {name: [0, 0, 0, 0] for name, _ in UNITS}  # lines hit, lines, branches hit, branches
bins = {}  # hierarchy entry of one cover-group or cover-property point -> hit
ok, section, entry = True, None, None
for line in report:
    fig = re.fullmatch(r" {2,4}(\w+)\s*: [\d.]+% \(\s*(\d+)/\s*(\d+)\)", line)
    if line.endswith("Summary:"):
        section = line.split()[0]
    elif re.fullmatch(r"  \S+", line):
        entry = line.strip()
    elif fig and section == "Design" and fig[1] in ("line", "branch") and not re.fullmatch(BENCH, entry):
        names = [n for n, p in UNITS if re.fullmatch(rf"({p})(__\w+)?", entry)]
        k = 0 if fig[1] == "line" else 2
        for name in names[:1]:
            sums[name][k] += int(fig[2])
            sums[name][k + 1] += int(fig[3])
    elif fig and section == "Hierarchy" and fig[1] in ("covergroup", "user") and fig[3] == "1":
        bins[entry] = fig[2] == "1"
    elif not fig and not line.startswith("Note: "):
        print(f"coverage: unparsed report line: {line}")
        ok = False
listed = {w.split()[1]: w.split(None, 2)[2] for w in waivers if w.startswith("miss ")}
listed_bins = [(re.compile(w.split()[1]), w.split(None, 2)[2]) for w in waivers if w.startswith("miss-bin ")]
excl = [(re.compile(w.split()[1]), w.split(None, 2)[2]) for w in waivers if w.startswith("bin ")]

total = [sum(s[k] for s in sums.values()) for k in range(4)]
for name, s in list(sums.items()) + [("total", total)]:
    pct = [100.0 * s[k] / s[k + 1] if s[k + 1] else 0.0 for k in (0, 2)]
    print(f"{name}: lines {s[0]}/{s[1]}, {pct[0]:.1f} %; branches {s[2]}/{s[3]}, {pct[1]:.1f} %")
    for kind, p in zip(("lines", "branches"), pct):
        if p < FLOOR and not name.startswith("shared"):
            key = name.split()[0]
            print(f"MISS{' (listed)' * (key in listed)} {name} {kind} {p:.1f} % below {FLOOR:.0f} %: "
                  f"{listed.get(key, 'not listed')}")
            ok = ok and key in listed
if sums["trl_fc"][1] == 0:
    print("coverage: report without trl_fc figures")
    ok = False

# an entry whose only point is a bin below it is that bin, counted once
hits, zero = ([b for b, h in bins.items() if h == hit and not any(o.startswith(b + ".") for o in bins)]
              for hit in (True, False))
open_bins = [b for b in zero if not any(p.fullmatch(b) for p, _ in excl)]
missed = [b for b in open_bins if any(p.fullmatch(b) for p, _ in listed_bins)]
open_bins = [b for b in open_bins if b not in missed]
for b in missed:
    print(f"MISS (listed) bin {b}: {next(r for p, r in listed_bins if p.fullmatch(b))}")
wrong = [b for b, hit in bins.items() if hit and any(p.fullmatch(b) for p, _ in excl)]
for b in open_bins:
    print(f"BIN NOT HIT {b}")
for b in wrong:
    print(f"EXCLUDED BIN HIT {b}")
print(f"cover bins: {len(hits)} hit, {len(zero) - len(open_bins) - len(missed)} not hit and excluded, "
      f"{len(missed)} listed misses, {len(open_bins)} neither hit nor excluded, {len(wrong)} hit although excluded")
if open_bins and "bins" in listed:
    print(f"MISS (listed) {len(open_bins)} cover bins neither hit nor excluded: {listed['bins']}")
ok = ok and not wrong and (not open_bins or "bins" in listed)
sys.exit(0 if ok else 1)
