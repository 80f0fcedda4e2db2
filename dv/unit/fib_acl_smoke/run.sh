#!/usr/bin/env bash
# Build and run the route-ACL block smoke test
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/fib_acl_smoke}
mkdir -p "$build"

# List the sources of the route-ACL build, then the ACL checkers
sources=$(cd "$root" && awk '$1 == "-f" { system("cat " $2); next } { print }' rtl/gr_fib_acl.f |
  sed "s|^|$root/|")

echo "fib_acl_smoke: building in $build"
verilator --binary --timing --assert --x-assign unique --x-initial unique -j "${JOBS:-2}" \
  -Wno-fatal -DGR_SMALL_POOLS -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module gr_fib_acl_smoke_tb --Mdir "$build/obj" "$root/rtl/lint.vlt" $sources \
  "$root"/dv/chk/gr_acl*.sv "$root"/dv/chk/gr_cnt*.sv \
  "$root/dv/unit/fib_acl_smoke/gr_fib_acl_smoke_tb.sv" -o gr_fib_acl_smoke_tb \
  > "$build/build.log" 2>&1 || { tail -n 40 "$build/build.log"; exit 1; }

echo "fib_acl_smoke: running"
"$build/obj/gr_fib_acl_smoke_tb" +verilator+rand+reset+2
