#!/usr/bin/env bash
# Mutation runner for dv/mutants/mutants.tsv: faults applied to scratch copies of the tree (one schema copy
# per top-level build, one copy per unit-bench row), each row's test run, and every test once unmutated.
# Arguments: TABLE BUILD_DIR JOBS [ID...]; prints one line per mutant, then "N killed, N survived, N waived".
set -u
table=$1
build=$(realpath -m "$2")
jobs=${3:-3}
shift 3
only_ids=" $* "
root=$(pwd)
out=$build/mutants
mkdir -p "$out"
build_timeout=${MUT_BUILD_TIMEOUT:-2400}
run_timeout=${MUT_RUN_TIMEOUT:-1800}  # -O0 benches on a loaded machine: ctx tests took 900 s
rev=${MUT_REV:-}
export MUT_CXX_CACHE=$out/cxx_cache
# C++ optimisation of the top-level bench: compile time dominates a mutant, the tests are short
opt_flags=${MUT_OPT_FLAGS:-OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0}

# Rows: id unit file class old new build test seed plusargs waiver result; "-" for an empty field
# (bash read folds adjacent tabs).
rows=$(grep -v -e '^#' -e '^id	' -e '^\s*$' "$table")
if [ "$only_ids" != "  " ]; then
  rows=$(awk -F'\t' -v ids="$only_ids" 'index(ids, " " $1 " ")' <<< "$rows")
fi

# Scratch copy of what the benches need, from the working tree or from commit MUT_REV; the mutant's
# file is edited there only.
make_copy() {
  local dir=$1
  mkdir -p "$dir/src"
  if [ -n "$rev" ]; then
    git -C "$root" archive "$rev" Makefile rtl dv | tar -x -C "$dir/src"
  else
    rsync -a --delete "$root/Makefile" "$root/rtl" "$root/dv" "$dir/src/"
  fi
  # one compile job per bench build (the runner's parallelism is the job limit); no output groups, so
  # the object cache sees the bench's unchanged files apart from the mutant's
  sed -i 's/--build-jobs [0-9]*/--build-jobs 1/' "$dir/src/dv/unit/"*.mk
  sed -i 's/--top-module tb_top/--top-module tb_top --output-groups 0/' "$dir/src/dv/tb/tb.mk"
}

apply_fault() {
  python3 - "$1" "$2" "$3" <<'EOF'
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
n = text.count(old)
if n != 1:
    print(f"old text found {n} times in {path}")
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
EOF
}

# Mutant schema (top-level benches, MUT_SCHEMA=1): one copy holds every fault of the bench, each behind
# its own select (trl_mutant_pkg::active == n, n from the row id, set by +MUTANT=n; 0 is the design).
# if (a) begin -> if (sel ? (b) : (a)) begin; assign x = a; -> assign x = sel ? (b) : (a);
# x = a; -> begin if (sel) x = b; else x = a; end; else the innermost (...) around the change.
apply_schema() {
  python3 - "$1" "$2" "$3" "$4" <<'EOF'
import re
import sys
path, old, new, n = sys.argv[1:]
sel = f"(trl_mutant_pkg::active == {n})"
text = open(path).read()
if text.count(old) != 1:
    print(f"old text found {text.count(old)} times in {path}")
    sys.exit(1)
cond = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin)$")
assign = re.compile(r"^(assign\s+[^=]*?)\s*=\s*(?!=)(.*);$")
stmt = re.compile(r"^([^;]*?)\s*(<=|=)\s*(?!=)(.*);$")
mo, mn = cond.match(old), cond.match(new)
if mo and mn and mo.group(1) == mn.group(1) and mo.group(3) == mn.group(3):
    schema = f"{mo.group(1)}{sel} ? ({mn.group(2)}) : ({mo.group(2)}){mo.group(3)}"
elif assign.match(old) and assign.match(new) and assign.match(old).group(1) == assign.match(new).group(1):
    mo, mn = assign.match(old), assign.match(new)
    schema = f"{mo.group(1)} = {sel} ? ({mn.group(2)}) : ({mo.group(2)});"
elif stmt.match(old) and stmt.match(new) and not old.startswith("assign"):
    schema = f"begin if {sel} {new} else {old} end"
else:
    # part of a longer statement: select inside the innermost parentheses around the change
    i = 0
    while i < min(len(old), len(new)) and old[i] == new[i]:
        i += 1
    j = 0
    while j < min(len(old), len(new)) - i and old[-1 - j] == new[-1 - j]:
        j += 1

    def closing(t, k):
        depth = 0
        for q in range(k, len(t)):
            depth += {"(": 1, ")": -1}.get(t[q], 0)
            if depth == 0:
                return q
        return -1

    schema = None
    for k in range(i - 1, -1, -1):
        if old[k] == "(":
            co, cn = closing(old, k), closing(new, k)
            if co >= len(old) - j - 1 and cn >= len(new) - j - 1 and co > 0 and cn > 0:
                schema = f"{old[:k + 1]}{sel} ? ({new[k + 1:cn]}) : ({old[k + 1:co]}){old[co:]}"
                break
    if schema is None:
        print(f"no schema form for: {old}")
        sys.exit(1)
