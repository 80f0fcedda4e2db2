#!/usr/bin/env bash
# Block synthesis with one netlist per shape and per unit
set -euo pipefail

unit=$1
work=$2
repo=$(cd "$(dirname "$0")/.." && pwd)
hier=${BLOCK_HIER:-0}
synth_jobs=${SYNTH_JOBS:-3}

orfs() {
  TMPDIR=/tmp make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" NUM_CORES=1 "$@"
}

# Take the flow's settings for the unit in one make call
# Each print target writes one line, "NAME: value". An empty value is allowed,
# but a missing line stops the script.
export SYN_DIR=$repo/syn
names=(LIB_FILES RESULTS_DIR LOG_DIR REPORTS_DIR DESIGN_NAME VERILOG_FILES VERILOG_DEFINES
  VERILOG_TOP_PARAMS SHAPE_MODULES WC_LIB_FILES BC_LIB_FILES SDC_FILE TECH_LEF SC_LEF ADDITIONAL_LEFS PLATFORM_DIR)
settings=$(orfs WORK_HOME="$work" UNIT="$unit" "${names[@]/#/print-}")
for name in "${names[@]}"; do
  line=$(grep -m 1 -E "^$name:( |$)" <<< "$settings") || {
    echo "block: the flow printed no $name for $unit"
    exit 1
  }
  value=${line#"$name:"}
  export "$name=${value# }"
done
mkdir -p "$RESULTS_DIR" "$LOG_DIR" "$REPORTS_DIR"

# Time the flat netlist of the gate-level test instead
# It is synthesized by the plain flow of make gates, with no kept hierarchy,
# and timed like a block with no models, for a comparison with the
# hierarchical run of the same build.
if [ "${BLOCK_FLAT:-0}" = 1 ]; then
  flat=$work/flat
  reports=$flat/reports/asap7/$unit/base
  mkdir -p "$reports"
  echo "block: synthesizing $unit flat, log in $flat/$unit.log"
  orfs WORK_HOME="$flat" UNIT="$unit" LAYOUT=1 synth > "$flat/$unit.log" 2>&1 ||
    { echo "block: $unit failed, see $flat/$unit.log"; exit 1; }
  BLOCK_NETLISTS=$flat/results/asap7/$unit/base/1_2_yosys.v BLOCK_SHAPES="" BLOCK_UNITS="" \
    BLOCK_REPORT=$reports/block_timing.rpt openroad -no_init -exit "$repo/syn/block_timing.tcl" \
    > "$flat/$unit.timing.log" 2>&1 ||
    { tail -n 20 "$flat/$unit.timing.log"; echo "block: timing failed, see $flat/$unit.timing.log"; exit 1; }
  python3 "$repo/syn/block_summary.py" "$reports/block_timing.rpt" /dev/null /dev/null
  exit
fi

# Elaborate the block and list its shapes, unless no input changed
# The flow would otherwise read the block again with its own front end. A
# hierarchical run splits the elaborated block into its units first.
orfs WORK_HOME="$work" UNIT="$unit" "$RESULTS_DIR/clock_period.txt" > /dev/null
read=$RESULTS_DIR/1_1_yosys_canonicalize.rtlil
if [ "$hier" = 1 ]; then
  read=$RESULTS_DIR/block_read.rtlil
fi
export BLOCK_READ_OUT=$read
if [ ! -f "$read" ] || [ -n "$(find $VERILOG_FILES $LIB_FILES "$RESULTS_DIR/clock_period.txt" \
  "$repo/syn/block_read.tcl" "$repo/syn/block_shapes.py" "$repo/syn/config.mk" -newer "$read")" ]; then
  echo "block: reading $unit, log in $LOG_DIR/1_1_block_read.log"
  yosys -q -l "$LOG_DIR/1_1_block_read.log" -c "$repo/syn/block_read.tcl"
  touch "$read"
fi
cat "$RESULTS_DIR/block_shapes.txt"
units_dir=$work/units/$unit
unit_list=$units_dir/units.txt
rm -rf "$units_dir"
if [ "$hier" = 1 ]; then
  python3 "$repo/syn/hier_units.py" "$read" "$DESIGN_NAME" "$units_dir"
  cat "$unit_list"
  cp "$units_dir/$DESIGN_NAME.rtlil" "$RESULTS_DIR/1_1_yosys_canonicalize.rtlil"
else
  mkdir -p "$units_dir"
  : > "$unit_list"
fi

# Run a step in the background, at most SYNTH_JOBS at a time
# A step that fails leaves its name in a file, because the status of a job
# that ends while another is awaited is lost.
failed=$work/failed_steps
rm -f "$failed"
start_job() {
  { "$@" || echo "$*" >> "$failed"; } &
  while [ "$(jobs -rp | wc -l)" -ge "$synth_jobs" ]; do
    wait -n || true
  done
}
wait_jobs() {
  wait
  if [ -s "$failed" ]; then
    echo "block: $1 failed: $(tr '\n' ' ' < "$failed")"
    exit 1
  fi
}

synth_shape() {
  local shape=$1 kind=$2 params=$3
  orfs WORK_HOME="$work/shapes/$shape" UNIT="$kind" SHAPE_PARAMS="$params" synth \
    > "$work/shapes/$shape.log" 2>&1 || { echo "block: shape $shape failed, see $work/shapes/$shape.log"; return 1; }
  local netlist=$work/shapes/$shape/results/asap7/$kind/base/1_2_yosys.v
  sed -e "s/^module $kind(/module $shape(/" "$netlist" > "$work/shapes/$shape.v"
  grep -q "^module $shape(" "$work/shapes/$shape.v" || { echo "block: no module $kind in $netlist"; return 1; }
  echo "block: shape $shape synthesized"
}

# Synthesize a unit from its part of the block's elaboration
# The copied RTLIL is newer than every input of the flow's read step, so the
# flow starts from it.
synth_unit() {
  local name=$1 dir=$units_dir/$1
  local results=$dir/results/asap7/${unit}_hier/base
  {
    orfs WORK_HOME="$dir" UNIT="$unit" HIER_MODULE="$name" "$results/clock_period.txt" &&
      cp "$units_dir/$name.rtlil" "$results/1_1_yosys_canonicalize.rtlil" &&
      orfs WORK_HOME="$dir" UNIT="$unit" HIER_MODULE="$name" "$results/1_2_yosys.v"
  } > "$dir.log" 2>&1 || { echo "block: unit $name failed, see $dir.log"; return 1; }
  grep -q "^module $name(" "$results/1_2_yosys.v" || { echo "block: no module $name in $results/1_2_yosys.v"; return 1; }
  echo "block: unit $name synthesized"
}

synth_top() {
  orfs WORK_HOME="$work" UNIT="$unit" "$RESULTS_DIR/1_2_yosys.v" > "$LOG_DIR/block_synth.log" 2>&1 ||
    { echo "block: $unit failed, see $LOG_DIR/block_synth.log"; return 1; }
  echo "block: $unit synthesized around its shapes and units"
}

# Model a shape or a unit at one corner
# A unit's model is taken through the models of the shapes that it holds.
model() {
  local name=$1 dir=$2 netlist=$3 corner=$4 shapes=$5 label=$6
  local libs=${corner}_LIB_FILES
  local model_libs=${!libs}
  for shape in $shapes; do
    model_libs+=" $SHAPE_DIR/$shape.$corner.lib"
  done
  SHAPE=$name SHAPE_NETLIST=$netlist SHAPE_CORNER=$corner SHAPE_LIBS="$model_libs" SHAPE_LABEL=$label \
    SHAPE_PARTS="$shapes" CLOCK_PERIOD=$(cat "$RESULTS_DIR/clock_period.txt") \
    SHAPE_REPORT=$dir/$name.$corner.rpt SHAPE_MODEL=$dir/$name.$corner.lib \
    sta -no_init -exit "$repo/syn/shape_model.tcl" > "$dir/$name.$corner.model.log" 2>&1 ||
    { echo "block: no $corner model of $name, see $dir/$name.$corner.model.log"; return 1; }
  grep "^$label " "$dir/$name.$corner.rpt"
}

# Synthesize every shape, unit and the top on its own
echo "block: $synth_jobs synthesis jobs at a time"
mkdir -p "$work/shapes"
while read -r shape kind count params; do
  start_job synth_shape "$shape" "$kind" "$params"
done < "$RESULTS_DIR/block_shapes.txt"
while read -r name kind count instances shapes; do
  start_job synth_unit "$name"
done < "$unit_list"
echo "block: synthesizing $unit, log in $LOG_DIR/block_synth.log"
start_job synth_top
wait_jobs synthesis

# Model every shape at both corners, then every unit
export SHAPE_DIR=$work/shapes
shapes=()
while read -r shape kind count params; do
  for corner in WC BC; do
    start_job model "$shape" "$SHAPE_DIR" "$SHAPE_DIR/$shape.v" "$corner" "" shape
  done
  shapes+=("$shape")
done < "$RESULTS_DIR/block_shapes.txt"
wait_jobs "shape models"
for shape in "${shapes[@]}"; do
  python3 "$repo/syn/shape_lef.py" "$SHAPE_DIR/$shape.WC.lib" "$SHAPE_DIR/$shape.lef"
done
units=()
while read -r name kind count instances held; do
  for corner in WC BC; do
    start_job model "$name" "$units_dir" "$units_dir/$name/results/asap7/${unit}_hier/base/1_2_yosys.v" \
      "$corner" "${held//[,-]/ }" module
  done
  units+=("$name")
done < "$unit_list"
wait_jobs "unit models"
for name in "${units[@]}"; do
  python3 "$repo/syn/shape_lef.py" "$units_dir/$name.WC.lib" "$units_dir/$name.lef"
done

# Time the block with every shape or unit model
# A hierarchical run reads only the unit models, which hold the shapes.
export BLOCK_NETLISTS="$RESULTS_DIR/1_2_yosys.v"
export BLOCK_SHAPES="${shapes[*]}"
export BLOCK_UNITS="${units[*]}"
export UNIT_DIR=$units_dir
export BLOCK_REPORT=$REPORTS_DIR/block_timing.rpt
rm -f "$BLOCK_REPORT"
openroad -no_init -exit "$repo/syn/block_timing.tcl" > "$LOG_DIR/block_timing.log" 2>&1 ||
  { tail -n 20 "$LOG_DIR/block_timing.log"; echo "block: timing failed, see $LOG_DIR/block_timing.log"; exit 1; }
python3 "$repo/syn/block_summary.py" "$BLOCK_REPORT" "$RESULTS_DIR/block_shapes.txt" "$unit_list"
