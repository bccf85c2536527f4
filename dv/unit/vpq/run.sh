#!/usr/bin/env bash
# VPQ and validation unit testbench

set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit_vpq}
coverage=${COVERAGE_DIR:-}
cd "$root"
mkdir -p "$build"

# Name the coverage file before anything can fail
instrument=()
run_args=()
if [ -n "$coverage" ]; then
  mkdir -p "$coverage"
  rm -f "$coverage"/*.dat
  echo "tb_hlv_vpq.dat" >"$coverage/expected.list"
  instrument=(--coverage-line)
  run_args=(+verilator+coverage+file+"$coverage/tb_hlv_vpq.dat")
fi

# Keep every generated file a compile unit of its own under a compiler cache
grouping=()
if [ -n "${OBJCACHE:-}" ]; then
  grouping=(--output-groups 0)
fi

echo "building tb_hlv_vpq${coverage:+ with coverage}"
verilator --binary --timing --assert --x-assign unique --x-initial unique -j 2 -CFLAGS -O0 "${grouping[@]}" -Irtl "${instrument[@]}" \
  rtl/hlv_pkg.sv rtl/hlv_vpq.sv rtl/hlv_validate.sv dv/unit/vpq/tb_hlv_vpq.sv \
  --top-module tb_hlv_vpq --Mdir "$build/obj" >"$build/build.log" 2>&1 ||
  { tail -20 "$build/build.log"; echo "build failed"; echo "0 passed, 1 failed"; exit 1; }

# Stop here when only the build is wanted
if [ -n "${BUILD_ONLY:-}" ]; then
  echo "built, no test run"
  exit 0
fi

# Start every flop without a reset from random bits of a fixed seed
run_args=(+verilator+seed+1 +verilator+rand+reset+2 "${run_args[@]}")
echo "running Vtb_hlv_vpq ${run_args[*]}"
"$build/obj/Vtb_hlv_vpq" "${run_args[@]}"
