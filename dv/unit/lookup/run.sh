#!/usr/bin/env bash
# Build and run the lookup-side unit testbenches
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/lookup}
mkdir -p "$build"
tests=${*:-tb_gr_lkfe tb_gr_nhop tb_gr_pool tb_gr_fib_lookup}

# Take the interfaces of the route build only
mapfile -t interfaces < <(grep '^rtl/if/' "$root/rtl/gr_fib_route.f" | sed "s|^|$root/|")
common=(
  "$root/rtl/pkg/gr_ram_pkg.sv"
  "$root/rtl/pkg/gr_pkg.sv"
  "${interfaces[@]}"
  "$root"/rtl/prim/*.sv
)

sources() {
  case $1 in
    tb_gr_lkfe)
      echo "$root/rtl/lkfe/gr_crc32.sv $root/rtl/lkfe/gr_lkfe.sv $root/dv/chk/gr_lkfe_chk.sv" ;;
    tb_gr_nhop)
      echo "$root/rtl/nhop/gr_resq.sv $root/rtl/nhop/gr_nhop_lane.sv $root/rtl/nhop/gr_nhop.sv" \
           "-y $root/rtl/nhop $root/dv/chk/gr_nhop_chk.sv" ;;
    tb_gr_pool)
      echo "$root/rtl/pool/gr_pool.sv $root/dv/chk/gr_pool_chk.sv" ;;
    tb_gr_fib_lookup)
      # Units split over several files are found by module name
      grep -v -e '^rtl/pkg/' -e '^rtl/if/' -e '^rtl/prim/' "$root/rtl/gr_fib_route.f" | sed "s|^|$root/|"
      echo "-y $root/rtl/nhop -y $root/rtl/alloc -y $root/rtl/build -y $root/rtl/cmd -y $root/rtl/walk"
      echo "$root/dv/chk/gr_lkfe_chk.sv $root/dv/chk/gr_pool_chk.sv $root/dv/chk/gr_nhop_chk.sv"
      echo "$root/dv/tb/gr_backdoor.sv" ;;
  esac
}

status=0
for test in $tests; do
  echo "== $test: build"
  # shellcheck disable=SC2046
  verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique -j 2 \
    --timescale 1ns/1ps "$root/rtl/lint.vlt" "$root/dv/unit/lookup/lint.vlt" --top-module "$test" --Mdir "$build/$test" -o "$test" \
    "${common[@]}" $(sources "$test") "$root/dv/unit/lookup/$test.sv" >"$build/$test.build.log" 2>&1 ||
    { cat "$build/$test.build.log"; status=1; continue; }
  echo "== $test: run"
  "$build/$test/$test" +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet | tee "$build/$test.log" || status=1
  grep -Eq '^[0-9]+ passed, 0 failed$' "$build/$test.log" || status=1
done
exit $status
