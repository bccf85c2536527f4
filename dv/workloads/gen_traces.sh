#!/usr/bin/env bash
# Workload build and load-trace generation
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/workloads}
cases=$root/dv/tests/cases
flags=(-march=rv64imc -mabi=lp64 -O2 -nostdlib -nostartfiles -ffreestanding -fno-builtin -static)
mkdir -p "$build"

for source in "$cases"/*.c "$cases"/stream.S; do
  name=$(basename "${source%.*}")
  echo "building $name"
  riscv64-unknown-elf-gcc "${flags[@]}" -o "$build/$name.elf" "$cases/start.S" "$source"

  echo "tracing $name"
  python3 "$root/dv/workloads/commit_loads.py" "$build/$name.elf" "$cases/$name.trace" \
    --source "dv/tests/cases/$(basename "$source")"
done
