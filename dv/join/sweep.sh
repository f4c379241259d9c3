#!/usr/bin/env bash
# ============================================================================
# sweep.sh : seed sweep of the join bench's random tests
# ============================================================================
#
# Usage: dv/join/sweep.sh [seeds] [first seed] (defaults 200 and 1000). Runs
# rand_inner, rand_left, rand_semi and rand_anti once for every seed, with
# +STALLS, through dv/run_tests.sh. SWEEP_DIR is the build folder (default
# build/join_sweep). JOBS, BUILD_JOBS and TEST_TIMEOUT pass through. Not part
# of make test.

set -u
cd "$(dirname "$0")/../.."

seeds=${1:-200}
first=${2:-1000}
dir=${SWEEP_DIR:-build/join_sweep}

[[ $seeds =~ ^[1-9][0-9]*$ && $first =~ ^[0-9]+$ ]] ||
  { echo "sweep: seed count and first seed must be integers"; exit 1; }

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------

mkdir -p "$dir"
list=$dir/sweep.list
: >"$list"
for ((seed = first; seed < first + seeds; seed++)); do
  for test in rand_inner rand_left rand_semi rand_anti; do
    echo "join ${test}_$seed +TEST=$test +SEED=$seed +STALLS" >>"$list"
  done
done

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

SIM_DIR=$dir/sim TESTS= dv/run_tests.sh "$list" | tee "$dir/sweep.log"
code=${PIPESTATUS[0]}

# Records the bench reported missing, per failing run
grep -l 'records missing' "$dir"/sim/join/rand_*.log 2>/dev/null | while read -r log; do
  echo "sweep: $(basename "$log" .log): $(grep -m 1 'records missing' "$log")"
done
exit "$code"
