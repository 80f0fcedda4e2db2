#!/usr/bin/env bash
# Block synthesis with one netlist per shape
set -euo pipefail

unit=$1
work=$2
repo=$(cd "$(dirname "$0")/.." && pwd)
shape_jobs=${SHAPE_JOBS:-3}

orfs() {
  TMPDIR=/tmp make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$repo/syn/config.mk" "$@"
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

# Elaborate the block and list its shapes, unless no input changed
# The flow would otherwise read the block again with its own front end.
read=$RESULTS_DIR/1_1_yosys_canonicalize.rtlil
orfs WORK_HOME="$work" UNIT="$unit" "$RESULTS_DIR/clock_period.txt" > /dev/null
if [ ! -f "$read" ] || [ -n "$(find $VERILOG_FILES $LIB_FILES "$RESULTS_DIR/clock_period.txt" \
  "$repo/syn/block_read.tcl" "$repo/syn/block_shapes.py" "$repo/syn/config.mk" -newer "$read")" ]; then
  echo "block: reading $unit, log in $LOG_DIR/1_1_block_read.log"
  yosys -q -l "$LOG_DIR/1_1_block_read.log" -c "$repo/syn/block_read.tcl"
  touch "$read"
fi
cat "$RESULTS_DIR/block_shapes.txt"

# Synthesize every shape on its own, a few at a time
mkdir -p "$work/shapes"
while read -r shape kind count params; do
  (
    orfs WORK_HOME="$work/shapes/$shape" UNIT="$kind" SHAPE_PARAMS="$params" synth \
      > "$work/shapes/$shape.log" 2>&1 || { echo "block: shape $shape failed, see $work/shapes/$shape.log"; exit 1; }
    netlist=$work/shapes/$shape/results/asap7/$kind/base/1_2_yosys.v
    sed -e "s/^module $kind(/module $shape(/" "$netlist" > "$work/shapes/$shape.v"
    grep -q "^module $shape(" "$work/shapes/$shape.v" || { echo "block: no module $kind in $netlist"; exit 1; }
    echo "block: shape $shape synthesized"
  ) &
  while [ "$(jobs -rp | wc -l)" -ge "$shape_jobs" ]; do
    wait -n
  done
done < "$RESULTS_DIR/block_shapes.txt"

# Synthesize the block around the shapes
echo "block: synthesizing $unit, log in $LOG_DIR/1_2_yosys.log"
orfs WORK_HOME="$work" UNIT="$unit" "$RESULTS_DIR/1_2_yosys.v"
status=0
while [ "$(jobs -rp | wc -l)" -gt 0 ]; do
  wait -n || status=1
done
[ "$status" -eq 0 ] || { echo "block: a shape failed"; exit 1; }

# Model every shape at both corners
export SHAPE_DIR=$work/shapes
shapes=()
while read -r shape kind count params; do
  for corner in WC BC; do
    libs=${corner}_LIB_FILES
    SHAPE=$shape SHAPE_NETLIST=$SHAPE_DIR/$shape.v SHAPE_CORNER=$corner SHAPE_LIBS="${!libs}" \
      CLOCK_PERIOD=$(cat "$RESULTS_DIR/clock_period.txt") SHAPE_REPORT=$SHAPE_DIR/$shape.$corner.rpt \
      SHAPE_MODEL=$SHAPE_DIR/$shape.$corner.lib \
      sta -no_init -exit "$repo/syn/shape_model.tcl" > "$SHAPE_DIR/$shape.$corner.model.log" 2>&1 ||
      { echo "block: no $corner model of $shape, see $SHAPE_DIR/$shape.$corner.model.log"; exit 1; }
    grep "^shape " "$SHAPE_DIR/$shape.$corner.rpt"
  done
  python3 "$repo/syn/shape_lef.py" "$SHAPE_DIR/$shape.WC.lib" "$SHAPE_DIR/$shape.lef"
  shapes+=("$shape")
done < "$RESULTS_DIR/block_shapes.txt"

# Time the block with every shape
export BLOCK_NETLISTS="$RESULTS_DIR/1_2_yosys.v"
export BLOCK_SHAPES="${shapes[*]}"
export BLOCK_REPORT=$REPORTS_DIR/block_timing.rpt
openroad -no_init -exit "$repo/syn/block_timing.tcl" | tee "$LOG_DIR/block_timing.log"
