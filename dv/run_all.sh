#!/usr/bin/env bash
# Run every test suite

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
coverage=${COVERAGE_DIR:-}
cd "$root"
mkdir -p "$build"

suites=(dv/unit/vpq/run.sh dv/unit/train/run.sh dv/run_tests.sh dv/trace/run.sh dv/replay/run.sh)

# Suites built with coverage; the trace runs only measure the targets
covered=(vpq train top replay)
total_passed=0
total_failed=0
status=0

suite_name() {
  if [ "$1" = dv/run_tests.sh ]; then
    echo top
  elif [ "$1" = dv/trace/run.sh ]; then
    echo trace
  else
    basename "$(dirname "$1")"
  fi
}

# List the suites whose coverage data is expected
if [ -n "$coverage" ]; then
  rm -rf "$coverage"
  mkdir -p "$coverage"
  printf '%s\n' "${covered[@]}" >"$coverage/suites.list"
fi

# Start every suite at once, each with its own log
pids=()
for suite in "${suites[@]}"; do
  name=$(suite_name "$suite")
  if [ -x "$suite" ]; then
    echo "starting suite $name"
    BUILD_DIR="$build/$name" COVERAGE_DIR=${coverage:+$coverage/$name} "$suite" \
      >"$build/$name.log" 2>&1 &
    pids+=($!)
  else
    pids+=(none)
  fi
done

# Report the suites in list order as they finish
for index in "${!suites[@]}"; do
  suite=${suites[$index]}
  pid=${pids[$index]}
  name=$(suite_name "$suite")
  echo "=== suite $name"
  if [ "$pid" = none ]; then
    echo "suite $name: $suite missing"
    total_failed=$((total_failed + 1))
    status=1
    continue
  fi
  wait "$pid"
  suite_status=$?
  cat "$build/$name.log"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/$name.log" | tail -1)
  if [ -z "$summary" ]; then
    echo "suite $name: no summary line (exit $suite_status)"
    total_failed=$((total_failed + 1))
    status=1
    continue
  fi
  passed=${summary%% passed*}
  failed=${summary#*, }
  failed=${failed%% failed*}
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  [ "$suite_status" -ne 0 ] && status=1
done

echo "$total_passed passed, $total_failed failed"
exit $status
