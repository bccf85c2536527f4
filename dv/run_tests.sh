#!/usr/bin/env bash
# Top-level regression: build once, run every listed test and seed
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/dv}
filter=${1:-}
list=$root/dv/tests/tests.list
known=$root/dv/tests/known_issues.list

# Build
echo "building testbench in $build"
mkdir -p "$build"
sources=$(sed "s|^|$root/|" "$root/rtl/hlv.f")
if ! verilator --binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique -j 2 \
    -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_top -Mdir "$build/obj" -o tb_top \
    -I"$root/rtl" -I"$root/dv/tb" -I"$root/dv/tests" \
    -CFLAGS "-I$root/sw -O1" \
    $sources "$root/dv/tb/hlv_tb_pkg.sv" "$root/dv/tb/tb_top.sv" "$root/dv/tb/hlv_regs_dpi.c" \
    > "$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run
passed=0
failed=0
waived=0
while read -r test seed cycles; do
  case "$test" in ''|'#'*) continue ;; esac
  if [ -n "$filter" ] && ! [[ "$test" =~ $filter ]]; then continue; fi
  log=$build/$test.$seed.log
  "$build/obj/tb_top" +test="$test" +seed="$seed" ${cycles:++cycles=$cycles} +verilator+seed+"$seed" \
    > "$log" 2>&1
  if grep -q "^RESULT PASS $test $seed\$" "$log"; then
    passed=$((passed + 1))
    echo "PASS $test $seed"
  elif grep -qE "^$test[[:space:]]+$seed[[:space:]]" "$known" 2>/dev/null; then
    waived=$((waived + 1))
    echo "FAIL $test $seed (known issue, $log)"
    grep -m 3 "ERROR" "$log"
  else
    failed=$((failed + 1))
    echo "FAIL $test $seed ($log)"
    grep -m 3 -E "ERROR|RESULT|%Error" "$log"
  fi
done < <(cat "$list" "$root/dv/tests/tests_extra.list")

[ "$waived" -gt 0 ] && echo "$waived known issues failed, not counted"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
