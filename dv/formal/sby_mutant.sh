#!/usr/bin/env bash
# ============================================================================
# sby_mutant.sh : prove a mutant equivalent under a protocol with sby
# ============================================================================
#
# Usage: dv/formal/sby_mutant.sh <id> (for example m42). Writes two copies of
# the mutant's module, renamed to <module>_gate: one with the row of
# dv/mutants/mutants.tsv applied and one with the control fault of
# dv/formal/controls.tsv. dv/formal/<id>.sby then runs three tasks on the
# same miter, side by side. prove must pass, cover must reach every cover
# and control must find a failed assertion. A Yosys lemma dv/formal/<id>.ys,
# if there is one, must pass on the unmutated module and fail on its own
# control fault (row <id>.ys of controls.tsv). Exits non-zero otherwise.
# FORMAL_DIR sets the work folder.

set -u
cd "$(dirname "$0")/../.."

id=${1:?usage: sby_mutant.sh <id>}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
controls=dv/formal/controls.tsv
work=${FORMAL_DIR:-build/formal}/$id
config=dv/formal/$id.sby

command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
command -v yosys >/dev/null || { echo "formal: yosys not found"; exit 1; }
[[ -f $config ]] || { echo "formal: $config not found"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Copy of the row's file with one line replaced, by the rule of the mutant
# runner (the nearest line that holds the old text), and the module renamed
# with the suffix given (none for the lemma's control)
write_gate() {
  local source=$1 name=$2 out=$3 key=${4:-$id} suffix=${5-_gate}
  local row file line old new at module changed
  row=$(awk -F'\t' -v id="$key" '$1 == id' "$source")
  [[ -n $row ]] || { echo "formal: no row $key in $source"; return 1; }
  IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
  if [[ $source == "$controls" ]]; then
    IFS=$'\t' read -r _ file line old new <<<"$row"
  fi
  at=$(awk -v text="$old" -v want="$line" '$0 == text {
      gap = NR - want; if (gap < 0) gap = -gap
      if (best == "" || gap < best) { best = gap; at = NR } }
    END { print at }' "$file")
  [[ -n $at ]] || { echo "formal: $id $name is stale, its old text is not in $file"; return 1; }
  module=$(basename "$file" .v)
  awk -v n="$at" -v text="$new" -v module="$module" -v suffix="$suffix" '
    NR == n { print text; next }
    $0 == "module " module " (" { print "module " module suffix " ("; renamed = 1; next }
    { print }
    END { if (!renamed) exit 1 }' "$file" >"$out" ||
    { echo "formal: module $module not found in $file"; return 1; }
  changed=$(diff "$file" "$out" | grep -c '^>')
  if [[ $changed -ne $((${#suffix} > 0 ? 2 : 1)) ]]; then
    echo "formal: $id $name does not change exactly one line of $file"
    return 1
  fi
  echo "formal: $id $name at $file:$at"
}

write_gate "$table" mutant "$work/mutant.v" || exit 1
write_gate "$controls" control "$work/control.v" || exit 1

failed=0
root=$PWD
sed -e "s#@ROOT@#$root#g" -e "s#@MUTANT@#$root/$work/mutant.v#" \
  -e "s#@CONTROL@#$root/$work/control.v#" "$config" >"$work/$id.sby"

# A lemma in a Yosys script, if the proof has one, runs on the unmutated
# module and on its own control fault, which it must find
lemma=dv/formal/$id.ys
lemma_check() {
  local name=$1 source=$2 start=$SECONDS
  sed -e "s#@ROOT@#$root#g" -e "s#@MODULE@#$source#" "$lemma" >"$work/$name.ys"
  TMPDIR=/tmp yosys -q -l "$work/$name.log" "$work/$name.ys" >/dev/null 2>&1
  echo "$? $((SECONDS - start))" >"$work/$name.seconds"
}
if [[ -f $lemma ]]; then
  write_gate "$controls" "lemma control" "$work/lemma_control.v" "$id.ys" "" || exit 1
fi

# The tasks run side by side, each in a folder of its own because sby keeps
# a status database beside the .sby file, and each gets its expected result
for task in prove cover control; do
  (
    start=$SECONDS
    mkdir -p "$work/$task"
    cp "$work/$id.sby" "$work/$task/"
    cd "$work/$task" && TMPDIR=/tmp sby -f "$id.sby" "$task" >"../$task.log" 2>&1
    echo $((SECONDS - start)) >"../$task.seconds"
  ) &
done
if [[ -f $lemma ]]; then
  file=$(awk -F'\t' -v id="$id.ys" '$1 == id { print $2 }' "$controls")
  lemma_check lemma "$root/$file" &
  lemma_check lemma_control "$root/$work/lemma_control.v" &
fi
wait

if [[ -f $lemma ]]; then
  read -r code elapsed <"$work/lemma.seconds"
  if [[ $code -eq 0 ]] && grep -q 'SUCCESS' "$work/lemma.log"; then
    echo "formal: $id lemma PASS as expected ($elapsed s)"
  else
    echo "formal: $id lemma not proved, see $work/lemma.log"
    failed=1
  fi
  read -r code elapsed <"$work/lemma_control.seconds"
  if [[ $code -ne 0 ]] && grep -q 'proof did fail' "$work/lemma_control.log"; then
    echo "formal: $id lemma control FAIL as expected ($elapsed s)"
  else
    echo "formal: $id lemma control not found, see $work/lemma_control.log"
    failed=1
  fi
fi

for task in prove cover control; do
  status=$(awk '{ print $1 }' "$work/$task/${id}_$task/status" 2>/dev/null)
  elapsed=$(cat "$work/$task.seconds" 2>/dev/null)
  case $task in
    prove | cover) want=PASS ;;
    control) want=FAIL ;;
  esac
  if [[ $task == control && $status == FAIL ]] &&
    ! grep -q 'Assert failed\|failed assertion' "$work/control.log"; then
    status="FAIL without a failed assertion"
  fi
  if [[ $status == "$want" ]]; then
    echo "formal: $id $task ${status} as expected (${elapsed} s)"
  else
    echo "formal: $id $task ${status:-no result}, expected $want, see $work/$task.log"
    failed=1
  fi
done

if [[ $failed -ne 0 ]]; then
  echo "formal: $id not proved equivalent"
  exit 1
fi
echo "formal: $id proved equivalent under the configuration protocol"
