#!/bin/sh
# Build and run the trie level testbench in each parameter set
set -e
cd "$(dirname "$0")/../../.."
BUILD=${BUILD_DIR:-build/walk}
SEEDS=${SEEDS:-"1 2 3"}

build() {
  echo "run.sh: building $1"
  verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique -j "${JOBS:-4}" \
    --top-module tb_walk --Mdir "$BUILD/$1" $2 -f dv/unit/walk/tb_walk.f \
    >"$BUILD/$1.build.log" 2>&1 || { cat "$BUILD/$1.build.log"; exit 1; }
}

mkdir -p "$BUILD"
build obj ""
build obj_formal "-DGR_FORMAL_CFG"
build obj_formal_lat "-DGR_FORMAL_CFG -DGR_FORMAL_LAT"

for seed in $SEEDS; do
  echo "run.sh: default parameters, seed $seed"
  "$BUILD/obj/Vtb_walk" +verilator+rand+reset+2 +seed=$seed
  echo "run.sh: formal parameters, seed $seed"
  "$BUILD/obj_formal/Vtb_walk" +verilator+rand+reset+2 +seed=$seed
  echo "run.sh: formal parameters with unequal pool latencies, seed $seed"
  "$BUILD/obj_formal_lat/Vtb_walk" +verilator+rand+reset+2 +seed=$seed
done
