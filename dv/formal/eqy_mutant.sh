#!/usr/bin/env bash
# ============================================================================
# eqy_mutant.sh : prove a mutant equivalent to its module with eqy
# ============================================================================
#
# Usage: dv/formal/eqy_mutant.sh <id> (for example m12). Applies the mutant
# row of dv/mutants/mutants.tsv to a copy of its file and runs
# dv/formal/<id>.eqy against it, and does the same with the control fault
# of dv/formal/controls.tsv. Exits non-zero unless eqy proves every
# partition of the mutant and fails on the control. FORMAL_DIR sets the work
# folder and FORMAL_JOBS the eqy -j.

set -u
cd "$(dirname "$0")/../.."

id=${1:?usage: eqy_mutant.sh <id>}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
controls=dv/formal/controls.tsv
work=${FORMAL_DIR:-build/formal}/$id
config=dv/formal/$id.eqy

command -v eqy >/dev/null || { echo "formal: eqy not found"; exit 1; }
command -v yosys >/dev/null || { echo "formal: yosys not found"; exit 1; }
[[ -f $config ]] || { echo "formal: $config not found"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Copy of the row's file with one line replaced, by the rule of the mutant
# runner (the nearest line that holds the old text), then eqy on it
run_eqy() {
  local source=$1 name=$2 row file line old new at gate code start=$SECONDS
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$source")
  [[ -n $row ]] || { echo "formal: no row $id in $source"; return 2; }
  if [[ $source == "$controls" ]]; then
    IFS=$'\t' read -r _ file line old new <<<"$row"
  else
    IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
  fi
  at=$(awk -v text="$old" -v want="$line" '$0 == text {
      gap = NR - want; if (gap < 0) gap = -gap
      if (best == "" || gap < best) { best = gap; at = NR } }
    END { print at }' "$file")
  [[ -n $at ]] || { echo "formal: $id $name is stale, its old text is not in $file"; return 2; }
  mkdir -p "$work/$name"
  gate=$work/$name/$(basename "$file")
  awk -v n="$at" -v text="$new" 'NR == n { print text; next } { print }' "$file" >"$gate"
  if cmp -s "$file" "$gate"; then
    echo "formal: $id $name leaves $file unchanged"
    return 2
  fi
  sed "s#@GATE@#$gate#" "$config" >"$work/$name/$id.eqy"
  TMPDIR=${TMPDIR:-/tmp} eqy -f -j "${FORMAL_JOBS:-2}" -d "$work/$name/eqy" "$work/$name/$id.eqy" \
    >"$work/$name.log" 2>&1
  code=$?
  tail -n 1 "$work/$name.log"
  echo "formal: $id $name at $file:$at ($((SECONDS - start)) s)"
  [[ $code -eq 0 ]] && grep -q 'DONE (PASS' "$work/$name.log"
}

# Mutant and control run side by side. A control that eqy proves would show
# that the partitions hide the register.
run_eqy "$table" mutant >"$work/mutant.result" &
mutant_pid=$!
run_eqy "$controls" control >"$work/control.result" &
control_pid=$!
wait "$mutant_pid"
mutant=$?
wait "$control_pid"
control=$?
cat "$work/mutant.result" "$work/control.result"

if [[ $mutant -eq 1 ]]; then
  echo "formal: $id not proved equivalent, see $work/mutant.log"
fi
if [[ $control -eq 0 ]]; then
  echo "formal: control of $id proved equivalent, see $work/control.log"
fi
if [[ $mutant -ne 0 || $control -ne 1 ]]; then
  exit 1
fi
echo "formal: $id proved equivalent, and its control fails as expected"
