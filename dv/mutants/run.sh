#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test or proof
# ============================================================================
#
# Usage: dv/mutants/run.sh [unit ...] (default: every unit in the table).
# A mutant is killed when its test fails in simulation, including the cycle
# watchdog. A build error or a time-out (CPU or wall clock) is reported as
# such and counts as not killed. A row whose waiver column reads
# "proved: <reason> (make formal-<id>)" runs that proof instead of its test
# and counts only when the proof passes. A surviving row passes when its
# waiver gives the reason it is equivalent ("equivalent: ..." or
# "equivalent under ...: ...", at most two such rows), or starts with
# "known:" and the known-issues list names it. Every other row fails the
# run.
# MUTANT_JOBS sets how many copies and proofs run at once (default nproc
# over MUTANT_BUILD_JOBS) and MUTANT_BUILD_JOBS the Verilator -j of each
# (default 1, because most of a copy's time goes to verilation and one test,
# which use one core). MUTANT_TIMEOUT sets the CPU seconds of each test run
# (default 900). Rows on the benches in MUTANT_FIRST (default top) start
# first, then the proofs, then the rest in table order.

set -u
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${MUTANT_DIR:-build/mutants}
cores=$(nproc)
build_jobs=${MUTANT_BUILD_JOBS:-1}
jobs=${MUTANT_JOBS:-$(( cores / build_jobs > 0 ? cores / build_jobs : 1 ))}
units=" $* "
first=${MUTANT_FIRST-top}
limit=${MUTANT_TIMEOUT:-900}

[[ -f $table ]] || { echo "mutants: $table not found"; exit 1; }
command -v verilator >/dev/null || { echo "mutants: verilator not found"; exit 1; }
mkdir -p "$work"

# Every copy shares the cache of the main tree
if [[ -z ${OBJCACHE+set} ]]; then
  OBJCACHE=$(command -v ccache >/dev/null && echo ccache)
