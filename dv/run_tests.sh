#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build the benches and run the test list
# ============================================================================
#
# Usage: dv/run_tests.sh [list] (default dv/tests.list). TESTS=<regex>
# limits the run to lines that match, TEST_TIMEOUT sets the CPU seconds per
# test (four times as many wall seconds are allowed),
# KNOWN_ISSUES the file that must name every xfail test and SIM_DIR the
# build folder. JOBS sets how many tests run at once (default nproc) and
# BUILD_JOBS the Verilator -j of each bench build. TEST_FIRST names tests
# as bench/test, longest first, that start ahead of the list order, and
# QUICK_BENCHES the benches compiled at -O0. OBJCACHE names the compiler
# cache for the C++ builds: ccache when found if unset, none if empty, and a
# run that names one it cannot find fails. Every build and test reports its
# wall and CPU seconds.

set -u
cd "$(dirname "$0")/.."

list=${1:-dv/tests.list}
filter=${TESTS:-}
limit=${TEST_TIMEOUT:-600}
known=${KNOWN_ISSUES:-doc/known_issues.rst}
sim=${SIM_DIR:-build/sim}
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-$jobs}
first=" ${TEST_FIRST:-} "
quick=" ${QUICK_BENCHES:-} "

# Verilator groups the C++ files by -j unless told not to, and a mutant copy
# built with another -j would then miss every object in the compiler cache.
# The C++ is compiled by make below rather than by --build.
# Duplicate-logic elimination is turned off (-fno-dedup). On the top bench
# it took 1,205 of the 1,534 s of verilation and merged no signal, and no
# bench's C++ changes by a byte without it.
verilator_flags=(--cc --exe --main --timing --assert --x-assign unique --x-initial unique
  -Irtl/include -Wno-fatal --output-groups 0 -fno-dedup)

# A testbench initial block longer than this many lines of C++ is compiled
# at -O0
process_lines=50000

[[ -f $list ]] || { echo "run_tests: $list not found"; exit 1; }
command -v verilator >/dev/null || { echo "run_tests: verilator not found"; exit 1; }
[[ $jobs =~ ^[1-9][0-9]*$ && $build_jobs =~ ^[1-9][0-9]*$ ]] ||
  { echo "run_tests: JOBS and BUILD_JOBS must be positive integers"; exit 1; }

# ----------------------------------------------------------------------------
# Compiler cache
# ----------------------------------------------------------------------------

if [[ -z ${OBJCACHE+set} ]]; then
  OBJCACHE=$(command -v ccache >/dev/null && echo ccache)
