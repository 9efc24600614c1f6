#!/usr/bin/env bash
# make mutants: every row of the table behind its own +MUTANT select in one scratch copy (never rtl/), each row's
# test on it after its unmutated run; fails unless every row is killed, proved equivalent or waived (at most two).
set -u
table=$1 out=$(realpath -m "$2") jobs=$3
shift 3
root=$PWD copy=$out/copy
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache} CCACHE_BASEDIR=$out CCACHE_NOHASHDIR=1
export TIMEFORMAT='%R s wall, %U s user + %S s sys' build_timeout=${MUT_BUILD_TIMEOUT:-2400} run_timeout=${MUT_RUN_TIMEOUT:-900}
rm -rf "$copy" "$out/runs"
mkdir -p "$out/runs"
# id unit file class old new build test seed plusargs waiver result; "-" is an empty field
rows=$(grep -v -e '^#' -e '^id	' -e '^\s*$' "$table" | awk -F'\t' -v ids=" $* " 'ids == "  " || index(ids, " " $1 " ")')
[ -n "$rows" ] || { echo "no rows selected"; exit 1; }

start=$SECONDS
# The schema copy: trl_mutant_pkg reads +MUTANT=<n> (0 is the design), each row's line becomes its select.
mkdir -p "$copy"
cp -r Makefile rtl dv "$copy/"
cp dv/mutants/trl_mutant_pkg.sv "$copy/rtl/"
sed -i '0,/^rtl\/trl_pkg.sv$/s//&\nrtl\/trl_mutant_pkg.sv/' "$copy/rtl/trl_common.f"
sed -i -e 's|rtl/trl_pkg.sv|& rtl/trl_mutant_pkg.sv|' -e "s/--build-jobs [0-9]*/--build-jobs $jobs/" "$copy"/dv/unit/*.mk
while IFS=$'\t' read -r id _ file _ old new _; do
  python3 dv/mutants/mutate.py "$copy/rtl" "$file" "$old" "$new" "$((10#${id#M}))" > "$out/runs/$id.file" 2>&1 ||
    mv "$out/runs/$id.file" "$out/runs/$id.error"
done <<< "$rows"

bin() {  # BENCH: the copy's binary of that bench and its make target
  case $1 in
    small | large) echo "$copy/build/tb_$1/Vtb_top build/tb_$1/Vtb_top" ;;
    unit_pack_*) echo "$copy/build/$1/Vtb_pack unit_pack_build_${1#unit_pack_}" ;;
    unit_i2c) echo "$copy/build/unit_i2c/Vtb_i2c unit_i2c_build" ;;
  esac
}
# Every bench of the rows, -k so one failing build leaves the others; the top benches without coverage, at -O0.
targets=$(cut -f7 <<< "$rows" | sort -u | while read -r b; do bin "$b"; done | cut -d' ' -f2)
# shellcheck disable=SC2086
{ time timeout "$build_timeout" make -C "$copy" --no-print-directory -k TB_BUILD=build PACK_OUT=build I2C_OUT=build \
  TB_JOBS="$jobs" TB_COV= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $targets > "$out/build.log" 2>&1; } 2> "$out/build.time"
build_time=$((SECONDS - start))
rm -f "$copy"/build/*/*.o

# run KEY BENCH TEST SEED PLUSARGS SELECT: PASS, FAIL (result line, assertion, cycle watchdog) or NONE (not
# applied, build error, time-out, crash, no result line), with the log's first failure line.
run() {
  local log=$out/runs/$1.log rc fail
  local -a args=("+MUTANT=$6") plus
  local b=$(bin "$2")
  b=${b%% *}
  if [ -f "$out/runs/$1.error" ]; then echo "NONE not applied: $(head -c 150 "$out/runs/$1.error")"
  elif [ ! -x "$b" ]; then echo "NONE build error ($(grep -m1 -E '%Error|error:|Terminated' "$out/build.log" | cut -c1-150))"
  else
    case $2 in
      small | large) args+=("+TEST=$3" "+SEED=$4" +verilator+rand+reset+2 "+verilator+seed+$4" +MAX_ERRORS=1) ;;
      *) args+=("+seed=$4") ;;
    esac
    [ "$5" = - ] || { read -r -a plus <<< "$5"; args+=("${plus[@]}"); }
    { time timeout "$run_timeout" "$b" "${args[@]}" > "$log" 2>&1; } 2> "$out/runs/$1.time"
    rc=$?
    fail=$(grep -m1 -E '^RESULT FAIL|Assertion failed|%(Error|Fatal): .*\.sv:[0-9]+|^tb_(pack|i2c) .* FAIL$' "$log" | cut -c1-150)
    if [ $rc -eq 124 ]; then echo "NONE time-out after $run_timeout s"
    elif [ $rc -ge 128 ]; then echo "NONE crash (signal $((rc - 128)))"
    elif [ -n "$fail" ]; then echo "FAIL ($(cat "$out/runs/$1.time")): $fail"
    elif [ $rc -eq 0 ] && grep -q -E '^RESULT PASS|^tb_pack N=.* PASS$|^tb_i2c seed=.* PASS$' "$log"; then
      echo "PASS ($(cat "$out/runs/$1.time"))"
    else echo "NONE no result line (rc $rc)"
    fi
  fi > "$out/runs/$1.verdict"
}

