#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one-line RTL faults for the mutant table
# ============================================================================
#
# Usage: dv/mutants/draw.sh <unit> <count> <seed> <bench> <test>
# Draws <count> lines of rtl/<unit>/*.v with shuf, half of them in control
# logic, and prints one table row per line (without id) with the fault taken
# from the fixed operator list below. The rows go into mutants.tsv with an id
# and the test expected to catch each, and the table is committed before any
# mutant runs.

set -eu
cd "$(dirname "$0")/../.."

unit=$1
count=$2
seed=$3
bench=$4
test=$5

# Fixed operator list: pattern@replacement
operators=(
  '==@!='
  '!=@=='
  '&&@||'
  '\|\|@\&\&'
  ' & @ | '
  ' \| @ \& '
  ' \+ @ - '
  ' - @ + '
  ' < @ >= '
  ' > @ <= '
  ' >= @ > '
  "1'b1@1'b0"
  "1'b0@1'b1"
  '!\(@('
  '~\(@('
)
control='valid|ready|state|count|level|ptr|done|ack|err|flush|start|last|full|empty|busy|grant|pop|push|run|abort|commit|issue|free|held'

random_source() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt </dev/zero 2>/dev/null
}

# Candidate lines: statements with an operator of the list, not declarations
candidates() {
  local pattern=
  local entry
  for entry in "${operators[@]}"; do
    pattern+="${pattern:+|}${entry%%@*}"
  done
  grep -HnE "$pattern" rtl/"$unit"/*.v |
    grep -vE ':[0-9]+:\s*(//|localparam|parameter|input|output|wire|reg|integer|genvar|`)' |
    grep -vE '^\S+:[0-9]+:.*\b(for|function|module)\b'
}

pick() {
  local kind=$1 number=$2
  if [[ $kind == control ]]; then
    candidates | grep -E ":[0-9]+:.*($control)" || true
  else
    candidates | grep -vE ":[0-9]+:.*($control)" || true
  fi | shuf --random-source=<(random_source "$seed-$kind") -n "$number"
}

# One fault per line: the first operator of the list that applies
fault() {
  local text=$1 entry from to
  for entry in "${operators[@]}"; do
    from=${entry%%@*}
    to=${entry#*@}
    if grep -qE -- "$from" <<<"$text"; then
      sed -E "0,/$from/s//$to/" <<<"$text"
      return
    fi
  done
}

control_count=$(((count + 1) / 2))
{
  pick control "$control_count" | sed 's/^/control\t/'
  pick data "$((count - control_count))" | sed 's/^/data\t/'
} | while IFS=$'\t' read -r kind hit; do
  file=${hit%%:*}
  rest=${hit#*:}
  line=${rest%%:*}
  text=${rest#*:}
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$kind" "$file" "$line" "$text" \
    "$(fault "$text")" "$bench" "$test"
done
