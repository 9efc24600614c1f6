#!/usr/bin/env bash
# Mutation run of dv/mutants/mutants.tsv on scratch copies (never rtl/): build, run each row's test, one
# line per row and the counts per unit; fails unless every row is killed, proved equivalent or waived (at
# most two).
set -u
table=$1
out=$(realpath -m "$2")
jobs=${3:-3}
shift 3
ids=" $* "
root=$(pwd)
builds=${MUT_BUILDS:-1}  # builds side by side, sharing the jobs
build_timeout=${MUT_BUILD_TIMEOUT:-2400}
run_timeout=${MUT_RUN_TIMEOUT:-900}
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache} CCACHE_BASEDIR=$out CCACHE_NOHASHDIR=1
objcache=$(command -v ccache || true)
rm -rf "$out/copies" "$out/runs"
mkdir -p "$out/copies" "$out/runs"

# id unit file class old new build test seed plusargs waiver result; "-" is an empty field
rows=$(grep -v -e '^#' -e '^id	' -e '^\s*$' "$table" | awk -F'\t' -v ids="$ids" 'ids == "  " || index(ids, " " $1 " ")')
[ -n "$rows" ] || { echo "no rows selected"; exit 1; }

copy_tree() {
  mkdir -p "$1"
  cp -r "$root/Makefile" "$root/rtl" "$root/dv" "$1/"
  sed -i "s/--build-jobs [0-9]*/--build-jobs $build_jobs/" "$1"/dv/unit/*.mk  # the runner's job limit
}

# apply ID RTL_DIR FILE OLD NEW [SELECT]: the changed file in runs/ID.file, or the reason in runs/ID.error
apply() {
  local id=$1
  shift
  python3 "$root/dv/mutants/mutate.py" "$@" > "$out/runs/$id.file" 2>&1 || mv "$out/runs/$id.file" "$out/runs/$id.error"
}

# Schema copy of a bench: every row of that bench behind its own select, +MUTANT=<n> (mutant schema).
make_schema() {
  local bench=$1 src=$out/copies/$1/src id file old new
  copy_tree "$src"
  printf '%s\n' "// Scratch copy only: the mutant select, +MUTANT=<n> (0 is the design)." \
    "package trl_mutant_pkg;" "  int active = select();" "  function automatic int select();" \
    "    int n;" "    if (!\$value\$plusargs(\"MUTANT=%d\", n)) n = 0;" "    return n;" "  endfunction" \
    "endpackage" > "$src/rtl/trl_mutant_pkg.sv"
  sed -i '0,/^rtl\/trl_pkg.sv$/s//&\nrtl\/trl_mutant_pkg.sv/' "$src/rtl/trl_common.f"
  sed -i 's|rtl/trl_pkg.sv|& rtl/trl_mutant_pkg.sv|' "$src"/dv/unit/*.mk
  while IFS=$'\t' read -r id _ file _ old new b _; do
    [ "$b" = "$bench" ] || continue
    apply "$id" "$src/rtl" "$file" "$old" "$new" "$((10#${id#M}))"
  done <<< "$rows"
}

# build NAME BENCH: the copy under copies/NAME/src into copies/NAME; the binary's path in copies/NAME/bin.
build() {
  local name=$1 bench=$2 dir=$out/copies/$1 target bin
  local -a args=()
  case $bench in
    small | large)
      target=$dir/tb_$bench/Vtb_top bin=$target
      # the bench flags of dv/tb/tb.mk, no coverage, -O0 (about 100 MB of C++ per copy)
      read -r -a args <<< "TB_BUILD=$dir TB_JOBS=$build_jobs TB_COV= ${MUT_OPT:-OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0}" ;;
    unit_pack_*) target=unit_pack_build_${bench#unit_pack_} bin=$dir/$bench/Vtb_pack args=("PACK_OUT=$dir") ;;
    unit_i2c) target=unit_i2c_build bin=$dir/unit_i2c/Vtb_i2c args=("I2C_OUT=$dir") ;;
    *) echo "unknown bench $bench" > "$dir/build.log"; return 1 ;;
  esac
  [ -n "$objcache" ] && args+=("OBJCACHE=$objcache")
  if { time timeout "$build_timeout" make -C "$dir/src" --no-print-directory "${args[@]}" "$target" \
       > "$dir/build.log" 2>&1; } 2> "$dir/time" && [ -x "$bin" ]; then
    echo "$bin" > "$dir/bin"
  fi
  echo "build $name ($bench): $([ -f "$dir/bin" ] && echo ok || echo FAILED), $(cat "$dir/time")" >> "$out/builds.txt"
  rm -rf "$dir/src" "$dir"/*/*.o
}

