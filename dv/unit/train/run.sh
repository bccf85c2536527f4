#!/usr/bin/env bash
# Training unit testbench
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
cd "$root"
build="${BUILD_DIR:-$root/build/unit_train}"
mkdir -p "$build"

# Build
echo "train unit: building in $build"
verilator --binary --timing --assert --x-assign unique --x-initial unique -j 2 \
  -Mdir "$build" --top-module hlv_train_tb -o Vhlv_train_tb \
  -Irtl -Idv/unit/train -f rtl/hlv.f \
  dv/unit/train/hlv_train_ref_pkg.sv dv/unit/train/hlv_train_tb.sv ||
  { echo "build failed"; exit 1; }

# Run
echo "train unit: running"
set +e
"$build/Vhlv_train_tb" +verilator+seed+1 +verilator+rand+reset+2 "$@" | tee "$build/run.log"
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
