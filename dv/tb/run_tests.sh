#!/usr/bin/env bash
# Top-level test list (LIST BUILD KNOWN_FAIL JOBS), JOBS runs side by side: a line per run, the counts and the
# list's simulator CPU. Each run leaves its log, figures and, on an instrumented build, coverage file in BUILD/tb_runs.
set -u
export known=$3 build=$2 runs=$2/tb_runs cpu_limit=${TB_CPU_LIMIT:-1800}  # CPU s per run; the long list sets its own
mkdir -p "$runs"
rm -f "$runs"/*.dat  # coverage of an earlier list is not merged with this one

run_one() {  # SIZE TEST SEED PLUSARGS...
  local size=$1 test=$2 seed=$3 log=$runs/$1_$2_$3.log start=$SECONDS rc cpu k
  shift 3
  # CPU limit (a shared machine stretches wall time), and three times that of wall
  ( ulimit -t "$cpu_limit"; exec timeout $((3 * cpu_limit)) "$build/tb_$size/Vtb_top" +TEST="$test" +SEED="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+coverage+file+"${log%.log}.dat" "$@" ) > "$log" 2>&1
  rc=$?
  cpu=$(sed -n 's/^- Verilator: cpu \([0-9.]*\) s.*/\1/p' "$log" | tail -1)  # the simulator's own, load-independent
  set -- "$size $test seed $seed ($((SECONDS - start)) s wall, ${cpu:-?} s CPU)"
  if [ $rc -eq 0 ] && grep -q '^RESULT PASS' "$log"; then echo "PASS  $1"
  elif [ -f "$known" ] && k=$(grep -m1 -E "^($test|$size/$test)([[:space:]]|$)" "$known"); then echo "KNOWN $1: $k"
  else echo "FAIL  $1 log $log: $(grep -m1 -E '^(ERROR|MISMATCH|RESULT|%Error)' "$log")"
  fi
}
export -f run_one

grep -v -e '^#' -e '^\s*$' "$1" | xargs -P "$4" -L 1 bash -c 'run_one "$@"' _ | sort -b -k2,2 -k3,3 -k5,5n > "$runs/results.txt"
cat "$runs/results.txt"
n() { grep -c "^$1 " "$runs/results.txt"; }
[ "$(n KNOWN)" -eq 0 ] || echo "$(n KNOWN) known failures (dv/tests/known_fail.txt), not counted"
echo "$(n PASS) passed, $(n FAIL) failed; simulator CPU" \
  "$(sed -n 's/.* wall, \([0-9.]*\) s CPU).*/\1/p' "$runs/results.txt" | awk '{ t += $1 } END { printf "%.0f", t }') s"
[ "$(n FAIL)" -eq 0 ]
