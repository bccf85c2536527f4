#!/usr/bin/env bash
# RTL line and branch coverage and the test plan's cover points
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
data=${COVERAGE_DIR:-$root/build/test/coverage}
build=${BUILD_DIR:-$root/build/coverage}
# Line and branch target of the requirements
target=90
cd "$root"
rm -rf "$build"
mkdir -p "$build"

fail() {
  echo "coverage: $1"
  echo "coverage: failed"
  exit 1
}

# Collect the data file of every test that the suites expect
[ -s "$data/suites.list" ] || fail "no $data/suites.list, run make test first"
files=()
missing=0
for suite in $(cat "$data/suites.list"); do
  [ -s "$data/$suite/expected.list" ] || { echo "coverage: suite $suite expects no data"; missing=$((missing + 1)); }
  for name in $(cat "$data/$suite/expected.list" 2>/dev/null); do
    if [ -s "$data/$suite/$name" ]; then
      files+=("$data/$suite/$name")
    else
      echo "coverage: no data from $suite/$name"
      missing=$((missing + 1))
    fi
  done
done
[ "$missing" -eq 0 ] || fail "$missing data files missing"

# Merge data files into one point per source line or branch. The instance and
# module page are dropped from every line and branch point, so that a source
# point counts once and is covered when any instance covers it in any test.
merge_source() {
  local name=$1
  shift
  verilator_coverage --write "$build/$name.dat" "$@" || fail "verilator_coverage could not merge"
  sed -E $'/\x01t\x02(line|branch)\x01/ s/\x01(h|page)\x02[^\x01\']*//g' "$build/$name.dat" \
    >"$build/${name}_points.dat"
  verilator_coverage --write "$build/${name}_source.dat" "$build/${name}_points.dat" ||
    fail "verilator_coverage could not merge"
}

# Measure the files of one pattern under the exclusions of lcovrc. A line is
# covered when any point on it is, and the branches are Verilator's branch
# points. Leaves prefix_line.info and prefix_branch.info.
measure() {
  local source=$1 prefix=$2 pattern=$3 kind
  verilator_coverage --write-info "$build/${prefix}_all_line.info" "$source" &&
    verilator_coverage --filter-type branch --write-info "$build/${prefix}_all_branch.info" "$source" ||
    fail "no lcov file"
  for kind in line branch; do
    lcov --config-file dv/coverage/lcovrc --include "$pattern" -a "$build/${prefix}_all_$kind.info" \
      -o "$build/${prefix}_$kind.info" >"$build/${prefix}_$kind.log" 2>&1 ||
      { cat "$build/${prefix}_$kind.log"; fail "lcov could not read the $pattern $kind data"; }
  done
}

# Read a figure back from a summary
figure() {
  grep -oE "$1\.+: [0-9.]+% \([0-9]+ of [0-9]+ $1\)" "$2" | sed 's/.*: //' | grep .
}

# Whole design, over every suite
echo "coverage: merging ${#files[@]} data files"
merge_source merged "${files[@]}"
measure "$build/merged_source.dat" rtl 'rtl/*'
echo "coverage: RTL lines, from every point, exclusions in dv/coverage/lcovrc"
lcov --config-file dv/coverage/lcovrc --rc branch_coverage=0 --summary "$build/rtl_line.info" \
  --fail-under-lines "$target" 2>&1 | tee "$build/rtl_line.summary"
line_status=${PIPESTATUS[0]}
echo "coverage: RTL branches, from the branch points, exclusions in dv/coverage/lcovrc"
lcov --config-file dv/coverage/lcovrc --summary "$build/rtl_branch.info" \
  --fail-under-branches "$target" 2>&1 | tee "$build/rtl_branch.summary"
branch_status=${PIPESTATUS[0]}

# The selective-replay engine alone, over the data of its own suite only
grep -qx replay "$data/suites.list" || fail "no replay suite in $data/suites.list for the engine figures"
engine_files=()
for name in $(cat "$data/replay/expected.list"); do
  engine_files+=("$data/replay/$name")
done
echo "coverage: merging ${#engine_files[@]} data files of the replay suite"
merge_source engine "${engine_files[@]}"
measure "$build/engine_source.dat" engine 'rtl/hlv_replay_*'
echo "coverage: engine lines, rtl/hlv_replay_*, replay suite only"
lcov --config-file dv/coverage/lcovrc --rc branch_coverage=0 --summary "$build/engine_line.info" \
  --fail-under-lines "$target" 2>&1 | tee "$build/engine_line.summary"
engine_line_status=${PIPESTATUS[0]}
echo "coverage: engine branches, rtl/hlv_replay_*, replay suite only"
lcov --config-file dv/coverage/lcovrc --summary "$build/engine_branch.info" \
  --fail-under-branches "$target" 2>&1 | tee "$build/engine_branch.summary"
engine_branch_status=${PIPESTATUS[0]}

# List every cover point with its hits over all tests and instances. A cover
# property is named by its file, line and label, a covergroup bin by its path.
tr '\001\002' ' =' <"$build/merged.dat" | sed -nE "s/^C '(.*)' ([0-9]+)\$/\2 \1/p" |
  awk '{
    delete field
    for (i = 2; i <= NF; i++) { split($i, pair, "="); field[pair[1]] = pair[2] }
    if (field["t"] == "user") name = field["f"] ":" field["l"] " " field["o"]
    else if (field["t"] == "covergroup") name = field["f"] " " field["h"]
    else next
    hits[name] += $1
  }
  END { for (name in hits) print (hits[name] > 0 ? "hit   " : "MISSED"), name }' |
  sort -k2 >"$build/cover_points.txt"
points=$(grep -c . "$build/cover_points.txt")
missed=$(grep -c "^MISSED" "$build/cover_points.txt")
if [ "$missed" -gt 0 ]; then
  echo "coverage: cover points not hit by any test:"
  grep "^MISSED" "$build/cover_points.txt" | sed 's/^MISSED/ /'
fi

# Read the figures back; a summary without them fails
lines=$(figure lines "$build/rtl_line.summary") &&
  branches=$(figure branches "$build/rtl_branch.summary") ||
  fail "no line or branch figure in the lcov summary"
engine_lines=$(figure lines "$build/engine_line.summary") &&
  engine_branches=$(figure branches "$build/engine_branch.summary") ||
  fail "no line or branch figure in the engine's lcov summary"
engine_points=$(grep -c "hlv_cover_replay_" "$build/cover_points.txt")
engine_missed=$(grep "^MISSED" "$build/cover_points.txt" | grep -c "hlv_cover_replay_")
[ "$points" -gt 0 ] || fail "no cover points in the data"
[ "$engine_points" -gt 0 ] || fail "no engine cover points in the data"
echo "coverage: RTL $lines, $branches, target $target%"
echo "coverage: engine $engine_lines, $engine_branches, target $target%"
echo "coverage: $((points - missed)) of $points cover points hit, list in $build/cover_points.txt"
echo "coverage: $((engine_points - engine_missed)) of $engine_points engine cover points hit"
[ "$line_status" -eq 0 ] && [ "$branch_status" -eq 0 ] || fail "RTL coverage below $target%"
[ "$engine_line_status" -eq 0 ] && [ "$engine_branch_status" -eq 0 ] ||
  fail "engine coverage below $target%"
[ "$missed" -eq 0 ] || fail "$missed cover points not hit"
echo "coverage: passed"