open(path, "w").write(text.replace(old, schema))
EOF
}

# Build a bench in a copy: small / large (top-level tb), unit_pack_N, unit_i2c. Prints the binary.
build_bench() {
  local src=$1 dir=$2 bench=$3 log=$2/build.log
  case $bench in
    small | large)
      # shellcheck disable=SC2086
      timeout "$build_timeout" make -C "$src" --no-print-directory TB_BUILD="$dir" TB_JOBS=1 $opt_flags \
        OBJCACHE="$root/dv/mutants/cxx_cache.sh" \
        "$dir/tb_$bench/Vtb_top" > "$log" 2>&1 && echo "$dir/tb_$bench/Vtb_top" ;;
    unit_pack_*)
      timeout "$build_timeout" make -C "$src" --no-print-directory PACK_OUT="$dir" \
        "unit_pack_build_${bench#unit_pack_}" > "$log" 2>&1 && echo "$dir/$bench/Vtb_pack" ;;
    unit_i2c)
      timeout "$build_timeout" make -C "$src" --no-print-directory I2C_OUT="$dir" \
        unit_i2c_build > "$log" 2>&1 && echo "$dir/unit_i2c/Vtb_i2c" ;;
    *) echo "unknown bench $bench" >> "$log"; return 1 ;;
  esac
}

# One test run; verdict: killed (the test's FAIL, an assertion or the cycle watchdog), survived (PASS),
# or no-kill (time-out, crash, no verdict).
run_test() {
  local bin=$1 bench=$2 test=$3 seed=$4 plusargs=$5 log=$6
  local rc
  [ "$plusargs" = "-" ] && plusargs=""
  case $bench in
    small | large)
      # shellcheck disable=SC2086
      timeout "$run_timeout" "$bin" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" $plusargs > "$log" 2>&1 ;;
    *)
      # shellcheck disable=SC2086
      timeout "$run_timeout" "$bin" +seed="$seed" $plusargs > "$log" 2>&1 ;;
  esac
  rc=$?
  local fail_line pass
  fail_line=$(grep -m1 -E '^RESULT FAIL|Assertion failed|^\[[0-9]+\] %Error: .*\.sv:[0-9]+|%Fatal: .*\.sv:[0-9]+|^tb_(pack|i2c) .* FAIL$' "$log")
  pass=0
  if [ $rc -eq 0 ] && grep -q -E '^RESULT PASS|^tb_pack N=.* PASS$|^tb_i2c seed=.* PASS$' "$log"; then pass=1; fi
  if [ $rc -eq 124 ]; then
    echo "no-kill time-out after ${run_timeout}s"
  elif [ -n "$fail_line" ]; then
    echo "killed ${fail_line:0:160}"
  elif [ $pass -eq 1 ]; then
    echo "survived"
  else
    echo "no-kill crash or no verdict (rc $rc): $(tail -n 1 "$log" | cut -c1-120)"
  fi
}
export -f make_copy apply_fault build_bench run_test
export root out build_timeout run_timeout opt_flags rev

# Baselines: one unmutated build per bench, every test of the table on it; a kill needs a passing baseline.
baseline_job() {
  local bench=$1 dir=$out/base_$1 start=$SECONDS bin
  if [ "${MUT_REUSE:-0}" = 1 ] && [ -f "$dir/bin" ] && [ "$(cat "$dir/tree" 2>/dev/null)" = "${rev:-working tree}" ]; then
    bin=$(cat "$dir/bin")
  else
    rm -rf "$dir"
    make_copy "$dir"
    if ! bin=$(build_bench "$dir/src" "$dir" "$bench"); then
      echo "build-error" > "$dir/status"
      return
    fi
    echo "built $((SECONDS - start))s" > "$dir/status"
    echo "$bin" > "$dir/bin"
    echo "${rev:-working tree}" > "$dir/tree"
  fi
  while IFS=$'\t' read -r test seed plusargs; do
    local key
    key=$(echo "$test $seed $plusargs" | tr -c 'A-Za-z0-9_\n' '_')
    local t0=$SECONDS
    echo "$(run_test "$bin" "$bench" "$test" "$seed" "$plusargs" "$dir/$key.log") $((SECONDS - t0))s" > "$dir/$key.verdict"
  done < "$dir.tests"
}

