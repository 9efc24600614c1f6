#!/usr/bin/env python3
# Coverage report of rtl/: lines and branch arms per file and unit from a merged Verilator
# coverage.dat, waivers applied, and the bench's cover crosses merged over the run logs.
import argparse
import glob
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_ARMS = {"if", "elsif", "else", "case"}  # Verilator line points that are one arm each

# Unit of each RTL file by name (the top's units; shared cells and interfaces under "common").
UNITS = [
    ("trl_fc", r"^trl_fc\.sv$"),
    ("trl_in", r"^trl_in(_module)?\.sv$"),
    ("trl_mac", r"^trl_mac(_\w+)?\.sv$"),
    ("trl_fmt", r"^trl_fmt\.sv$"),
    ("trl_pack", r"^trl_pack(_\w+)?\.sv$"),
    ("trl_ctx", r"^trl_(ctx(_\w+)?|regarray|secded_enc|secded_dec)\.sv$"),
    ("trl_i2c", r"^trl_(i2c(_\w+)?|regfile(_\w+)?)\.sv$"),
    ("trl_health", r"^trl_health\.sv$"),
    ("trl_top", r"^trl_top\.sv$"),
]


# Cover crosses of the bench: dimension names and value names, in the bench's index order.
CROSSES = {
    "ctx": [("state", ["IDLE", "LOADING", "CHECKING", "ARMED", "SWAP", "COPY", "RETURN"]),
            ("target", ["quar", "own", "staging"]),
            ("fc", ["none", "BCR", "RESYNC", "TEST", "LINK_RESET", "invalid"]),
            ("clear_busy", ["0", "1"]),
            ("training", ["0", "1"])],
    "regs": [("report_corrected", ["0", "1"]),
             ("corrected", ["0", "1"]),
             ("modules", ["all_quar", "some_quar", "none_quar"]),
             ("orbit", ["short", "long"]),
             ("test", ["none", "zero_pattern", "pattern"]),
             ("commit", ["IDLE", "LOADING", "CHECKING", "ARMED", "SWAP_RETURN"])],
}


class ReportError(Exception):
    pass


def unit_of(path):
    name = os.path.basename(path)
    if name.endswith("_if.sv"):
        return "common"
    for unit, pattern in UNITS:
        if re.match(pattern, name):
            return unit
    return "common"


def parse_lines_field(text):
    lines = set()
    for tok in text.split(","):
        if not tok:
            continue
        if "-" in tok:
            a, b = tok.split("-", 1)
            lines.update(range(int(a), int(b) + 1))
        else:
            lines.add(int(tok))
    return lines


def read_dat(path, root):
    """Line and branch points in rtl/ as (file, line, col, comment, lines, count), and the bench's
    cover properties as (file, line, hierarchy, count)."""
    points = []
    covers = []
    rx = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as f:
        for n, raw in enumerate(f, 1):
            raw = raw.rstrip("\n")
            if raw.startswith("#") or not raw:
                continue
            m = rx.match(raw)
            if not m:
                raise ReportError(f"{path}:{n}: unparsed line: {raw[:80]}")
            fields = {}
            for item in m.group(1).split("\001")[1:]:
                if "\002" not in item:
                    raise ReportError(f"{path}:{n}: unparsed key: {item[:40]}")
                k, v = item.split("\002", 1)
                fields[k] = v
            kind = fields.get("t")
            file = fields.get("f", "")
            if os.path.isabs(file):
                file = os.path.relpath(file, root)
            if kind == "user" and file.startswith("dv/"):
                covers.append((file, fields.get("l", "0"), fields.get("h", ""), int(m.group(2))))
                continue
            if kind not in ("line", "branch") or not file.startswith("rtl/"):
                continue
            try:
                line = int(fields["l"])
                span = parse_lines_field(fields.get("S", "")) | {line}
            except (KeyError, ValueError):
                raise ReportError(f"{path}:{n}: point without a line: {raw[:80]}")
            comment = fields.get("o", "")
            if kind == "branch" and comment not in BRANCH_ARMS:
                comment = "branch " + comment
            points.append((file, line, fields.get("n", "0"), comment, span, int(m.group(2))))
    return points, covers