build_job() {  # BENCH
  make_schema "$1"
  build "$1" "$1"
}

# run KEY COPY BENCH TEST SEED PLUSARGS SELECT: verdict PASS, FAIL (test, assertion or cycle watchdog)
# or NONE (build error, time-out, crash, no result line); the log's first failure line.
run_job() {
  local key=$1 copy=$2 bench=$3 test=$4 seed=$5 plusargs=$6 select=$7 log=$out/runs/$1.log rc bin
  local -a args
  [ "$plusargs" = "-" ] && plusargs=""
  if [ -f "$out/runs/$key.error" ]; then
    echo "NONE not applied: $(head -c 150 "$out/runs/$key.error")" > "$out/runs/$key.verdict"
    return
  fi
  if ! bin=$(cat "$out/copies/$copy/bin" 2>/dev/null); then
    echo "NONE build error ($copy: $(grep -m1 -E '%Error|error:' "$out/copies/$copy/build.log" | cut -c1-150))" \
      > "$out/runs/$key.verdict"
    return
  fi
  case $bench in
    small | large) args=("+TEST=$test" "+SEED=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed" +MAX_ERRORS=1 "+MUTANT=$select") ;;
    *) args=("+seed=$seed" "+MUTANT=$select") ;;
  esac
  # shellcheck disable=SC2086
  { time timeout "$run_timeout" "$bin" "${args[@]}" $plusargs > "$log" 2>&1; } 2> "$out/runs/$key.time"
  rc=$?
  local fail pass_re='^RESULT PASS|^tb_pack N=.* PASS$|^tb_i2c seed=.* PASS$'
  fail=$(grep -m1 -E '^RESULT FAIL|Assertion failed|%Error: .*\.sv:[0-9]+|%Fatal: .*\.sv:[0-9]+|^tb_(pack|i2c) .* FAIL$' "$log" | cut -c1-150)
  if [ $rc -eq 124 ]; then echo "NONE time-out after $run_timeout s"
  elif [ $rc -ge 128 ]; then echo "NONE crash (signal $((rc - 128)))"
  elif [ -n "$fail" ]; then echo "FAIL ($(cat "$out/runs/$key.time")): $fail"
  elif [ $rc -eq 0 ] && grep -q -E "$pass_re" "$log"; then echo "PASS ($(cat "$out/runs/$key.time"))"
  else echo "NONE no result line (rc $rc)"
  fi > "$out/runs/$key.verdict"
}

# prove ID FILE OLD NEW: eqy of the design against the row's fault, dv/mutants/eqy/ID.eqy.
prove_job() {
  local dir=$out/copies/eqy_$1
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r "$root/rtl" "$dir/gold/"
  cp -r "$root/rtl" "$dir/gate/"
  python3 "$root/dv/mutants/mutate.py" "$dir/gate/rtl" "$2" "$3" "$4" > /dev/null || return
  { time (cd "$dir" && timeout "$run_timeout" eqy -j 1 -f "$root/dv/mutants/eqy/$1.eqy" -d run > eqy.log 2>&1); } \
    2> "$dir/time" && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log" \
    && echo "proved by eqy ($(cat "$dir/time"))" > "$out/runs/$1.proof"
}
export TIMEFORMAT='%R s wall, %U s user + %S s sys'
export -f copy_tree apply make_schema build build_job run_job prove_job
export root out jobs build_jobs build_timeout run_timeout objcache rows

# Builds: one schema copy per bench, the top-level ones first (the longest).
cut -f7 <<< "$rows" | sort -u > "$out/builds.list"  # small, large before unit_*
builds=$(( $(wc -l < "$out/builds.list") < builds ? $(wc -l < "$out/builds.list") : builds ))
build_jobs=$((jobs / builds > 0 ? jobs / builds : 1))
: > "$out/builds.txt"
start=$SECONDS
each='IFS=$'"'\t'"' read -r -a a <<< "$1"; "${a[@]}"'  # one tab-separated job line: function and arguments
sed 's/^/build_job\t/' "$out/builds.list" | tr '\n' '\0' | xargs -0 -P "$builds" -n 1 bash -c "$each" _
build_time=$((SECONDS - start))

