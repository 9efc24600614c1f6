#!/usr/bin/env bash
# Equivalence proof of one table row with eqy (dv/mutants/eqy/<id>.eqy): gold is rtl/ (or commit
# MUT_REV), gate the same with the row's fault. Arguments: ID BUILD_DIR [EQY_JOBS].
set -euo pipefail
id=$1
dir=$(realpath -m "$2")/mutants/eqy_$id
jobs=${3:-1}
root=$(pwd)
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ _ file _ old new _ <<< "$row"
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
for side in gold gate; do
  if [ -n "${MUT_REV:-}" ]; then
    git -C "$root" archive "$MUT_REV" rtl | tar -x -C "$dir/$side"
  else
    cp -r "$root/rtl" "$dir/$side/"
  fi
done
python3 - "$dir/gate/rtl/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
assert text.count(old) == 1, f"old text found {text.count(old)} times"
open(path, "w").write(text.replace(old, new))
PY
cd "$dir"
eqy -j "$jobs" -f "$root/dv/mutants/eqy/$id.eqy" -d "$dir/run" > eqy.log 2>&1 || true
grep -E "Successfully proved|Failed to prove|PASS|FAIL" eqy.log | tail -n 3
grep -q "Successfully proved designs equivalent" eqy.log
