#!/usr/bin/env bash
# Trace-driven measurement of the throughput, drop and isolation targets
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
build=${BUILD_DIR:-$root/build/trace}
# Seed of the random start of every flop and memory without a reset
init_seed=1
cases=dv/tests/cases
known=dv/trace/known_issues.list
traces=(interp list_walk stencil strings table_lookup stream)
passed=0
failed=0
paced_passed=0
paced_failed=0
waived=0

# Build the testbench
echo "building tb_trace in $build"
mkdir -p "$build"
if ! verilator --binary --timing --assert --x-assign unique --x-initial unique -j 2 -Wno-fatal --timescale 1ns/1ps -Irtl \
  --top-module tb_trace -Mdir "$build/obj" -f rtl/hlv.f \
  -CFLAGS "-I$root/sw" dv/trace/tb_trace_regs_pkg.sv dv/trace/tb_trace.sv dv/trace/tb_trace_regs.c \
  >"$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  echo "FIGURE build unmeasured ==0 MISS"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "every run starts its unreset state from seed $init_seed (+verilator+seed+$init_seed +verilator+rand+reset+2)"

# Run one configuration and count its figures
run() {
  local name=$1
  shift
  local log=$build/$name.log
  local args=(+label="$name" "$@" +verilator+seed+$init_seed +verilator+rand+reset+2)
  echo "running $name"
  echo "command: Vtb_trace ${args[*]}" >"$log"
  "$build/obj/Vtb_trace" "${args[@]}" >>"$log" 2>&1
  local status=$?
  grep -v -E '^  [A-Z_]+ +[0-9]+ +[0-9]+$|^FIGURE |^command: ' "$log" | sed 's/^/  /'
  local figures
  figures=$(grep '^FIGURE ' "$log")
  if [[ $status -ne 0 || -z $figures ]]; then
    echo "FIGURE $name unmeasured - MISS"
    failed=$((failed + 1))
    return
  fi
  local figure
  while read -r figure; do
    local fields
    read -r -a fields <<<"$figure"
    local listed=0
    grep -sqE "^${fields[1]//./\\.}([[:space:]]|\$)" "$known" && listed=1
    if [[ ${fields[-1]} == PASS ]]; then
      passed=$((passed + 1))
      [[ $listed -eq 1 ]] && figure="$figure (listed as a known issue)"
    elif [[ $listed -eq 1 && ${fields[2]} != unmeasured ]]; then
      # Report a measured miss of the list but leave it out of the counts
      waived=$((waived + 1))
      figure="$figure (known issue)"
    else
      failed=$((failed + 1))
    fi
    echo "$figure"
  done <<<"$figures"
}

# Run one paced configuration, counted apart from the saturated runs
run_paced() {
  local before_passed=$passed
  local before_failed=$failed
  run "$@"
  paced_passed=$((paced_passed + passed - before_passed))
  paced_failed=$((paced_failed + failed - before_failed))
}

# Throughput with both threads on repeating traces
for mode in partitioned shared; do
  run "throughput.$mode" +run=throughput +mode=$mode \
    +trace0=$cases/interp.trace +trace1=$cases/table_lookup.trace
done

# Training drops, thread 1 on the next trace in the list
for mode in partitioned shared; do
  for index in "${!traces[@]}"; do
    first=${traces[$index]}
    second=${traces[$(((index + 1) % ${#traces[@]}))]}
    run "drop.$first.$mode" +run=drop +mode=$mode \
      +trace0=$cases/$first.trace +trace1=$cases/$second.trace
  done
done

# Isolation of thread 0 from the stream on thread 1
for mode in partitioned shared; do
  for name in "${traces[@]}"; do
    [[ $name == stream ]] && continue
    run "isolation.$name.$mode" +run=isolation +mode=$mode \
      +trace0=$cases/$name.trace +trace1=$cases/stream.trace
  done
done

# Repeat the drop and isolation runs with loads committed at the rate of their instruction mix
for mode in partitioned shared; do
  for index in "${!traces[@]}"; do
    first=${traces[$index]}
    second=${traces[$(((index + 1) % ${#traces[@]}))]}
    run_paced "paced_drop.$first.$second.$mode" +run=drop +mode=$mode +pace=instructions \
      +trace0=$cases/$first.trace +trace1=$cases/$second.trace
  done
done
for mode in partitioned shared; do
  for name in "${traces[@]}"; do
    [[ $name == stream ]] && continue
    run_paced "paced_isolation.$name.$mode" +run=isolation +mode=$mode +pace=instructions \
      +trace0=$cases/$name.trace +trace1=$cases/stream.trace
  done
done

echo "saturated runs: $((passed - paced_passed)) passed, $((failed - paced_failed)) failed"
echo "paced runs: $paced_passed passed, $paced_failed failed"
[[ $waived -gt 0 ]] && echo "$waived known issues missed, not counted"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