fi
if [[ -n $OBJCACHE ]]; then
  command -v "$OBJCACHE" >/dev/null || { echo "run_tests: $OBJCACHE not found"; exit 1; }

  # The compiler runs inside each bench folder, so a relative cache folder
  # would give every bench and every mutant copy a cache of its own
  CCACHE_DIR=${CCACHE_DIR:-build/ccache}
  [[ $CCACHE_DIR == /* ]] || CCACHE_DIR=$PWD/$CCACHE_DIR
  mkdir -p "$CCACHE_DIR"
  export CCACHE_DIR
fi
export OBJCACHE

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------

declare -A seen
declare -A bench_state
test_bench=()
test_name=()
test_args=()
test_xfail=()
test_seed=()
failed=0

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

  bench_state[$bench]=pending

  # Fixed seed from the line itself
  test_seed+=($(( $(printf '%s' "$bench ${words[*]:1}" | cksum | cut -d' ' -f1) % 1000000 + 1 )))
  test_bench+=("$bench")
  test_name+=("$name")
  test_args+=("${words[*]:2}")
  test_xfail+=("$xfail")
done <"$list"

# ----------------------------------------------------------------------------
# Start order
# ----------------------------------------------------------------------------

# Tests named in TEST_FIRST go ahead in that order, the rest keep the list
# order. Benches build in the order of their first test.
declare -A ahead
waiting=()
for entry in $first; do
  for index in "${!test_name[@]}"; do
    [[ ${test_bench[index]}/${test_name[index]} == "$entry" && -z ${ahead[$index]:-} ]] || continue
    ahead[$index]=1
    waiting+=("$index")
  done
done
for index in "${!test_name[@]}"; do
  [[ -n ${ahead[$index]:-} ]] || waiting+=("$index")
done

declare -A queued
build_order=()
for index in "${waiting[@]}"; do
  bench=${test_bench[index]}
  [[ -n ${queued[$bench]:-} ]] && continue
  queued[$bench]=1
  build_order+=("$bench")
done

# ----------------------------------------------------------------------------
# Bench builds and test runs
# ----------------------------------------------------------------------------

# times writes the CPU seconds of the subshell's children, so it runs in the
# subshell of the build or test itself and never in a pipe
cpu_seconds() {
  [[ -f $1 ]] || { echo 0; return; }
  awk 'NR == 2 { split($1, user, /[ms]/); split($2, sys, /[ms]/)
    printf "%d", user[1] * 60 + user[2] + sys[1] * 60 + sys[2] }' "$1"
}

# Files holding a long testbench initial block. Verilator inlines every task
# that a test calls into the block, and gcc takes tens of minutes to optimize
# the one function that results.
long_processes() {
  awk -v limit="$process_lines" '
    /^[A-Za-z].*___eval_initial__.*\{$/ { start = FNR }
    start && /^}$/ {
      if (FNR - start > limit) {
        name = FILENAME
        sub(/^.*\//, "", name)
        sub(/\.cpp$/, ".o", name)
        print name
        nextfile
      }
      start = 0
    }' "$1"/*.cpp
}

# Files of long initial blocks are compiled at -O0, alongside the rest at
# the bench's own flags. The precompiled-header option is the last one on the
# compile line, so setting it to -O0 for those files alone (in a makefile that
# wraps the bench's own) both overrides any -O in the bench's file list and
# drops the header, whose flags would no longer match. The headers are built
# first so that they keep the bench's flags. A long file is named ahead of the
# default goal, because it takes minutes on its own and would otherwise start
# last. A bench in QUICK_BENCHES is compiled at -O0 whole, because its tests
# simulate for less time than the optimizer takes.
build_bench() {
  local bench=$1 dir=$sim/$1 model=Vtb_$1 code=1 opt=() long=()
  mkdir -p "$dir"
  [[ $quick == *" $bench "* ]] && opt=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
  if [[ -f dv/$bench/$bench.f ]] &&
    verilator "${verilator_flags[@]}" -j "$build_jobs" -f "dv/$bench/$bench.f" \
      --top-module "tb_$bench" --Mdir "$dir" -o "tb_$bench" >"$dir/build.log" 2>&1; then
    read -ra long <<<"$(long_processes "$dir" | tr '\n' ' ')"
    {
      echo "include $model.mk"
      for object in "${long[@]}"; do
        printf '%s: VK_PCH_I_FAST = -O0\n%s: VK_PCH_I_SLOW = -O0\n' "$object" "$object"
      done
    } >"$dir/$model.long.mk"
    {
      make -C "$dir" -f "$model.mk" -j "$build_jobs" "${opt[@]}" \
        "${model}__pch.h.fast.gch" "${model}__pch.h.slow.gch" &&
        make -C "$dir" -f "$model.long.mk" -j "$build_jobs" "${opt[@]}" "${long[@]}" default
    } >>"$dir/build.log" 2>&1
    code=$?
  fi
  times >"$dir/build.times"
  return $code
}

# Pass needs exit code 0, TEST PASSED on the last line of the bench's own
# output and no error line. Verilator's closing report lines start with "- ".
# The benches do not count the failures of bound checkers. A failed rule
# still ends in exit code 0 and TEST PASSED when the run raises Verilator's
# error limit or when it fails in the time step of $finish, so only its
# %Error line fails the test then.
check_log() {
  local log=$1 code=$2
  [[ $code -eq 0 ]] || return 1
  grep -qE 'ERROR|%Error|Assertion failed' "$log" && return 1
  grep -v '^- ' "$log" | grep -v '^[[:space:]]*$' | tail -n 1 | grep -q 'TEST PASSED'
}

# The time limit is on CPU seconds, because a long test on a loaded machine
# can take several times its CPU time in wall time. The wall-clock limit
# catches a test that hangs without using the CPU. The CPU limit ends a test
# by SIGXCPU or SIGKILL (exit code 152 or 137).
run_test() {
  local bench=$1 seed=$2 log=$3 code
  local args=()
  read -ra args <<<"$4"
  (
    ulimit -c 0
    ulimit -t "$limit"
    exec timeout "$((limit * 4))" "$sim/$bench/tb_$bench" +verilator+rand+reset+2 \
      +verilator+seed+$seed "${args[@]}"
  ) >"$log" 2>&1
  code=$?
  times >"$log.times"
  case $code in
    124) echo "Timed out after $((limit * 4)) s" >>"$log" ;;
    137 | 152) echo "Timed out after $limit CPU-s" >>"$log" ;;
  esac
  check_log "$log" $code
}

# Result of one test from its pass flag, printed as it comes in
declare -a rows
finish_test() {
  local index=$1 passed=$2 time=$3 name=${test_name[$1]} result cpu
  if [[ ${test_xfail[$index]} -eq 1 ]]; then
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
  cpu=$(cpu_seconds "$sim/${test_bench[index]}/$name.log.times")
  rows[index]=$(printf '%-14s %-32s %8s %6ss %6ss  %s' "${test_bench[index]}" "$name" \
    "${test_seed[index]}" "$time" "${cpu:-0}" "$result")
  echo "${rows[index]}"
}

# Builds and tests share the JOBS slots. Builds take a free slot ahead of
# tests, in the order of the benches' first tests, so that the bench of the
# longest tests is built first. A test starts once its bench is built and a
# slot is free, taking the earliest such entry of the start order.
declare -A job_bench
declare -A job_test
declare -A job_start
mkdir -p "$sim"
rm -f "$sim/benches.done"
build_queue=("${build_order[@]}")
builds_left=${#build_order[@]}

# Stop the builds and tests still running when interrupted
trap 'kill $(jobs -p) 2>/dev/null; exit 1' INT TERM

running=0
building=0

while [[ ${#waiting[@]} -gt 0 || $running -gt 0 || $building -gt 0 ]]; do
  if [[ ${#build_queue[@]} -gt 0 && $((running + building)) -lt $jobs ]]; then
    bench=${build_queue[0]}
    build_queue=("${build_queue[@]:1}")
    build_bench "$bench" &
    job_bench[$!]=$bench
    job_start[$!]=$SECONDS
    building=$((building + 1))
    continue
  fi

  started=0
  if [[ $((running + building)) -lt $jobs ]]; then
    for slot in "${!waiting[@]}"; do
      index=${waiting[slot]}
      bench=${test_bench[index]}
      case ${bench_state[$bench]} in
        ok)
          run_test "$bench" "${test_seed[index]}" "$sim/$bench/${test_name[index]}.log" \
            "${test_args[index]}" &
          job_test[$!]=$index
          job_start[$!]=$SECONDS
          running=$((running + 1))
          ;;
        fail)
          echo "Bench did not build" >"$sim/$bench/${test_name[index]}.log"
          finish_test "$index" 0 0
          ;;
        *)
          continue
          ;;
      esac
      unset 'waiting[slot]'
      started=1
      break
    done
  fi
  [[ $started -eq 1 ]] && continue

  # Nothing can start, so collect the next build or test that ends. A PID
  # can come back for a later job, so every entry is dropped once collected.
  wait -n -p pid
  code=$?
  if [[ -z ${pid:-} || -z ${job_bench[$pid]:-}${job_test[$pid]:-} ]]; then
    echo "run_tests: lost track of a build or test"
    exit 1
  fi
  if [[ -n ${job_bench[$pid]:-} ]]; then
    bench=${job_bench[$pid]}
    unset 'job_bench[$pid]'
    building=$((building - 1))
    if [[ $code -eq 0 ]]; then
      bench_state[$bench]=ok
      printf 'run_tests: bench %s built in %d s, %s CPU-s\n' "$bench" \
        $((SECONDS - job_start[$pid])) "$(cpu_seconds "$sim/$bench/build.times")"
    else
      bench_state[$bench]=fail
      echo "run_tests: bench $bench failed to build, see $sim/$bench/build.log"
    fi

    # Mutant runs wait for this file before they build their copies
    builds_left=$((builds_left - 1))
    [[ $builds_left -eq 0 ]] && : >"$sim/benches.done"
  else
    index=${job_test[$pid]}
    unset 'job_test[$pid]'
    running=$((running - 1))
    finish_test "$index" $((code == 0)) $((SECONDS - job_start[$pid]))
  fi
  unset pid
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

echo
printf '%-14s %-32s %8s %7s %7s  %s\n' Bench Test Seed Wall CPU Result
printf '%s\n' "${rows[@]}"
total=${#rows[@]}
if [[ $total -ne ${#test_name[@]} ]]; then
  echo "run_tests: $total results for ${#test_name[@]} tests"
  failed=1
fi
npass=$(printf '%s\n' "${rows[@]}" | grep -c ' PASS$')
nxfail=$(printf '%s\n' "${rows[@]}" | grep -c ' XFAIL$')
echo "$total tests: $npass passed, $nxfail expected failures, $((total - npass - nxfail)) failed"
if [[ $total -eq 0 ]]; then
  echo "run_tests: no tests selected"
  exit 1
fi
exit $failed