mutant_job() {
  local id=$1 file=$2 old=$3 new=$4 bench=$5 test=$6 seed=$7 plusargs=$8
  local dir=$out/$id start=$SECONDS bin msg fault
  fault=$(printf '%s\n' "$file" "$old" "$new" "$bench" "${rev:-working tree}")
  # MUT_REUSE=1: keep the binary of an identical fault from an earlier run (another test on it)
  if [ "${MUT_REUSE:-0}" = 1 ] && [ -f "$dir/bin" ] && [ "$(cat "$dir/fault" 2>/dev/null)" = "$fault" ]; then
    bin=$(cat "$dir/bin")
  else
    rm -rf "$dir"
    make_copy "$dir"
    if ! msg=$(apply_fault "$dir/src/rtl/$file" "$old" "$new"); then
      echo "no-kill $msg" > "$dir/verdict"
      return
    fi
    if ! bin=$(build_bench "$dir/src" "$dir" "$bench"); then
      echo "no-kill build error ($(grep -m1 -E '%Error|%Warning|error:' "$dir/build.log" | cut -c1-120))" > "$dir/verdict"
      return
    fi
    echo "$fault" > "$dir/fault"
    echo "$bin" > "$dir/bin"
  fi
  local built=$((SECONDS - start))
  local t0=$SECONDS
  echo "$(run_test "$bin" "$bench" "$test" "$seed" "$plusargs" "$dir/test.log") (build ${built}s, run $((SECONDS - t0))s)" > "$dir/verdict"
  rm -rf "$dir/src" "$dir"/tb_*/*.o "$dir"/tb_*/*.a "$dir"/unit_*/*.o "$dir"/unit_*/*.a  # keep logs and binary
}
export -f baseline_job mutant_job
# One schema build per top-level bench; the baseline (+MUTANT=0) and every row's test on it.
schema_job() {
  local bench=$1 dir=$out/schema_$1 start=$SECONDS bin
  local rows_file=$out/schema_$1.rows
  if [ "${MUT_REUSE:-0}" = 1 ] && [ -f "$dir/bin" ] && cmp -s "$rows_file" "$dir/rows" \
     && [ "$(cat "$dir/tree" 2>/dev/null)" = "${rev:-working tree}" ]; then
    bin=$(cat "$dir/bin")
  else
    rm -rf "$dir"
    make_copy "$dir"
    printf '%s\n' "package trl_mutant_pkg;  // scratch copy only: the mutant select" \
      "  function automatic int from_plusargs();" "    int id;" \
      "    if (!\$value\$plusargs(\"MUTANT=%d\", id)) id = 0;" "    return id;" "  endfunction" \
      "  int active = from_plusargs();" "endpackage" > "$dir/src/rtl/trl_mutant_pkg.sv"
    sed -i '0,/^rtl\//s//rtl\/trl_mutant_pkg.sv\nrtl\//' "$dir/src/rtl/trl_common.f"
    local id file old new msg
    : > "$dir/schema.log"
    while IFS=$'\t' read -r id file old new; do
      mkdir -p "$out/$id"
      rm -f "$out/$id/verdict"
      if ! msg=$(apply_schema "$dir/src/rtl/$file" "$old" "$new" "$((10#${id//[^0-9]/}))"); then
        echo "no-kill $msg" > "$out/$id/verdict"
        echo "$id $msg" >> "$dir/schema.log"
      fi
    done < "$rows_file"
    if ! bin=$(build_bench "$dir/src" "$dir" "$bench"); then
      echo "build-error ($(grep -m1 -E '%Error|%Warning|error:' "$dir/build.log" | cut -c1-120))" > "$dir/status"
      return
    fi
    echo "built $((SECONDS - start))s" > "$dir/status"
    echo "$bin" > "$dir/bin"
    echo "${rev:-working tree}" > "$dir/tree"
    cp "$rows_file" "$dir/rows"
    rm -rf "$dir"/tb_*/*.o "$dir"/tb_*/*.a
  fi
  # baseline: every listed test with no fault selected
  mkdir -p "$out/base_$bench"
  local test seed plusargs key t0
  while IFS=$'\t' read -r test seed plusargs; do
    t0=$SECONDS
    key=$(echo "$test $seed $plusargs" | tr -c 'A-Za-z0-9_\n' '_')
    echo "$(run_test "$bin" "$bench" "$test" "$seed" "$plusargs" "$out/base_$bench/$key.log") $((SECONDS - t0))s" \
      > "$out/base_$bench/$key.verdict"
  done < "$out/base_$bench.tests"
  while IFS=$'\t' read -r id file old new test seed plusargs; do
    grep -q '^no-kill' "$out/$id/verdict" 2>/dev/null && continue
    t0=$SECONDS
    [ "$plusargs" = "-" ] && plusargs=""
    echo "$(run_test "$bin" "$bench" "$test" "$seed" "$plusargs +MUTANT=$((10#${id//[^0-9]/}))" "$out/$id/test.log") (schema build, run $((SECONDS - t0))s)" \
      > "$out/$id/verdict"
  done < "$out/schema_$bench.runs"
}
export -f apply_schema schema_job


# Job list: the schema builds first; without them (MUT_SCHEMA=0) the top-level baseline and one
# top-level mutant (they fill the object cache), the unit benches beside them, then the other
# top-level mutants.
jobs_file=$out/jobs.$$
all_jobs=$out/jobs.$$.all
: > "$all_jobs"
schema=${MUT_SCHEMA:-1}
for bench in $(cut -f7 <<< "$rows" | sort -u); do
  awk -F'\t' -v b="$bench" '$7 == b { print $8 "\t" $9 "\t" $10 }' <<< "$rows" | sort -u > "$out/base_$bench.tests"
  if [ "$schema" = 1 ] && { [ "$bench" = small ] || [ "$bench" = large ]; }; then
    : > "$out/schema_$bench.rows"
    : > "$out/schema_$bench.runs"
    printf 'schema_job\t%s\n' "$bench" >> "$all_jobs"
  else
    printf 'baseline_job\t%s\n' "$bench" >> "$all_jobs"
  fi
done
while IFS=$'\t' read -r id unit file class old new bench test seed plusargs waiver result; do
  if [ "$schema" = 1 ] && { [ "$bench" = small ] || [ "$bench" = large ]; }; then
    printf '%s\t%s\t%s\t%s\n' "$id" "$file" "$old" "$new" >> "$out/schema_$bench.rows"
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$old" "$new" "$test" "$seed" "$plusargs" >> "$out/schema_$bench.runs"
    continue
  fi
  printf 'mutant_job\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$old" "$new" "$bench" "$test" "$seed" "$plusargs" \
    >> "$all_jobs"
done <<< "$rows"
top_bench='^(baseline_job|mutant_job\t[^\t]*\t[^\t]*\t[^\t]*\t[^\t]*)\t(small|large)(\t|$)'
{
  grep '^schema_job' "$all_jobs"
  grep -P '^baseline_job\t(small|large)$' "$all_jobs"
  grep -P "$top_bench" "$all_jobs" | grep -v '^baseline_job' | head -n 1
  grep -v -P "$top_bench" "$all_jobs" | grep -v '^schema_job'
  grep -P "$top_bench" "$all_jobs" | grep -v '^baseline_job' | tail -n +2
} > "$jobs_file"

run_job() {
  local -a job
  IFS=$'\t' read -r -a job <<< "$(sed -n "${1}p" "$jobs_file")"
  "${job[@]}"
}
export -f run_job
export jobs_file

start=$SECONDS
seq "$(wc -l < "$jobs_file")" | xargs -P "$jobs" -I{} bash -c 'run_job {}'

: > "$out/results.tsv"
killed=0
survived=0
waived=0
equivalent=0
nokill=0
while IFS=$'\t' read -r id unit file class old new bench test seed plusargs waiver result; do
  key=$(echo "$test $seed $plusargs" | tr -c 'A-Za-z0-9_\n' '_')
  base=$(cat "$out/base_$bench/$key.verdict" 2>/dev/null || cat "$out/base_$bench/status" 2>/dev/null || echo "not run")
  verdict=$(cat "$out/$id/verdict" 2>/dev/null || echo "no-kill not run")
  case $verdict in
    killed*)
      if [[ $base == survived* ]]; then
        state=KILLED; killed=$((killed + 1))
      else
        state=NO-KILL; nokill=$((nokill + 1)); verdict="$verdict; baseline: $base"
      fi ;;
    survived*)
      if [[ $waiver == equivalent* ]]; then
        state=EQUIV; equivalent=$((equivalent + 1)); verdict="$verdict; $waiver"
      elif [ -n "$waiver" ] && [ "$waiver" != "-" ]; then
        state=WAIVED; waived=$((waived + 1)); verdict="$verdict; waived: $waiver"
      else
        state=SURVIVED; survived=$((survived + 1))
      fi ;;
    *) state=NO-KILL; nokill=$((nokill + 1)) ;;
  esac
  printf '%-8s %s %s %s %s seed %s %s: %s\n' "$state" "$id" "$unit" "$bench" "$test" "$seed" "$plusargs" "$verdict"
  printf '%s\t%s\t%s\n' "$id" "$state" "$verdict" >> "$out/results.tsv"
done <<< "$rows"
echo "wall time $((SECONDS - start))s, $jobs jobs, tree ${rev:-working tree}"
[ $nokill -gt 0 ] && echo "$nokill rows without a verdict (build error, time-out, crash or failing baseline)"
echo "$equivalent survivors proved equivalent (waiver column)"
echo "$killed killed, $survived survived, $waived waived"
[ $survived -eq 0 ] && [ $nokill -eq 0 ] && [ $waived -le 2 ]
