#!/usr/bin/env bash
# Run every mutant of the table against its test
#
# A mutant counts as killed only when its copy builds and its test fails.
# MUTANT_TESTS limits the run to rows whose test is in that list.

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD_DIR:-$root/build/mutants}
jobs=${MUTANT_JOBS:-6}
selected=${MUTANT_TESTS:-unit_vpq unit_train top replay}
mkdir -p "$build"

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local work=$build/$id log=$build/$id.log
  rm -rf "$work"
  mkdir -p "$work"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xf -

  # Find the drawn line, which may have moved since the draw
  if [ "$(sed -n "${line}p" "$work/$file")" != "$old" ]; then
    matches=$(grep -nxF -- "$old" "$work/$file" | cut -d: -f1)
    if [ "$(wc -w <<<"$matches")" -ne 1 ]; then
      echo "$id LINE-GONE $file:$line"
      return
    fi
    line=$matches
  fi

  # Apply the fault to the copy only
  OLD="$old" NEW="$new" LINE="$line" python3 - "$work/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
lines[int(os.environ['LINE']) - 1] = os.environ['NEW']
open(path, 'w').write('\n'.join(lines))
PY

  case $test in
    unit_vpq) command=("$work/dv/unit/vpq/run.sh") ;;
    unit_train) command=("$work/dv/unit/train/run.sh") ;;
    top:*) command=("$work/dv/run_tests.sh" "${test#top:}") ;;
    replay:*) command=("$work/dv/replay/run.sh" "${test#replay:}") ;;
  esac
  # Run a mutant's tests one at a time, because the mutants already run side by
  # side, and stop at the first failure, which decides the row
  BUILD_DIR=$work/build TEST_JOBS=1 STOP_AT_FAILURE=1 timeout 1800 "${command[@]}" >"$log" 2>&1
  local status=$?
  if grep -q "build failed" "$log"; then
    echo "$id NO-BUILD $file:$line"
  elif grep -q "^0 passed, 0 failed" "$log"; then
    echo "$id NO-TEST $file:$line"
  elif [ $status -eq 124 ]; then
    echo "$id TIMEOUT $file:$line"
  elif [ $status -ne 0 ]; then
    echo "$id KILLED $file:$line"
  elif grep -q "^$id	" "$root/dv/mutants/waivers.tsv"; then
    echo "$id WAIVED $file:$line"
  else
    echo "$id SURVIVED $file:$line"
  fi
  rm -rf "$work"
}
export -f run_one
export root build

# Queue the top-level mutants ahead of the unit ones, because their builds
# take longest and would otherwise finish last
rows=$(mktemp)
for pass in top unit; do
  grep '^M' "$table" | while IFS=$'\t' read -r id kind file line test old new; do
    [ "$pass" = top ] && [ "${test%%:*}" != top ] && [ "${test%%:*}" != replay ] && continue
    [ "$pass" = unit ] && { [ "${test%%:*}" = top ] || [ "${test%%:*}" = replay ]; } && continue
    for wanted in $selected; do
      if [ "${test%%:*}" = "$wanted" ]; then
        printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
      fi
    done
  done
done >"$rows"

echo "running $(($(tr -cd '\0' <"$rows" | wc -c) / 6)) mutants, $jobs at a time"
listing=$(mktemp)
xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ <"$rows" | tee "$listing"
results=$(cat "$listing")
rm -f "$rows" "$listing"

killed=$(grep -cE ' (KILLED|WAIVED) ' <<<"$results")
other=$(grep -vcE ' (KILLED|WAIVED) ' <<<"$results")
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
