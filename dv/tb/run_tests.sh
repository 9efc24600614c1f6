#!/usr/bin/env bash
# Runs the top-level test list in parallel; one line per run, then "N passed, N failed" and the
# simulator CPU of the whole list.
# Usage: run_tests.sh LIST BUILD_DIR KNOWN_FAIL_FILE JOBS. Each run writes its log and, on an
# instrumented build, its coverage file into BUILD_DIR/tb_runs.
set -u
list=$1
build=$2
known=$3
jobs=${4:-$(nproc)}
export cpu_limit=${TB_CPU_LIMIT:-1800}  # CPU seconds per run; the long list sets its own
runs=$build/tb_runs
mkdir -p "$runs"
rm -f "$runs"/*.dat  # coverage of an earlier list is not merged with this one

run_one() {
  local size=$1 test=$2 seed=$3 runs=$4 build=$5
  shift 5
  local log=$runs/${size}_${test}_${seed}.log
  local start=$SECONDS
  # guard: cpu_limit of CPU (a shared machine stretches wall time), and three times that of wall
  ( ulimit -t "$cpu_limit"; exec timeout $((3 * cpu_limit)) "$build/tb_$size/Vtb_top" +TEST="$test" +SEED="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+coverage+file+"${log%.log}.dat" \
    "$@" ) > "$log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q '^RESULT PASS' "$log"; then verdict=PASS; fi
  # wall time and the simulator's own CPU time (load-independent), one token
  local cpu
  cpu=$(sed -n 's/^- Verilator: cpu \([0-9.]*\) s.*/\1/p' "$log" | tail -1)
  echo "$verdict $size $test $seed $((SECONDS - start))s-wall,${cpu:-?}s-cpu $log"
}
export -f run_one

results=$(grep -v -e '^#' -e '^\s*$' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'size=$0 test=$1 seed=$2; shift 2; run_one "$size" "$test" "$seed" '"$runs $build"' "$@"')

passed=0
failed=0
known_failed=0
while read -r verdict size test seed secs log; do
  figures=$(grep -h '^FIGURE' "$log" | grep -v -e 'frames checked' -e 'register reads compared' | head -3 | sed 's/^FIGURE //' | paste -sd ';' -)
  figures="$figures$(grep -h -m1 '^COVER' "$log" | sed 's/^COVER / cover: /')"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS  $size $test seed $seed ($secs) $figures"
  elif [ -f "$known" ] && grep -q -E "^($test|$size/$test)([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $size $test seed $seed ($secs): $(grep -E "^($test|$size/$test)([[:space:]]|$)" "$known" | head -1)"
  else
    failed=$((failed + 1))
    echo "FAIL  $size $test seed $seed ($secs) log $log: $(grep -m1 -E '^(ERROR|MISMATCH|RESULT|%Error)' "$log")"
  fi
done <<< "$(echo "$results" | sort -k2,2 -k3,3 -k4,4n)"

[ $known_failed -gt 0 ] && echo "$known_failed known failures (dv/tests/known_fail.txt), not counted"
# the list's simulator CPU, the figure CI time is estimated from
cpu_total=$(echo "$results" | sed -n 's/.*s-wall,\([0-9.]*\)s-cpu .*/\1/p' | awk '{ t += $1 } END { printf "%.0f", t }')
echo "$passed passed, $failed failed; simulator CPU ${cpu_total} s"
[ $failed -eq 0 ]