# prove ID FILE OLD NEW: eqy of the design against the row's fault (dv/mutants/eqy/ID.eqy).
prove() {
  local dir=$out/copy/eqy_$1
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r rtl "$dir/gold/"
  cp -r rtl "$dir/gate/"
  python3 dv/mutants/mutate.py "$dir/gate/rtl" "$2" "$3" "$4" > /dev/null || return
  { time (cd "$dir" && timeout "$run_timeout" eqy -j 1 -f "$root/dv/mutants/eqy/$1.eqy" -d run > eqy.log 2>&1); } \
    2> "$dir/time" && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log" \
    && echo "proved by eqy ($(cat "$dir/time"))" > "$out/runs/$1.proof"
}
export -f bin run prove
export root out copy
jobs_run() { xargs -r -d '\n' -P "$jobs" -n 1 bash -c 'IFS=$'"'\t'"' read -r -a a <<< "$1"; "${a[@]}"' _; }

# Each row's test unmutated first (a kill needs it passing), then the proofs and the rows of every unit whose
# unmutated runs all passed; a unit with a failing one waits (its share is still to come).
base() { tr -c 'A-Za-z0-9_\n' '_' <<< "base_$1_$2_$3_$4"; }
while IFS=$'\t' read -r _ _ _ _ _ _ bench test seed plus _; do
  printf 'run\t%s\t%s\t%s\t%s\t%s\t0\n' "$(base "$bench" "$test" "$seed" "$plus")" "$bench" "$test" "$seed" "$plus"
done <<< "$rows" | sort -u | jobs_run
waiting=$(while IFS=$'\t' read -r _ unit _ _ _ _ bench test seed plus _; do
  grep -qs '^PASS' "$out/runs/$(base "$bench" "$test" "$seed" "$plus").verdict" || echo "$unit"
done <<< "$rows" | sort -u)
while IFS=$'\t' read -r id unit file _ old new bench test seed plus waiver _; do
  grep -qxF "$unit" <<< "$waiting" && continue
  [[ $waiver == equivalent* ]] && printf 'prove\t%s\t%s\t%s\t%s\n' "$id" "$file" "$old" "$new"
  printf 'run\t%s\t%s\t%s\t%s\t%s\t%d\n' "$id" "$bench" "$test" "$seed" "$plus" "$((10#${id#M}))"
done <<< "$rows" | sort | jobs_run  # proofs first, the longest jobs

# killed (fails, its unmutated run passes), equivalent (survives, eqy proof), waived (survives, reason in the
# waiver column), survived, or no verdict.
while IFS=$'\t' read -r id unit file _ _ _ bench test seed plus waiver _; do
  v=$(cat "$out/runs/$id.verdict" 2>/dev/null || echo "NONE not run (an unmutated run of $unit failed)")
  b=$(cat "$out/runs/$(base "$bench" "$test" "$seed" "$plus").verdict" 2>/dev/null || echo "NONE not run")
  at=$(cat "$out/runs/$id.file" 2>/dev/null)
  [ -n "$at" ] && [ "$at" != "$file" ] && v="$v; line moved to $at"
  if [[ $b != PASS* ]]; then state=NO-VERDICT v="$v; unmutated: $b"
  elif [[ $v == FAIL* ]]; then state=KILLED
  elif [[ $v != PASS* ]]; then state=NO-VERDICT
  elif [[ $waiver == equivalent* ]] && [ -f "$out/runs/$id.proof" ]; then state=EQUIVALENT v="$v; $(cat "$out/runs/$id.proof")"
  elif [[ $waiver == equivalent* ]]; then state=SURVIVED v="$v; equivalence not proved (copy/eqy_$id/eqy.log)"
  elif [ "$waiver" != - ]; then state=WAIVED v="$v; waived: $waiver"
  else state=SURVIVED
  fi
  printf '%-10s %s %s %s %s seed %s: %s\n' "$state" "$id" "$unit" "$bench" "$test" "$seed" "$v"
done <<< "$rows" | tee "$out/results.txt"
cpu() { cat "$@" 2>/dev/null | awk '{ s += $4 + $8 } END { printf "%.0f", s }'; }
echo "wall: build $build_time s, whole run $((SECONDS - start)) s ($jobs jobs); CPU: build $(cpu "$out/build.time") s," \
  "runs and proofs $(cpu "$out"/runs/*.time "$copy"/eqy_*/time) s"
awk '{ print $3, tolower($1) }' "$out/results.txt" | sort | uniq -c
echo "units whose share is still to come:" ${waiting:-none}
n() { grep -c "^$1 " "$out/results.txt"; }
echo "mutants: $(n KILLED) killed, $(n EQUIVALENT) equivalent, $(n WAIVED) waived, $(n SURVIVED) survived, $(n NO-VERDICT) without a verdict"
[ "$(n SURVIVED)" -eq 0 ] && [ "$(n NO-VERDICT)" -eq 0 ] && [ "$(n WAIVED)" -le 2 ]
