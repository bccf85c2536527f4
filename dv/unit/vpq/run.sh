#!/usr/bin/env bash
# VPQ and validation unit testbench

set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit_vpq}
cd "$root"
mkdir -p "$build"

echo "building tb_hlv_vpq"
verilator --binary --timing --assert -j 2 -CFLAGS -O0 -Irtl \
  rtl/hlv_pkg.sv rtl/hlv_vpq.sv rtl/hlv_validate.sv dv/unit/vpq/tb_hlv_vpq.sv \
  --top-module tb_hlv_vpq --Mdir "$build/obj" >"$build/build.log" 2>&1 ||
  { tail -20 "$build/build.log"; echo "build failed"; echo "0 passed, 1 failed"; exit 1; }

echo "running tb_hlv_vpq"
"$build/obj/Vtb_hlv_vpq"