# Runs: first each row's test once on its unmutated copy (+MUTANT=0; a kill needs it passing), then
# the proofs and the rows of every unit whose unmutated runs all passed; a unit with a failing one
# waits (its share is still to come) and its rows have no verdict.
base_key() { tr -c 'A-Za-z0-9_\n' '_' <<< "base_$1_$2_$3_$4"; }
while IFS=$'\t' read -r _ _ _ _ _ _ bench test seed plusargs _; do
  printf 'run_job\t%s\t%s\t%s\t%s\t%s\t%s\t0\n' "$(base_key "$bench" "$test" "$seed" "$plusargs")" \
    "$bench" "$bench" "$test" "$seed" "$plusargs"
done <<< "$rows" | sort -u > "$out/base.list"
tr '\n' '\0' < "$out/base.list" | xargs -0 -P "$jobs" -n 1 bash -c "$each" _
waiting=$(while IFS=$'\t' read -r _ unit _ _ _ _ bench test seed plusargs _; do
  grep -qs '^PASS' "$out/runs/$(base_key "$bench" "$test" "$seed" "$plusargs").verdict" || echo "$unit"
done <<< "$rows" | sort -u)
while IFS=$'\t' read -r id unit file _ old new bench test seed plusargs waiver _; do
  grep -qxF "$unit" <<< "$waiting" && continue
  [[ $waiver == equivalent* ]] && printf 'prove_job\t%s\t%s\t%s\t%s\n' "$id" "$file" "$old" "$new"
  printf 'run_job\t%s\t%s\t%s\t%s\t%s\t%s\t%d\n' "$id" "$bench" "$bench" "$test" "$seed" "$plusargs" "$((10#${id#M}))"
done <<< "$rows" | sort > "$out/runs.list"  # proofs first, the longest jobs
tr '\n' '\0' < "$out/runs.list" | xargs -0 -P "$jobs" -n 1 bash -c "$each" _

# Verdicts: killed (the test fails, its baseline passes), equivalent (survived, eqy proof), waived
# (survived, reason in the waiver column), survived, or no verdict.
while IFS=$'\t' read -r id unit file _ _ _ bench test seed plusargs waiver _; do
  v=$(cat "$out/runs/$id.verdict" 2>/dev/null || echo "NONE not run (an unmutated run of $unit failed)")
  base=$(cat "$out/runs/$(base_key "$bench" "$test" "$seed" "$plusargs").verdict" 2>/dev/null || echo "NONE not run")
  at=$(cat "$out/runs/$id.file" 2>/dev/null)
  [ -n "$at" ] && [ "$at" != "$file" ] && v="$v; line moved to $at"
  if [[ $base != PASS* ]]; then state=NO-VERDICT v="$v; baseline: $base"
  elif [[ $v == FAIL* ]]; then state=KILLED
  elif [[ $v != PASS* ]]; then state=NO-VERDICT
  elif [[ $waiver == equivalent* ]] && [ -f "$out/runs/$id.proof" ]; then state=EQUIVALENT v="$v; $(cat "$out/runs/$id.proof")"
  elif [[ $waiver == equivalent* ]]; then state=SURVIVED v="$v; equivalence not proved (copies/eqy_$id/eqy.log)"
  elif [ "$waiver" != "-" ]; then state=WAIVED v="$v; waived: $waiver"
  else state=SURVIVED
  fi
  printf '%-10s %s %s %s %s seed %s: %s\n' "$state" "$id" "$unit" "$bench" "$test" "$seed" "$v"
done <<< "$rows" | tee "$out/results.txt"
cat "$out/builds.txt"
n() { grep -c "^$1 " "$out/results.txt"; }
cpu() { cat "$@" 2>/dev/null | awk '{ s += $4 + $8 } END { printf "%.0f", s }'; }
echo "wall: builds $build_time s, whole run $((SECONDS - start)) s ($jobs jobs, $builds builds side by side);" \
  "CPU: builds $(cpu $(ls "$out"/copies/*/time | grep -v /eqy_)) s, runs and proofs $(cpu "$out"/runs/*.time "$out"/copies/eqy_*/time) s"
awk '{ n[$3]++; k[$3 " " tolower($1)]++ }
     END { for (u in n) { line = "unit " u ": " n[u] (n[u] == 1 ? " row" : " rows")
                          for (s in k) if (index(s, u " ") == 1) line = line ", " k[s] " " substr(s, length(u) + 2)
                          print line } }' "$out/results.txt" | sort
echo "units whose share is still to come:" ${waiting:-none}
echo "mutants: $(n KILLED) killed, $(n EQUIVALENT) equivalent, $(n WAIVED) waived, $(n SURVIVED) survived, $(n NO-VERDICT) without a verdict"
[ "$(n SURVIVED)" -eq 0 ] && [ "$(n NO-VERDICT)" -eq 0 ] && [ "$(n WAIVED)" -le 2 ]
