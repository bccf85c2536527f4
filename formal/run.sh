#!/usr/bin/env bash
# Formal proofs

set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
build=${BUILD_DIR:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$build"
cd "$here"

# Proofs: sby file, task, kind, what is proved
proofs=(
  "vpq pdr induction VPQ entries retire exactly once, a flush frees its own thread only"
  "vpq cover cover VPQ commit after writeback, squash beside the other thread"
  "flush thread0 induction a flush of thread 1 leaves thread 0 unchanged"
  "flush thread1 induction a flush of thread 0 leaves thread 1 unchanged"
  "flush cover cover the copies differ in the other thread"
  "isolation induction induction predictions come from a line of the own context"
  "isolation cover cover a predicted response on every port"
  "lines induction induction a thread holds at most one line per domain and tag in a set"
  "lines cover cover one key in both threads, a full set, a line found in flight"
  "arbiter pdr induction an urgent update is refused at most once in a row"
  "arbiter cover cover an urgent update refused, then granted"
  "ctx pdr induction the partition clear and the sweep follow the modelled sequence"
  "ctx cover cover a partition clear and a return to shared mode"
  "train lane induction an issued update is written or dropped within 3 cycles"
  "train order induction a queued update keeps its place and contents"
  "train bound_pdr induction a committed update is finished within the queue bound"
  "train bound_bmc bounded a committed update is finished within the queue bound"
  "train cover_lane cover an update is written"
  "train cover_bound cover an update issues behind two urgent updates"
)

passed=0
failed=0
start=$SECONDS

for proof in "${proofs[@]}"; do
  read -r file task kind what <<<"$proof"
  name="${file}_${task}"
  echo "running $name: $what"
  began=$SECONDS
  timeout "$limit" sby -f -d "$build/$name" "$file.sby" "$task" >"$build/$name.log" 2>&1
  status=$(awk '{print $1}' "$build/$name/status" 2>/dev/null)
  depth=$(sed -n 's/^ *depth *//p' "$build/$name/config.sby" 2>/dev/null | head -1)
  engine=$(sed -n '/^\[engines\]/{n;p;}' "$build/$name/config.sby" 2>/dev/null)
  elapsed=$((SECONDS - began))

  case "$status:$kind" in
    PASS:induction) result="PASS"; detail="proved by induction ($engine)" ;;
    PASS:bounded) result="PASS"; detail="bounded, depth $depth, no counterexample" ;;
    PASS:cover) result="PASS"; detail="every cover statement reached within depth $depth" ;;
    FAIL:*)
      result="FAIL"
      detail=$(grep -m1 -o 'failed assertion .*' "$build/$name.log" || echo "see $build/$name.log")
      ;;
    *) result="UNKNOWN"; detail="undecided (status '${status:-none}'), see $build/$name.log" ;;
  esac

  printf '%-8s %-24s %s (%ss)\n' "$result" "$name" "$detail" "$elapsed"
  if [ "$result" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "total time $((SECONDS - start))s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