def read_waivers(path, root):
    """(line waivers {(file, line): reason}, bin waivers [(cross, {dim: value}, reason)], used)"""
    lines = {}
    bins = []
    entries = []
    if not os.path.exists(path):
        raise ReportError(f"{path}: waiver file missing")
    with open(path, encoding="utf-8") as f:
        for n, raw in enumerate(f, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            pat = re.match(r"^line\s+(rtl/[^:\s]+):/(.+?)/\s+(\S.*)$", text)
            parts = text.split(None, 2)
            if not pat and len(parts) < 3:
                raise ReportError(f"{path}:{n}: a waiver needs a kind, a place and a reason")
            kind, where, reason = ("line", f"{pat.group(1)}:/{pat.group(2)}/", pat.group(3)) \
                if pat else parts
            if kind == "line":
                m = re.match(r"^(rtl/[^:]+):(\d+)$", where)
                if m:
                    hits = [(m.group(1), int(m.group(2)))]
                elif pat:
                    src = os.path.join(root, pat.group(1))
                    if not os.path.exists(src):
                        raise ReportError(f"{path}:{n}: no file {pat.group(1)}")
                    with open(src, encoding="utf-8") as s:
                        hits = [(pat.group(1), i) for i, t in enumerate(s, 1)
                                if re.search(pat.group(2), t)]
                else:
                    raise ReportError(f"{path}:{n}: unparsed place {where}")
                for h in hits:
                    lines[h] = reason
                entries.append((n, kind, where, reason, hits))
            elif kind == "bin":
                # bin CROSS:dim=value,dim=value (missing dims match any value)
                cross, _, spec = where.partition(":")
                if cross not in CROSSES:
                    raise ReportError(f"{path}:{n}: unknown cross {cross}")
                dims = dict(CROSSES[cross])
                want = {}
                for item in filter(None, spec.split(",")):
                    d, _, v = item.partition("=")
                    if d not in dims:
                        raise ReportError(f"{path}:{n}: cross {cross} has no dimension {d}")
                    allowed = v.split("|")
                    for a in allowed:
                        if a not in dims[d]:
                            raise ReportError(f"{path}:{n}: {d} has no value {a}")
                    want[d] = set(allowed)
                bins.append((cross, want, reason))
                entries.append((n, kind, where, reason, None))
            else:
                raise ReportError(f"{path}:{n}: unknown kind {kind}")
    return lines, bins, entries


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def coverage_tables(points, waived):
    """Per file and unit: line and branch sets with their hit state."""
    line_cnt = defaultdict(int)  # (file, line) -> max count
    arm_cnt = defaultdict(int)  # (file, line, col, comment) -> summed count
    for file, line, col, comment, span, count in points:
        for ln in span:
            key = (file, ln)
            line_cnt[key] = max(line_cnt[key], count)
        if comment in BRANCH_ARMS or comment.startswith("branch "):
            arm_cnt[(file, line, col, comment)] += count
    per_file = defaultdict(lambda: [0, 0, 0, 0])  # lines hit, total, arms hit, total
    uncovered = []
    waived_lines = 0
    waived_arms = 0
    for (file, ln), c in line_cnt.items():
        if (file, ln) in waived:
            waived_lines += 1
            continue
        per_file[file][1] += 1
        if c > 0:
            per_file[file][0] += 1
        else:
            uncovered.append((file, ln, "line"))
    for (file, ln, col, comment), c in arm_cnt.items():
        if (file, ln) in waived:
            waived_arms += 1
            continue
        per_file[file][3] += 1
        if c > 0:
            per_file[file][2] += 1
        else:
            uncovered.append((file, ln, f"branch {comment} col {col}"))
    return per_file, uncovered, waived_lines, waived_arms


def read_covbins(log_dir):
    """Union of the COVBINS lines of every log: cross -> (hits per bin, runs, samples)."""
    merged = {}
    rx = re.compile(r"^COVBINS (\w+) dims ([\d,]+) samples (\d+) hits((?: \d+:\d+)*)\s*$")
    for log in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        with open(log, encoding="utf-8", errors="replace") as f:
            for raw in f:
                if not raw.startswith("COVBINS"):
                    continue
                m = rx.match(raw)
                if not m:
                    raise ReportError(f"{log}: unparsed cover line: {raw[:80]}")
                name = m.group(1)
                dims = [int(x) for x in m.group(2).split(",")]
                if name not in CROSSES or dims != [len(v) for _, v in CROSSES[name]]:
                    raise ReportError(f"{log}: cross {name} dims {dims} differ from the report's table")
                total = 1
                for d in dims:
                    total *= d
                entry = merged.setdefault(name, [defaultdict(int), 0, 0, total])
                entry[1] += 1
                entry[2] += int(m.group(3))
                for pair in m.group(4).split():
                    i, c = pair.split(":")
                    if int(i) >= total:
                        raise ReportError(f"{log}: bin {i} outside cross {name}")
                    entry[0][int(i)] += int(c)
    return merged


def bin_values(cross, idx):
    dims = CROSSES[cross]
    vals = []
    for name, values in reversed(dims):
        vals.append((name, values[idx % len(values)]))
        idx //= len(values)
    return list(reversed(vals))


def main():
    ap = argparse.ArgumentParser(description="coverage report of rtl/")
    ap.add_argument("--dat", required=True, help="merged coverage.dat")
    ap.add_argument("--waivers", required=True)
    ap.add_argument("--logs", required=True, help="folder of the run logs (COVBINS lines)")
    ap.add_argument("--out", required=True, help="folder for uncovered.txt and bins_missed.txt")
    ap.add_argument("--root", default=".")
    args = ap.parse_args()
    root = os.path.abspath(args.root)

    points, covers = read_dat(args.dat, root)
    if not points:
        raise ReportError(f"{args.dat}: no line points in rtl/")
    waived, bin_waivers, entries = read_waivers(args.waivers, root)
    per_file, uncovered, waived_lines, waived_arms = coverage_tables(points, waived)

    print(f"{'file':34} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for file in sorted(per_file, key=lambda f: (unit_of(f), f)):
        lh, lt, bh, bt = per_file[file]
        u = per_unit[unit_of(file)]
        for i, v in enumerate((lh, lt, bh, bt)):
            u[i] += v
        print(f"{file:34} {lh:>7}/{lt:<7} {pct(lh, lt):6.1f}% {bh:>7}/{bt:<7} {pct(bh, bt):6.1f}%")
    print()
    print(f"{'unit':34} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    tot = [0, 0, 0, 0]
    order = [u for u, _ in UNITS] + ["common"]
    for unit in order:
        if unit not in per_unit:
            continue
        lh, lt, bh, bt = per_unit[unit]
        for i, v in enumerate((lh, lt, bh, bt)):
            tot[i] += v
        print(f"{unit:34} {lh:>7}/{lt:<7} {pct(lh, lt):6.1f}% {bh:>7}/{bt:<7} {pct(bh, bt):6.1f}%")
    lh, lt, bh, bt = tot
    print(f"{'total rtl/':34} {lh:>7}/{lt:<7} {pct(lh, lt):6.1f}% {bh:>7}/{bt:<7} {pct(bh, bt):6.1f}%")
    line_waivers = [e for e in entries if e[1] == "line"]
    print(f"waived: {waived_lines} lines and {waived_arms} branch arms by {len(line_waivers)} waivers")
    for n, _, where, reason, hits in line_waivers:
        if not hits:
            print(f"  waiver line {n} ({where}) matches no line")

    # Uncovered lines by unit, with the source text, for the annotated review.
    os.makedirs(args.out, exist_ok=True)
    src_cache = {}

    def src(file, ln):
        if file not in src_cache:
            try:
                with open(os.path.join(root, file), encoding="utf-8") as s:
                    src_cache[file] = s.read().split("\n")
            except OSError:
                src_cache[file] = []
        text = src_cache[file]
        return text[ln - 1].strip() if 0 < ln <= len(text) else ""

    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as out:
        for unit in order:
            rows = sorted((f, ln, what) for f, ln, what in uncovered if unit_of(f) == unit)
            if not rows:
                continue
            out.write(f"== {unit}: {len(rows)} uncovered\n")
            for f, ln, what in rows:
                out.write(f"{f}:{ln}: {what}: {src(f, ln)}\n")

    # Cover crosses of the bench, merged over the runs.
    merged = read_covbins(args.logs)
    missed_path = os.path.join(args.out, "bins_missed.txt")
    with open(missed_path, "w", encoding="utf-8") as missed:
        for cross in CROSSES:
            if cross not in merged:
                print(f"cover {cross}: no run printed it")
                continue
            hits, runs, samples, total = merged[cross]
            unreachable = {}
            for i in range(total):
                vals = dict(bin_values(cross, i))
                for c, want, reason in bin_waivers:
                    if c == cross and all(vals[d] in v for d, v in want.items()):
                        unreachable[i] = reason
                        break
            hit = sum(1 for i in hits if hits[i] > 0)
            hit_unreach = sorted(i for i in hits if i in unreachable)
            reach = total - len(unreachable)
            hit_reach = hit - len(hit_unreach)
            print(f"cover {cross}: {hit}/{total} bins over {runs} runs ({samples} crossings); "
                  f"{len(unreachable)} unreachable (waivers); reachable {hit_reach}/{reach} "
                  f"{pct(hit_reach, reach):.1f}%")
            for i in hit_unreach:
                print(f"  cover {cross}: bin {i} ({bin_values(cross, i)}) hit but waived as unreachable")
            missed.write(f"== {cross}: reachable bins not hit\n")
            for i in range(total):
                if i not in unreachable and hits.get(i, 0) == 0:
                    vals = " ".join(f"{d}={v}" for d, v in bin_values(cross, i))
                    missed.write(f"{cross} {i}: {vals}\n")
    # Cover properties of the bench and checkers (dv/), merged over instances.
    prop = defaultdict(int)
    for file, line, hier, count in covers:
        prop[(file, int(line))] += count
    prop_missed = sorted(k for k, c in prop.items() if c == 0)
    print(f"cover properties (dv/): {len(prop) - len(prop_missed)}/{len(prop)} hit"
          + ("; not hit: " + ", ".join(f"{f}:{ln}" for f, ln in prop_missed) if prop_missed else ""))
    print(f"uncovered lines: {os.path.join(args.out, 'uncovered.txt')}; missed bins: {missed_path}")
    line_pct = pct(lh, lt)
    br_pct = pct(bh, bt)
    if line_pct >= TARGET and br_pct >= TARGET:
        print(f"coverage: met (line {line_pct:.1f}%, branch {br_pct:.1f}%, target {TARGET:.0f}%)")
    else:
        misses = []
        if line_pct < TARGET:
            misses.append(f"line {line_pct:.1f}% < {TARGET:.0f}%")
        if br_pct < TARGET:
            misses.append(f"branch {br_pct:.1f}% < {TARGET:.0f}%")
        print("coverage: MISS " + ", ".join(misses))


if __name__ == "__main__":
    try:
        main()
    except (ReportError, OSError) as e:
        print(f"coverage report: {e}", file=sys.stderr)
        sys.exit(1)
