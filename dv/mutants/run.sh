#!/usr/bin/env bash
# Run every mutant of the table against its test
#
# A mutant counts as killed only when its copy builds and its test fails.
# MUTANT_TESTS limits the run to rows whose test is in that list, and
# MUTANT_TABLE names another table of the same format.

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${BUILD_DIR:-$root/build/mutants}
jobs=${MUTANT_JOBS:-6}
selected=${MUTANT_TESTS:-unit_vpq unit_train top replay}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Share the compiled testbench between the copies through ccache. The copies
# differ in one RTL line and are built from their own root with relative
# paths, so most generated C++ files are the same in every copy.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$build/ccache
  export CCACHE_BASEDIR=$build
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  ccache --zero-stats >/dev/null
  echo "compiler cache in $CCACHE_DIR"
else
  echo "ccache not on PATH, every copy builds its testbench from scratch"
fi

# Copy the repository without its build folders
copy_tree() {
  rm -rf "$2"
  mkdir -p "$2"
  tar -C "$1" --exclude=./build --exclude=./.git -cf - . | tar -C "$2" -xf -
}

# Take every copy from one snapshot of the tree, so that all mutants and the
# cache see the same sources even while the tree is being edited
source_tree=$build/source
copy_tree "$root" "$source_tree"

# Name the suite script and the testbench binary of a test kind
suite_script() {
  case $1 in
    unit_vpq) echo dv/unit/vpq/run.sh ;;
    unit_train) echo dv/unit/train/run.sh ;;
    top) echo dv/run_tests.sh ;;
    replay) echo dv/replay/run.sh ;;
  esac
}
suite_binary() {
  case $1 in
    unit_vpq) echo build/obj/Vtb_hlv_vpq ;;
    unit_train) echo build/Vhlv_train_tb ;;
    top) echo build/obj/tb_top ;;
    replay) echo build/obj/tb_replay_top ;;
  esac
}

# Build one unmodified copy of a testbench to fill the cache, then mark the
# kind as primed, whether the build passed or not
prime() {
  local kind=$1 work=$build/prime-$1 began=$SECONDS
  copy_tree "$source_tree" "$work"
  echo "priming the cache with an unmodified $kind testbench"
  BUILD_DIR=$work/build BUILD_ONLY=1 timeout 1800 "$work/$(suite_script "$kind")" >"$build/prime-$kind.log" 2>&1
  if [ -x "$work/$(suite_binary "$kind")" ]; then
    echo "primed $kind in $((SECONDS - began)) s"
  else
    echo "priming $kind failed, see $build/prime-$kind.log"
  fi
  rm -rf "$work"
  touch "$build/primed.$kind"
}

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local work=$build/$id log=$build/$id.log kind=${4%%:*}

  # Wait for the cache of this testbench
  while [ -n "${OBJCACHE:-}" ] && [ ! -e "$build/primed.$kind" ]; do
    sleep 5
  done

  local began=$SECONDS
  copy_tree "$source_tree" "$work"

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

  local command=("$work/$(suite_script "$kind")")
  case $test in
    top:*) command+=("${test#top:}") ;;
    replay:*) command+=("${test#replay:}") ;;
  esac
  # Run a mutant's tests one at a time, because the mutants already run side by
  # side, and stop at the first failure, which decides the row
  BUILD_DIR=$work/build TEST_JOBS=1 STOP_AT_FAILURE=1 timeout 1800 "${command[@]}" >"$log" 2>&1
  local status=$?
  # A copy whose testbench binary is missing was never tested, even when the
  # build was cut off before it could say so
  local verdict
  if grep -q "build failed" "$log" || [ ! -x "$work/$(suite_binary "$kind")" ]; then
    verdict=NO-BUILD
  elif grep -q "^0 passed, 0 failed" "$log"; then
    verdict=NO-TEST
  elif [ $status -eq 124 ]; then
    verdict=TIMEOUT
  elif [ $status -ne 0 ]; then
    verdict=KILLED
  elif grep -q "^$id	" "$root/dv/mutants/waivers.tsv"; then
    verdict=WAIVED
  else
    verdict=SURVIVED
  fi
  echo "$id $verdict $file:$line in $((SECONDS - began)) s"
  rm -rf "$work"
}
export -f copy_tree suite_script suite_binary run_one
export root build source_tree

# Queue the mutants of the small unit testbenches first, because their cache
# is ready first, then the top-level and engine ones. Within a kind the waived
# rows go first, because they run every test of their row.
rows=$(mktemp)
for pass in unit_vpq unit_train top replay; do
  for waived in yes no; do
    grep '^M' "$table" | while IFS=$'\t' read -r id kind file line test old new; do
      [ "${test%%:*}" = "$pass" ] || continue
      if grep -q "^$id	" "$root/dv/mutants/waivers.tsv"; then
        [ "$waived" = yes ] || continue
      else
        [ "$waived" = no ] || continue
      fi
      for wanted in $selected; do
        if [ "$pass" = "$wanted" ]; then
          printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
        fi
      done
    done
  done
done >"$rows"

# Prime the cache of every kind in the run, side by side with the mutants
rm -f "$build"/primed.*
primes=()
if [ -n "${OBJCACHE:-}" ]; then
  for kind in unit_vpq unit_train top replay; do
    if tr '\0' '\n' <"$rows" | grep -qx "$kind\(:.*\)\?"; then
      prime "$kind" &
      primes+=($!)
    fi
  done
fi

echo "running $(($(tr -cd '\0' <"$rows" | wc -c) / 6)) mutants, $jobs at a time"
listing=$(mktemp)
xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ <"$rows" | tee "$listing"
wait "${primes[@]}"
results=$(cat "$listing")
rm -f "$rows" "$listing"
rm -rf "$source_tree"

if [ -n "${OBJCACHE:-}" ]; then
  echo "compiler cache: $(ccache --show-stats | grep -m 1 -E '^ *Hits:' | sed 's/^ *//')"
fi

killed=$(grep -cE ' (KILLED|WAIVED) ' <<<"$results")
other=$(grep -vcE ' (KILLED|WAIVED) ' <<<"$results")
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
