#!/usr/bin/env bash
# Selective-replay engine regression: build once, run every listed test and seed
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/replay}
coverage=${COVERAGE_DIR:-}
jobs=${TEST_JOBS:-4}
filter=${1:-}
known=$root/dv/replay/known_issues.list
cd "$root"
mkdir -p "$build"

# Select the tests
selected=$build/selected.list
for list in dv/replay/tests.list dv/replay/tests_directed.list; do
  if [ ! -f "$list" ]; then
    echo "missing test list $list"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
# Directed tests come first: they take seconds, so a failing copy of the RTL stops early
cat dv/replay/tests_directed.list dv/replay/tests.list | while read -r test seed cycles; do
  case "$test" in '' | '#'*) continue ;; esac
  if [ -n "$filter" ] && ! [[ "$test" =~ $filter ]]; then continue; fi
  echo "$test $seed${cycles:+ $cycles}"
done >"$selected"
rm -f "$build"/*.result

# Name the coverage file of every test that must pass, before anything can fail
instrument=()
if [ -n "$coverage" ]; then
  mkdir -p "$coverage"
  rm -f "$coverage"/*.dat
  while read -r test seed _; do
    grep -sqE "^$test[[:space:]]+$seed([[:space:]]|\$)" "$known" || echo "$test.$seed.dat"
  done <"$selected" >"$coverage/expected.list"
  instrument=(--coverage-line --coverage-user -f dv/cover/cover_replay.f)
fi

# Keep every generated file a compile unit of its own under a compiler cache
# (OBJCACHE=ccache), so that a copy that differs in one module recompiles only
# the files that changed
grouping=()
[ -n "${OBJCACHE:-}" ] && grouping=(--output-groups 0)

# Build at -O0, because compiling the tests takes far longer than running them
echo "building replay testbench in $build${coverage:+ with coverage}"
if ! verilator --binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique -j 2 \
    -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_replay_top -Mdir "$build/obj" -o tb_replay_top \
    -Irtl -Idv/replay -Idv/replay/tests \
    -CFLAGS "-O0" "${grouping[@]}" \
    -f rtl/hlv_replay.f "${instrument[@]}" dv/replay/hlv_replay_tb_pkg.sv dv/replay/hlv_replay_props.sv dv/replay/tb_replay_top.sv \
    >"$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Stop here when only the build is wanted
if [ -n "${BUILD_ONLY:-}" ]; then
  echo "built, no test run"
  exit 0
fi

# Run one test and leave its verdict in test.seed.result. A test passes only with its
# RESULT PASS line and no %Error line, which is how a failed RTL assertion shows.
# Every flop without a reset starts from random bits drawn from the test's seed,
# and the log opens with the command.
run_one() {
  local test=$1 seed=$2 cycles=${3:-}
  local log=$build/$test.$seed.log result=$build/$test.$seed.result
  local args=(+test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2)
  [ -n "$cycles" ] && args+=(+cycles="$cycles")
  [ -n "$coverage" ] && args+=(+verilator+coverage+file+"$coverage/$test.$seed.dat")
  echo "command: tb_replay_top ${args[*]}" >"$log"
  "$build/obj/tb_replay_top" "${args[@]}" >>"$log" 2>&1
  if grep -q "^RESULT PASS $test $seed\$" "$log" && ! grep -q "%Error" "$log"; then
    echo "PASS $test $seed" >"$result"
  elif grep -sqE "^$test[[:space:]]+$seed([[:space:]]|\$)" "$known"; then
    { echo "FAIL $test $seed (known issue, $log)"; grep -m 3 -E "ERROR|%Error" "$log"; } >"$result"
  else
    { echo "FAIL $test $seed ($log)"; grep -m 3 -E "ERROR|RESULT|%Error" "$log"; } >"$result"
    cat "$result"
    [ -n "${STOP_AT_FAILURE:-}" ] && exit 255
    return 0
  fi
  cat "$result"
}
export -f run_one
export build coverage known

# Run the tests side by side
echo "running $(wc -l <"$selected") tests, $jobs at a time"
xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$selected"

# Count the verdicts; a test without one failed
passed=0
failed=0
waived=0
while read -r test seed _; do
  verdict=$(head -n 1 "$build/$test.$seed.result" 2>/dev/null)
  case "$verdict" in
    PASS*) passed=$((passed + 1)) ;;
    *"(known issue"*) waived=$((waived + 1)) ;;
    *)
      [ -z "$verdict" ] && echo "FAIL $test $seed (not run)"
      failed=$((failed + 1))
      ;;
  esac
done <"$selected"

[ "$waived" -gt 0 ] && echo "$waived known issues failed, not counted"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