fi
if [[ -n $OBJCACHE ]]; then
  command -v "$OBJCACHE" >/dev/null || { echo "mutants: $OBJCACHE not found"; exit 1; }
  CCACHE_DIR=${CCACHE_DIR:-build/ccache}
  [[ $CCACHE_DIR == /* ]] || CCACHE_DIR=$PWD/$CCACHE_DIR
  export CCACHE_DIR
fi
export OBJCACHE

# times writes the CPU seconds of the subshell's children, so it runs in the
# subshell of the mutant itself and never in a pipe
cpu_seconds() {
  [[ -f $1 ]] || { echo 0; return; }
  awk 'NR == 2 { split($1, user, /[ms]/); split($2, sys, /[ms]/)
    printf "%d", user[1] * 60 + user[2] + sys[1] * 60 + sys[2] }' "$1"
}

# Result of one proof, one word. The proof runs on the main tree, because
# its scripts write the mutated copy of the module themselves.
prove() {
  local id=$1 waiver=$2
  if [[ $waiver != *"(make formal-$id)" ]]; then
    echo no-proof-named
  elif make --no-print-directory formal-"$id" FORMAL_DIR="$work/formal" \
    >"$work/$id.formal.log" 2>&1; then
    echo proved
  else
    echo not-proved
  fi
}

# Result of one mutant, one word
apply_and_run() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 bench=$6 test=$7 waiver=$8
  local copy=$work/$id
  if [[ $waiver == proved:* ]]; then
    prove "$id" "$waiver"
    return
  fi
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"

  # Edits above the line move it, so take the nearest line with the old text
  line=$(awk -v text="$old" -v want="$line" '$0 == text {
      gap = NR - want; if (gap < 0) gap = -gap
      if (best == "" || gap < best) { best = gap; at = NR } }
    END { print at }' "$copy/$file")
  if [[ -z $line ]]; then
    echo stale
    return
  fi
  awk -v n="$line" -v text="$new" 'NR == n { print text; next } { print }' \
    "$copy/$file" >"$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"

  (cd "$copy" && SIM_DIR=build/sim TESTS="^$bench $test( |\$)" TEST_TIMEOUT=$limit \
    JOBS=1 BUILD_JOBS=$build_jobs dv/run_tests.sh >run.log 2>&1)
  local log=$copy/build/sim/$bench/$test.log
  if grep -q 'Bench did not build' "$log" 2>/dev/null; then
    echo build-error
  elif grep -q 'Timed out' "$log" 2>/dev/null; then
    echo timeout
  elif grep -qE ' PASS$' "$copy/run.log"; then
    echo survived
  elif grep -qE ' FAIL$' "$copy/run.log"; then
    echo killed
    rm -rf "$copy"
  else
    echo no-result
  fi
}

# Result, wall seconds and CPU seconds of one mutant
run_one() {
  local id=$1 start=$SECONDS result
  result=$(apply_and_run "$@")
  times >"$work/$id.times"
  echo "$id $result $((SECONDS - start)) $(cpu_seconds "$work/$id.times")"
}

# Rows: id unit kind file line old new bench test waiver. The test column
# may carry a note after the test name, such as the bench a row moved from.
rows=()
while IFS=$'\t' read -r id unit kind file line old new bench test waiver; do
  [[ $id == id || -z $id || $id == \#* ]] && continue
  [[ $units != "  " && $units != *" $unit "* ]] && continue
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$bench"$'\t'"${test%% *}"$'\t'"$waiver")
done <"$table"

[[ ${#rows[@]} -gt 0 ]] || { echo "mutants: no rows selected"; exit 1; }

# Start order
order=()
for bench in $first; do
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id file line old new row_bench test waiver <<<"$row"
    [[ $row_bench == "$bench" && $waiver != proved:* ]] && order+=("$row")
  done
done
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new row_bench test waiver <<<"$row"
  [[ $waiver == proved:* ]] && order+=("$row")
done
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new row_bench test waiver <<<"$row"
  [[ " $first " == *" $row_bench "* || $waiver == proved:* ]] || order+=("$row")
done

results=$work/results.txt
: >"$results"
running=0
for row in "${order[@]}"; do
  IFS=$'\t' read -r id file line old new bench test waiver <<<"$row"
  run_one "$id" "$file" "$line" "$old" "$new" "$bench" "$test" "$waiver" >>"$results" &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Outcome of each row
declare -A count=([killed]=0 [proved]=0 [waived]=0 [known]=0 [failed]=0)
reasons=()
total_wall=0
total_cpu=0
printf '%-6s %-40s %7s %7s  %s\n' Mutant Line Wall CPU Result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new bench test waiver <<<"$row"
  read -r result wall cpu <<<"$(awk -v id="$id" '$1 == id { print $2, $3, $4 }' "$results")"
  result=${result:-no-result}
  total_wall=$((total_wall + ${wall:-0}))
  total_cpu=$((total_cpu + ${cpu:-0}))
  if [[ $result == killed || $result == proved ]]; then
    outcome=$result
  elif [[ $result == survived && $waiver =~ ^equivalent[^:]*: ]]; then
    outcome=waived
    reasons+=("$id $waiver")
    result="$result (waived)"
  elif [[ $result == survived && $waiver == known:* ]] &&
    grep -qw -- "mutant $id" doc/known_issues.rst; then
    outcome=known
    result="$result (known issue)"
  else
    outcome=failed
    if [[ $result == survived && $waiver == known:* ]]; then
      result="$result (known, not in the known-issues list)"
    elif [[ $waiver == proved:* ]]; then
      result="$result, see $work/$id.formal.log"
    fi
  fi
  count[$outcome]=$((count[$outcome] + 1))
  printf '%-6s %-40s %6ss %6ss  %s\n' "$id" "$file:$line" "${wall:-0}" "${cpu:-0}" "$result"
done

echo "${#rows[@]} rows: ${count[killed]} killed, ${count[proved]} proved," \
  "${count[waived]} waived, ${count[known]} known issues, ${count[failed]} failed"
for reason in "${reasons[@]}"; do
  echo "waived ${reason%% *}: ${reason#* }"
done
echo "$total_wall s of builds, runs and proofs, $total_cpu CPU-s"

# The requirements allow two waived rows in the whole table
if [[ ${count[waived]} -gt 2 ]]; then
  echo "mutants: ${count[waived]} rows waived, at most two are allowed"
  exit 1
fi
[[ ${count[failed]} -eq 0 ]]
