#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build the benches and run the test list
# ============================================================================
#
# Usage: dv/run_tests.sh [list] (default dv/tests.list). TESTS=<regex>
# limits the run to lines that match, TEST_TIMEOUT sets the seconds per test
# KNOWN_ISSUES the file that must name every xfail test and SIM_DIR the
# build folder.

set -u
cd "$(dirname "$0")/.."

list=${1:-dv/tests.list}
filter=${TESTS:-}
limit=${TEST_TIMEOUT:-600}
known=${KNOWN_ISSUES:-doc/known_issues.rst}
sim=${SIM_DIR:-build/sim}
verilator_flags=(--binary --timing --assert --x-assign unique --x-initial unique
  -Irtl/include -Wno-fatal -j 4)

declare -A built
declare -A seen
rows=()
failed=0

[[ -f $list ]] || { echo "run_tests: $list not found"; exit 1; }
command -v verilator >/dev/null || { echo "run_tests: verilator not found"; exit 1; }

# Build a bench once, return its state
build_bench() {
  local bench=$1 dir=$sim/$1
  if [[ -z ${built[$bench]:-} ]]; then
    mkdir -p "$dir"
    if [[ -f dv/$bench/$bench.f ]] &&
      verilator "${verilator_flags[@]}" -f "dv/$bench/$bench.f" --top-module "tb_$bench" \
        --Mdir "$dir" -o "tb_$bench" >"$dir/build.log" 2>&1; then
      built[$bench]=ok
    else
      built[$bench]=fail
      echo "run_tests: bench $bench failed to build, see $dir/build.log"
    fi
  fi
  [[ ${built[$bench]} == ok ]]
}

# Pass needs exit code 0, TEST PASSED on the last line of the bench's own
# output and no error line. Verilator's closing report lines start with "- ".
check_log() {
  local log=$1 code=$2
  [[ $code -eq 0 ]] || return 1
  grep -qE 'ERROR|%Error|Assertion failed' "$log" && return 1
  grep -v '^- ' "$log" | grep -v '^[[:space:]]*$' | tail -n 1 | grep -q 'TEST PASSED'
}

while read -r line || [[ -n $line ]]; do
  line=${line%%#*}
  read -ra words <<<"$line"
  [[ ${#words[@]} -eq 0 ]] && continue
  [[ -n $filter && ! $line =~ $filter ]] && continue

  xfail=0
  if [[ ${words[0]} == xfail ]]; then
    xfail=1
    words=("${words[@]:1}")
  fi
  bench=${words[0]}
  name=${words[1]:-}
  args=("${words[@]:2}")

  if [[ -z $name ]]; then
    echo "run_tests: line without a test name: $line"
    failed=1
    continue
  fi
  if [[ -n ${seen[$bench/$name]:-} ]]; then
    echo "run_tests: duplicate test $bench $name"
    failed=1
    continue
  fi
  seen[$bench/$name]=1

  # Fixed seed from the line itself
  seed=$(( $(printf '%s' "$bench ${words[*]:1}" | cksum | cut -d' ' -f1) % 1000000 + 1 ))
  log=$sim/$bench/$name.log
  start=$SECONDS

  if build_bench "$bench"; then
    timeout "$limit" "$sim/$bench/tb_$bench" +verilator+rand+reset+2 +verilator+seed+$seed \
      "${args[@]}" >"$log" 2>&1
    code=$?
    if check_log "$log" $code; then passed=1; else passed=0; fi
    [[ $code -eq 124 ]] && echo "Timed out after $limit s" >>"$log"
  else
    passed=0
    echo "Bench did not build" >"$log"
  fi

  if [[ $xfail -eq 1 ]]; then
    if ! grep -qw -- "$name" "$known" 2>/dev/null; then
      result="FAIL (xfail not in $known)"
      failed=1
    elif [[ $passed -eq 1 ]]; then
      result=XPASS
      failed=1
    else
      result=XFAIL
    fi
  elif [[ $passed -eq 1 ]]; then
    result=PASS
  else
    result=FAIL
    failed=1
  fi

  rows+=("$(printf '%-14s %-32s %8s %6ss  %s' "$bench" "$name" "$seed" $((SECONDS - start)) "$result")")
  echo "${rows[-1]}"
done <"$list"

# Summary
echo
printf '%-14s %-32s %8s %7s  %s\n' Bench Test Seed Time Result
printf '%s\n' "${rows[@]}"
total=${#rows[@]}
npass=$(printf '%s\n' "${rows[@]}" | grep -c ' PASS$')
nxfail=$(printf '%s\n' "${rows[@]}" | grep -c ' XFAIL$')
echo "$total tests: $npass passed, $nxfail expected failures, $((total - npass - nxfail)) failed"
if [[ $total -eq 0 ]]; then
  echo "run_tests: no tests selected"
  exit 1
fi
exit $failed
