#!/usr/bin/env bash
# ============================================================================
# eqy_mutant.sh : prove a mutant equivalent to its module with eqy
# ============================================================================
#
# Usage: dv/formal/eqy_mutant.sh <id> (for example m12). Applies the mutant
# row of dv/mutants/mutants.tsv to a copy of its file, runs dv/formal/<id>.eqy
# against it and exits non-zero unless every partition is proved. FORMAL_DIR
# sets the work folder and FORMAL_JOBS the eqy -j.

set -u
cd "$(dirname "$0")/../.."

id=${1:?usage: eqy_mutant.sh <id>}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${FORMAL_DIR:-build/formal}/$id
config=dv/formal/$id.eqy

command -v eqy >/dev/null || { echo "formal: eqy not found"; exit 1; }
command -v yosys >/dev/null || { echo "formal: yosys not found"; exit 1; }
[[ -f $config ]] || { echo "formal: $config not found"; exit 1; }

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "formal: no row $id in $table"; exit 1; }
IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"

# Same rule as the mutant runner: the nearest line that holds the old text
rm -rf "$work"
mkdir -p "$work"
gate=$work/$(basename "$file")
at=$(awk -v text="$old" -v want="$line" '$0 == text {
    gap = NR - want; if (gap < 0) gap = -gap
    if (best == "" || gap < best) { best = gap; at = NR } }
  END { print at }' "$file")
[[ -n $at ]] || { echo "formal: $id is stale, its old text is not in $file"; exit 1; }
awk -v n="$at" -v text="$new" 'NR == n { print text; next } { print }' "$file" >"$gate"
if cmp -s "$file" "$gate"; then
  echo "formal: $id leaves $file unchanged"
  exit 1
fi

sed "s#@GATE@#$gate#" "$config" >"$work/$id.eqy"
TMPDIR=${TMPDIR:-/tmp} eqy -f -j "${FORMAL_JOBS:-2}" -d "$work/eqy" "$work/$id.eqy" >"$work/eqy.log" 2>&1
code=$?
tail -n 3 "$work/eqy.log"
if [[ $code -ne 0 ]] || ! grep -q 'DONE (PASS' "$work/eqy.log"; then
  echo "formal: $id not proved equivalent, see $work/eqy.log"
  exit 1
fi
echo "formal: $id proved equivalent to $file:$at"
