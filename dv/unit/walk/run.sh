#!/bin/sh
# Build and run the trie level testbench in each parameter set
set -e
cd "$(dirname "$0")/../../.."
BUILD=${BUILD_DIR:-build/walk}
SEEDS=${SEEDS:-"1 2 3"}
SETS=${WALK_SETS:-"default formal formal_lat"}

build() {
  echo "run.sh: building $1"
  verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique -j "${JOBS:-4}" \
    --top-module tb_walk --Mdir "$BUILD/$1" $2 -f dv/unit/walk/tb_walk.f \
    >"$BUILD/$1.build.log" 2>&1 || { cat "$BUILD/$1.build.log"; exit 1; }
}

# Look up the folder, defines and name of a parameter set
lookup() {
  case $1 in
    default) dir=obj; defines=""; name="default parameters" ;;
    formal) dir=obj_formal; defines="-DGR_FORMAL_CFG"; name="formal parameters" ;;
    formal_lat)
      dir=obj_formal_lat; defines="-DGR_FORMAL_CFG -DGR_FORMAL_LAT"
      name="formal parameters with unequal pool latencies" ;;
    *) echo "run.sh: unknown parameter set $1"; exit 1 ;;
  esac
}

for set in $SETS; do
  lookup "$set"
done

mkdir -p "$BUILD"
for set in $SETS; do
  lookup "$set"
  build "$dir" "$defines"
done

for seed in $SEEDS; do
  for set in $SETS; do
    lookup "$set"
    echo "run.sh: $name, seed $seed"
    "$BUILD/$dir/Vtb_walk" +verilator+rand+reset+2 +seed=$seed
  done
done
