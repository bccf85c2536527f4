#!/usr/bin/env bash
# Murphi models of the selective-replay engine
set -u -o pipefail

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
OUT="${BUILD_DIR:-$ROOT/build/model}"
LIMIT="${MODEL_TIME_LIMIT:-300}"
MODELS=(replay_protocol replay_pipeline)

# Find rumur, or install it when running as root
if ! command -v rumur >/dev/null 2>&1; then
  if [ "$(id -u)" = "0" ] && command -v apt-get >/dev/null 2>&1; then
    echo "model: installing rumur"
    apt-get install -y rumur || { apt-get update && apt-get install -y rumur; }
  fi
fi
if ! command -v rumur >/dev/null 2>&1; then
  echo "model: FAIL rumur not found and not installable" >&2
  exit 2
fi
if ! command -v cc >/dev/null 2>&1; then
  echo "model: FAIL no C compiler" >&2
  exit 2
fi
mkdir -p "$OUT"

failed=0
for name in "${MODELS[@]}"; do
  echo "model: $name: generating"
  if ! rumur --threads 2 --pack-state off --set-capacity 2147483648 \
      "$ROOT/model/$name.m" --output "$OUT/$name.c"; then
    echo "model: $name: FAIL (rumur)"; failed=1; continue
  fi
  echo "model: $name: compiling"
  if ! cc -O2 -mcx16 -o "$OUT/$name" "$OUT/$name.c" -lpthread; then
    echo "model: $name: FAIL (cc)"; failed=1; continue
  fi
  echo "model: $name: checking (limit ${LIMIT} s)"
  start=$(date +%s)
  timeout "$LIMIT" "$OUT/$name" > "$OUT/$name.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))

  # Read the summary; anything missing is a failure
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$OUT/$name.log" | tail -n 1)
  states=$(echo "$summary" | awk '{print $1}')
  rules=$(echo "$summary" | awk '{print $3}')
  if [ "$rc" = "124" ]; then
    verdict="FAIL (time limit of ${LIMIT} s)"
  elif [ -z "$summary" ]; then
    verdict="FAIL (no summary in $OUT/$name.log)"
  elif [ "$rc" = "0" ] && grep -q 'No error found' "$OUT/$name.log"; then
    verdict="PASS"
  else
    verdict="FAIL (see $OUT/$name.log)"
    grep -E 'failed|violated|deadlock|liveness' "$OUT/$name.log" | head -n 3
  fi
  echo "model: $name: states ${states:-?}, rules fired ${rules:-?}, time ${secs} s: $verdict"
  [ "$verdict" = "PASS" ] || failed=1
done

if [ "$failed" != "0" ]; then
  echo "model: FAIL"
  exit 1
fi
echo "model: PASS"
