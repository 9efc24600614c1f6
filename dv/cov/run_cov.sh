#!/usr/bin/env bash
# Coverage run: the test list on the instrumented builds (verdicts as run_tests.sh gives them), the
# unit benches, the merge with verilator_coverage and the report (dv/cov/cov_report.py).
# Arguments: LIST COV_BUILD KNOWN_FAIL JOBS; UNIT_RUNS lists "name binary check-regex args..." lines;
# COV_APPEND=1 keeps the runs already in COV_BUILD (a list run in parts) and merges them too;
# COV_SKIP, a regex of test names, leaves those lines of the list out (say so with the figures).
set -u
list=$1
build=$2
known=$3
jobs=$4
dat=$build/dat
[ "${COV_APPEND:-0}" = 1 ] || rm -rf "$dat" "$build/tb_runs" "$build/unit_runs"
mkdir -p "$dat" "$build/unit_runs"
start=$SECONDS
fail=0

# One coverage file per run: the plusarg goes on the end of each line of the list.
grep -v -e '^#' -e '^\s*$' "$list" |
  awk -v skip="${COV_SKIP:-}" 'skip == "" || $2 !~ ("^(" skip ")$")' |
  awk -v d="$dat" '{ print $0, "+verilator+coverage+file+" d "/" $1 "_" $2 "_" $3 ".dat" }' \
  > "$build/list.txt"
bash dv/tb/run_tests.sh "$build/list.txt" "$build" "$known" "$jobs" | tee "$build/runs.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || fail=1

# A run that wrote no coverage file or no RESULT line crashed (timeout, abort).
crashed=0
while read -r size test seed _; do
  log=$build/tb_runs/${size}_${test}_${seed}.log
  if [ ! -s "$dat/${size}_${test}_${seed}.dat" ] || ! grep -q '^RESULT' "$log" 2>/dev/null; then
    echo "CRASH $size $test seed $seed: no coverage file or no RESULT line ($log)"
    crashed=$((crashed + 1))
  fi
done < "$build/list.txt"

# Unit benches, one line each: name binary regex-of-a-pass [plusargs].
while read -r name bin check args; do
  [ -n "$name" ] || continue
  log=$build/unit_runs/$name.log
  # shellcheck disable=SC2086  # the plusargs are words
  "$bin" $args +verilator+coverage+file+"$dat/unit_$name.dat" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q -E "$check" "$log"; then
    echo "PASS  unit $name"
  else
    echo "FAIL  unit $name (rc $rc) log $log"
    fail=1
  fi
  [ -s "$dat/unit_$name.dat" ] || { echo "CRASH unit $name: no coverage file"; crashed=$((crashed + 1)); }
done <<< "${UNIT_RUNS:-}"
[ -z "${COV_SKIP:-}" ] || echo "left out of the list: tests matching ${COV_SKIP}"
echo "runs: $(($(wc -l < "$build/list.txt"))) top-level, $(ls "$build"/unit_runs/*.log 2>/dev/null | wc -l) unit, $((SECONDS - start))s"

merged=$build/merged.dat
rm -rf "$build/annotate"
if ! verilator_coverage --write "$merged" "$dat"/*.dat > "$build/merge.log" 2>&1; then
  cat "$build/merge.log"
  echo "coverage: merge failed"
  exit 1
fi
verilator_coverage --annotate "$build/annotate" --annotate-min 1 --annotate-points "$merged" \
  > "$build/annotate.log" 2>&1 || { cat "$build/annotate.log"; echo "coverage: annotate failed"; exit 1; }
python3 dv/cov/cov_report.py --dat "$merged" --waivers dv/cov/waivers.txt --logs "$build/tb_runs" \
  --out "$build" --root . | tee "$build/report.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || { echo "coverage: report failed"; exit 1; }
echo "coverage: $((SECONDS - start))s for runs, merge and report; annotated sources in $build/annotate"
[ $crashed -eq 0 ] || { echo "coverage: $crashed runs crashed"; exit 1; }
[ $fail -eq 0 ] || { echo "coverage: failing runs (above)"; exit 1; }
