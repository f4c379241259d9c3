#!/usr/bin/env bash
# ============================================================================
# run_gate.sh : reset and job tests on the synthesized netlists
# ============================================================================
#
# Usage: dv/gate/run_gate.sh reset|job part... where a part is a unit
# (cmd, rd, ...) or glue. Each part runs in its own Icarus build, in which
# that part's netlist and the glue netlist replace their RTL and every other
# unit stays RTL. SYNTH_DIR holds the netlists of a block synthesis run,
# GATE_DIR the build folder and GATE_JOB the files of tb_gate_gen.
# GATE_MEM_KB limits the memory of each compile and simulation, and
# GATE_TIMEOUT the wall seconds of each simulation.

set -u
cd "$(dirname "$0")/../.."

test_name=${1:-}
shift
parts=("$@")
synth=${SYNTH_DIR:-build/synth}
gate=${GATE_DIR:-build/gate}
job=${GATE_JOB:-$gate/job}
mem_kb=${GATE_MEM_KB:-8000000}
timeout=${GATE_TIMEOUT:-3600}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

[[ $test_name == reset || $test_name == job ]] || { echo "gate: test must be reset or job"; exit 1; }
[[ ${#parts[@]} -gt 0 ]] || { echo "gate: no parts given"; exit 1; }
command -v iverilog >/dev/null || { echo "gate: iverilog not found"; exit 1; }
command -v vvp >/dev/null || { echo "gate: vvp not found"; exit 1; }
[[ -x /usr/bin/time ]] || { echo "gate: /usr/bin/time not found"; exit 1; }
[[ -n ${FLOW_HOME:-} && -d $cells ]] || { echo "gate: no ASAP7 cell models, FLOW_HOME not set"; exit 1; }
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [[ -f $model ]] || { echo "gate: no cell model $model"; exit 1; }
done
if [[ $test_name == job ]]; then
  for file in job.txt mem.hex exp.hex dontcare.hex; do
    [[ -f $job/$file ]] || { echo "gate: no job file $job/$file"; exit 1; }
  done
fi

# ----------------------------------------------------------------------------
# Netlists and sources
# ----------------------------------------------------------------------------

part_top() {
  if [[ $1 == glue ]]; then echo omq_top; else echo "omq_$1"; fi
}

netlist() {
  echo "$synth/$1/results/asap7/$(part_top "$1")/base/1_2_yosys.v"
}

# Instance of a unit in omq_top
instance() {
  sed -n "s/^ *omq_$1 \{1,\}\(u_[a-z0-9_]*\) .*/\1/p" rtl/top/omq_top.v | head -n 1
}

# Checks of the outputs of a unit netlist, by hierarchical name. Outputs
# named after a handshake or a control level must be known, and the others
# (payload qualified by a valid) are only reported when unknown. The first
# 15 indices belong to the block's own outputs.
control_words='valid|ready|done|ack|err|busy|work|job|run|fetch|open|phase|record|start|drain|flush|pop|take|en|irq|qacceptn|qdeny|qactive'

unit_checks() {
  local file=$1 top=$2 path=$3
  awk -v top="$top" -v path="$path" -v words="$control_words" '
    $1 == "module" && ($2 == top || index($2, top "(") == 1) { inside = 1; next }
    inside && /^endmodule/ { exit }
    inside && $1 == "output" {
      name = $NF
      sub(/;$/, "", name)
      stem = name
      sub(/_o$/, "", stem)
      task = stem ~ ("(^|_)(" words ")$") || stem ~ /(valid|ready)$/ ? "check_known" : "note_known"
      printf "      %s(%d, ^%s.%s, \"%s.%s\");\n", task, 15 + count++, path, name, path, name
    }
    END { if (!inside || count == 0) exit 1 }' "$file"
}

# The glue netlist passes every parameter of the blackboxed units, their
# localparams among them, and neither the RTL nor the unit netlists accept
# that. A copy without the parameter lists is read instead. omq_top sets no
# unit parameter, so the lists hold the defaults.
glue_copy() {
  awk '
    /^  omq_[a-z0-9_]+ #\($/ { name = $1; skip = 1; next }
    skip && /^  \) u_[a-z0-9_]+ \($/ { print "  " name " " $2 " ("; skip = 0; dropped++; next }
    skip { next }
    { print }
    END { if (skip || dropped == 0) exit 1 }' "$1"
}

status=0
glue_netlist=$(netlist glue)
glue=$gate/omq_top_glue.v
mkdir -p "$gate"
if [[ ! -f $glue_netlist ]]; then
  echo "gate: no netlist $glue_netlist"
  exit 1
fi
glue_copy "$glue_netlist" >"$glue.new" ||
  { echo "gate: no unit instances found in $glue_netlist"; exit 1; }
if cmp -s "$glue.new" "$glue"; then
  rm "$glue.new"
else
  mv "$glue.new" "$glue"
fi

for part in "${parts[@]}"; do
  dir=$gate/$part
  mkdir -p "$dir"
  rm -f "$dir/$test_name.log"
  sources=()
  if [[ ! -f $(netlist "$part") ]]; then
    echo "gate: $part: no netlist $(netlist "$part")"
    status=1
    continue
  fi

  # Every RTL file but those of the part and omq_top
  while read -r file; do
    [[ $file == rtl/top/* ]] && continue
    [[ $part != glue && $file == rtl/$part/* ]] && continue
    sources+=("$file")
  done < <(sed -n 's/^\(rtl\/.*\.v\)$/\1/p' rtl/omq_top.f)
  sources+=("$glue")
  [[ $part != glue ]] && sources+=("$(netlist "$part")")

  # The checks are replaced only when they change, so that the build is kept
  if [[ $part == glue ]]; then
    : >"$dir/gate_unit.new"
  else
    path=u_dut.$(instance "$part")
    [[ $path != u_dut. ]] || { echo "gate: $part: no instance in rtl/top/omq_top.v"; status=1; continue; }
    unit_checks "$(netlist "$part")" "omq_$part" "$path" >"$dir/gate_unit.new" ||
      { echo "gate: $part: no outputs of omq_$part in its netlist"; status=1; continue; }
  fi
  if cmp -s "$dir/gate_unit.new" "$dir/gate_unit.vh"; then
    rm "$dir/gate_unit.new"
  else
    mv "$dir/gate_unit.new" "$dir/gate_unit.vh"
  fi

  # ------------------------------------------------------------------------
  # Build
  # ------------------------------------------------------------------------

  # One build serves both tests. It is remade when the name, size or time of
  # any of its files has changed.
  inputs=(dv/gate/tb_gate.v "$dir/gate_unit.vh" rtl/include/*.vh rtl/macros/*.v "${sources[@]}"
    "${cell_models[@]}")
  stat -c '%n %s %Y' "${inputs[@]}" >"$dir/inputs.new"
  build=1
  if [[ -f $dir/tb_gate.vvp ]] && cmp -s "$dir/inputs.new" "$dir/inputs.txt"; then
    build=0
    rm "$dir/inputs.new"
  fi
  if [[ $build -eq 1 ]]; then
    rm -f "$dir/tb_gate.vvp"
    (
      ulimit -v "$mem_kb"
      exec /usr/bin/time -f 'build: %e s, %M kB' iverilog -g2012 -o "$dir/tb_gate.vvp" -s tb_gate \
        -I rtl/include -I "$dir" dv/gate/tb_gate.v rtl/macros/*.v "${sources[@]}" "${cell_models[@]}"
    ) >"$dir/build.log" 2>&1
    code=$?
    if [[ $code -ne 0 || ! -f $dir/tb_gate.vvp ]]; then
      tail -n 20 "$dir/build.log"
      echo "gate: $part: build failed (exit $code), see $dir/build.log"
      status=1
      continue
    fi
    mv "$dir/inputs.new" "$dir/inputs.txt"
    echo "gate: $part: $(tail -n 1 "$dir/build.log")"
  fi

  # ------------------------------------------------------------------------
  # Run
  # ------------------------------------------------------------------------

  log=$dir/$test_name.log
  (
    ulimit -v "$mem_kb"
    exec timeout "$timeout" /usr/bin/time -f 'run: %e s, %M kB' vvp -n "$dir/tb_gate.vvp" \
      +TEST="$test_name" +JOB="$job"
  ) >"$log" 2>&1
  code=$?
  [[ $code -eq 124 ]] && echo "Timed out after $timeout s" >>"$log"

  # Pass needs exit code 0, no error line and TEST PASSED as the last line
  # of the bench's own output
  if [[ $code -eq 0 ]] && ! grep -q 'ERROR' "$log" &&
    grep -v '^run: \|\$finish called' "$log" | tail -n 1 | grep -q 'TEST PASSED'; then
    result=PASS
  else
    result=FAIL
    status=1
    grep 'ERROR\|Timed out' "$log" | head -n 40
  fi
  printf 'gate: %-5s %-5s %s, %s\n' "$test_name" "$part" "$result" "$(grep '^run: ' "$log" || echo 'no run figures')"
done
exit $status
