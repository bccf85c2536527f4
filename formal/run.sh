#!/usr/bin/env bash
# Formal proofs

set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
build=${BUILD_DIR:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-1800}
jobs=${FORMAL_JOBS:-4}
mkdir -p "$build"
cd "$here"

# Proofs: sby file, task, kind, what is proved. The slowest come first so that
# they start at once.
proofs=(
  "isolation induction induction predictions come from a line of the own context"
  "replay_select bound induction a pending replay entry is shown within 12 cycles under C5 while no older one arrives"
  "replay rename bounded replay register vectors name live tokens, a stale report has a pending producer"
  "replay barrier bounded every pending entry is at or younger than a valid barrier, nothing pending commits"
  "vpq pdr induction VPQ entries retire exactly once, a flush frees its own thread only"
  "flush thread0 induction a flush of thread 1 leaves thread 0 unchanged"
  "flush thread1 induction a flush of thread 0 leaves thread 1 unchanged"
  "lines induction induction a thread holds at most one line per domain and tag in a set"
  "train order induction a queued update keeps its place and contents"
  "train bound_pdr induction a committed update is finished within the queue bound"
  "train bound_bmc bounded a committed update is finished within the queue bound"
  "train lane induction an issued update is written or dropped within 3 cycles"
  "arbiter pdr induction an urgent update is refused at most once in a row"
  "ctx pdr induction the partition clear and the sweep follow the modelled sequence"
  "replay_select order induction the oldest pending entry is shown in one of every two cycles"
  "replay tokens induction a replay token is freed exactly once and never granted while live"
  "replay withdraw induction a request of a squashed entry is withdrawn in the next cycle"
  "isolation cover cover a predicted response on every port"
  "lines cover cover one key in both threads, a full set, a line found in flight"
  "vpq cover cover VPQ commit after writeback, squash beside the other thread"
  "flush cover cover the copies differ in the other thread"
  "arbiter cover cover an urgent update refused, then granted"
  "ctx cover cover a partition clear and a return to shared mode"
  "train cover_lane cover an update is written"
  "train cover_bound cover an update issues behind two urgent updates"
  "replay cover cover replay tokens freed by verdict, flush and overwrite, a squashed entry shown"
  "replay_select cover cover the oldest pending entry shown after a cycle without"
)

# Run one proof and leave its result line in name.result
run_proof() {
  local file task kind what name began status depth engine result detail
  read -r file task kind what <<<"$1"
  name="${file}_${task}"
  rm -rf "$build/$name" "$build/$name.result"
  began=$SECONDS
  timeout "$limit" sby -f -d "$build/$name" "$file.sby" "$task" >"$build/$name.log" 2>&1
  status=$(awk '{print $1}' "$build/$name/status" 2>/dev/null)
  depth=$(sed -n 's/^ *depth *//p' "$build/$name/config.sby" 2>/dev/null | head -1)
  engine=$(sed -n '/^\[engines\]/{n;p;}' "$build/$name/config.sby" 2>/dev/null)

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

  printf '%-8s %-24s %s (%ss)\n' "$result" "$name" "$detail" "$((SECONDS - began))" |
    tee "$build/$name.result"
}

start=$SECONDS
echo "running ${#proofs[@]} proofs, $jobs at a time"

# Start each proof as a slot frees up
for proof in "${proofs[@]}"; do
  read -r file task _ what <<<"$proof"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "starting ${file}_${task}: $what"
  run_proof "$proof" &
done
wait

# Collect the results in list order; a proof without a result line failed
passed=0
failed=0
echo "results:"
for proof in "${proofs[@]}"; do
  read -r file task _ <<<"$proof"
  name="${file}_${task}"
  if [ -s "$build/$name.result" ]; then
    cat "$build/$name.result"
  else
    printf '%-8s %-24s %s\n' "UNKNOWN" "$name" "no result, see $build/$name.log"
  fi
  if grep -q '^PASS ' "$build/$name.result" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "total time $((SECONDS - start))s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
