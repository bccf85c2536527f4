#!/usr/bin/env bash
# Training unit testbench
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "$root"
build="${BUILD_DIR:-$root/build/unit_train}"
coverage="${COVERAGE_DIR:-}"
mkdir -p "$build"

# Name the coverage file before anything can fail
instrument=()
cover_files=()
run_args=()
if [[ -n $coverage ]]; then
  mkdir -p "$coverage"
  rm -f "$coverage"/*.dat
  echo "hlv_train_tb.dat" >"$coverage/expected.list"
  # The coverage counters join the victim loop through hlv_alloc, which Verilator
  # then reports as circular logic although the uninstrumented build is clean
  instrument=(--coverage-line --coverage-user -Wno-UNOPTFLAT)
  cover_files=(-f dv/cover/cover.f)
  run_args=(+verilator+coverage+file+"$coverage/hlv_train_tb.dat")
fi

# Keep every generated file a compile unit of its own under a compiler cache
grouping=()
if [[ -n ${OBJCACHE:-} ]]; then
  grouping=(--output-groups 0)
fi

# Build at -O0, because the run is far shorter than the compile
echo "train unit: building in $build${coverage:+ with coverage}"
verilator --binary --timing --assert --x-assign unique --x-initial unique -j 2 -CFLAGS -O0 "${grouping[@]}" "${instrument[@]}" \
  -Mdir "$build" --top-module hlv_train_tb -o Vhlv_train_tb \
  -Irtl -Idv/unit/train -f rtl/hlv.f "${cover_files[@]}" \
  dv/unit/train/hlv_train_ref_pkg.sv dv/unit/train/hlv_train_tb.sv ||
  { echo "build failed"; exit 1; }

# Stop here when only the build is wanted
if [[ -n ${BUILD_ONLY:-} ]]; then
  echo "train unit: built, no test run"
  exit 0
fi

# Run with every flop without a reset started from random bits of a fixed seed
run_args=(+verilator+seed+1 +verilator+rand+reset+2 "${run_args[@]}" "$@")
echo "train unit: running Vhlv_train_tb ${run_args[*]}"
set +e
"$build/Vhlv_train_tb" "${run_args[@]}" | tee "$build/run.log"
status=${PIPESTATUS[0]}
set -e

# Check the summary line
summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -n 1 || true)"
if [[ $status -ne 0 ]]; then
  echo "train unit: simulator exited with status $status"
  exit 1
fi
if [[ ! $summary =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
  echo "train unit: no summary line"
  exit 1
fi
if [[ ${BASH_REMATCH[2]} -ne 0 || ${BASH_REMATCH[1]} -eq 0 ]]; then
  exit 1
fi
