#!/usr/bin/env bash
# Run every test suite

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
cd "$root"

suites=(dv/unit/vpq/run.sh dv/unit/train/run.sh dv/run_tests.sh)
total_passed=0
total_failed=0
status=0

for suite in "${suites[@]}"; do
  name=$(basename "$(dirname "$suite")")
  [ "$suite" = dv/run_tests.sh ] && name=top
  echo "=== suite $name"
  log=$(mktemp)
  if [ ! -x "$suite" ]; then
    echo "suite $name: $suite missing"
    total_failed=$((total_failed + 1))
    status=1
    continue
  fi
  BUILD_DIR="$build/$name" "$suite" 2>&1 | tee "$log"
  suite_status=${PIPESTATUS[0]}
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  rm -f "$log"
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
