#!/usr/bin/env bash
# Selective-replay benefit on the RISC-V programs
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/benefit}
latencies=${LATENCIES:-8 32 96}
profiles=${PROFILES:-five four}
cases=$root/dv/tests/cases
flags=(-march=rv64imc -mabi=lp64 -O2 -nostdlib -nostartfiles -ffreestanding -fno-builtin -static)
cd "$root" || exit 1

# Check the tools before anything runs
missing=0
for tool in riscv64-unknown-elf-gcc riscv64-unknown-elf-objdump qemu-riscv64 verilator python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "benefit: $tool not found (apt packages gcc-riscv64-unknown-elf, qemu-user, python3)"
    missing=1
  fi
done
[[ $missing -eq 0 ]] || { echo "benefit: FAILED, tools missing"; exit 1; }
mkdir -p "$build/elf" "$build/trace" "$build/log"

# Build and trace every program
names=()
for source in "$cases"/*.c "$cases"/stream.S; do
  name=$(basename "${source%.*}")
  names+=("$name")
  echo "building $name"
  riscv64-unknown-elf-gcc "${flags[@]}" -o "$build/elf/$name.elf" "$cases/start.S" "$source" ||
    { echo "benefit: FAILED to build $name"; exit 1; }
  echo "tracing $name"
  python3 dv/workloads/dependence_trace.py "$build/elf/$name.elf" "$build/trace/$name.trace" ||
    { echo "benefit: FAILED to trace $name"; exit 1; }
done

# Build the bench around the predictor's reference model
echo "building tb_benefit in $build"
if ! verilator --binary -j 2 -Wno-fatal -Wno-lint -Wno-style --top-module tb_benefit \
  -Mdir "$build/obj" -Irtl -Idv/tb -CFLAGS "-I$root/sw" \
  rtl/hlv_pkg.sv dv/tb/hlv_tb_pkg.sv dv/workloads/tb_benefit.sv dv/tb/hlv_regs_dpi.c \
  >"$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  echo "benefit: FAILED to build the bench"
  exit 1
fi

# Run one program at one latency and profile
run_one() {
  local name=$1 latency=$2 profile=$3
  local log=$build/log/$name.$latency.$profile.log
  "$build/obj/Vtb_benefit" +trace="$build/trace/$name.trace" +latency="$latency" \
    +profile="$profile" +label="$name" >"$log" 2>&1
  if [[ $? -ne 0 ]] || ! grep -q '^BENEFIT ' "$log"; then
    echo "benefit: $name at latency $latency, profile $profile FAILED, see $log"
    return 1
  fi
  echo "ran $name at latency $latency, profile $profile"
}
export -f run_one
export build

# Two runs at a time
for profile in $profiles; do
  for latency in $latencies; do
    for name in "${names[@]}"; do
      echo "$name $latency $profile"
    done
  done
done | xargs -P 2 -L 1 bash -c 'run_one "$@"' _
status=$?

# Print one table per profile and latency
results=$build/results.txt
: >"$results"
for profile in $profiles; do
  for latency in $latencies; do
    for name in "${names[@]}"; do
      grep -h '^BENEFIT ' "$build/log/$name.$latency.$profile.log" 2>/dev/null >>"$results"
    done
  done
done
awk -f dv/workloads/benefit_table.awk "$results"
expected=$(($(wc -w <<<"$profiles") * $(wc -w <<<"$latencies") * ${#names[@]}))
found=$(wc -l <"$results")
if [[ $status -ne 0 || $found -ne $expected ]]; then
  echo "benefit: FAILED, $found of $expected runs measured"
  exit 1
fi
echo "benefit: $found runs measured"
