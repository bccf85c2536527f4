#!/usr/bin/env bash
# Draw the mutant lines and their faults
#
# Run once per block (BLOCK=predictor or BLOCK=replay). It appends to
# mutants.tsv and never rewrites existing rows.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
count=${1:-30}
seed=${SEED:-hlv-mutants}
cd "$root"

block=${BLOCK:-predictor}

if [ "$block" = replay ]; then
  units=(rtl/hlv_replay_token.sv rtl/hlv_replay_rename.sv rtl/hlv_replay_rename_bank.sv rtl/hlv_replay_window.sv
    rtl/hlv_replay_verdict.sv rtl/hlv_replay_select.sv rtl/hlv_replay_ctx.sv rtl/hlv_replay_counters.sv)
else
  units=(rtl/hlv_lookup.sv rtl/hlv_lookup_arb.sv rtl/hlv_conf.sv rtl/hlv_table.sv rtl/hlv_vpq.sv rtl/hlv_validate.sv
    rtl/hlv_train.sv rtl/hlv_train_queue.sv rtl/hlv_train_lane.sv rtl/hlv_train_update.sv
    rtl/hlv_train_walk.sv rtl/hlv_train_snoop.sv rtl/hlv_alloc.sv rtl/hlv_ctx.sv
    rtl/hlv_ctx_walk.sv rtl/hlv_ctx_counters.sv)
fi

# List candidate lines of logic ahead of the assertions, one operator each
candidates() {
  for file in "${units[@]}"; do
    awk -v file="$file" '
      /ifndef SYNTHESIS/ { stop = 1 }
      stop || /^\s*\/\// || /^\s*(input|output|logic|localparam|parameter|typedef|import)/ { next }
      {
        kind = ""
        if ($0 ~ /&&/) { kind = "control"; op = "and-to-or" }
        else if ($0 ~ /\|\|/) { kind = "control"; op = "or-to-and" }
        else if ($0 ~ /[^=!<>]==[^=]/) { kind = "control"; op = "eq-to-ne" }
        else if ($0 ~ /!=/) { kind = "control"; op = "ne-to-eq" }
        else if ($0 ~ /if \(!/) { kind = "control"; op = "drop-not" }
        else if ($0 ~ /if \(/) { kind = "control"; op = "negate-if" }
        else if ($0 ~ /<= .*\+ 1/) { kind = "data"; op = "plus-to-minus" }
        else if ($0 ~ /[^<>=!]>=[^=]/) { kind = "data"; op = "ge-to-gt" }
        else if ($0 ~ /1.b1;/) { kind = "data"; op = "one-to-zero" }
        else if ($0 ~ /\^/) { kind = "data"; op = "xor-to-or" }
        else if ($0 ~ /[^|]\|[^|=]/) { kind = "data"; op = "or-to-and-bit" }
        else if ($0 ~ /[^&]&[^&=]/) { kind = "data"; op = "and-to-or-bit" }
        if (kind != "") printf "%s\t%s\t%d\t%s\n", kind, file, FNR, op
      }' "$file"
  done
}

# Apply one operator to one line of text
mutate() {
  local op=$1 text=$2
  case $op in
    and-to-or) printf '%s' "${text/&&/||}" ;;
    # Escape the ampersands, because bash 5.2 puts the matched text in their place
    or-to-and) printf '%s' "${text/||/\&\&}" ;;
    eq-to-ne) printf '%s' "$(sed -E 's/([^=!<>])==([^=])/\1!=\2/' <<<"$text")" ;;
    ne-to-eq) printf '%s' "${text/!=/==}" ;;
    drop-not) printf '%s' "${text/if (!/if (}" ;;
    negate-if) printf '%s' "${text/if (/if (!}" ;;
    plus-to-minus) printf '%s' "$(sed -E 's/\+ 1/- 1/' <<<"$text")" ;;
    ge-to-gt) printf '%s' "$(sed -E 's/([^<>=!])>=([^=])/\1>\2/' <<<"$text")" ;;
    one-to-zero) printf '%s' "${text/1\'b1;/1\'b0;}" ;;
    xor-to-or) printf '%s' "${text/^/|}" ;;
    or-to-and-bit) printf '%s' "$(sed -E 's/([^|])\|([^|=])/\1\&\2/' <<<"$text")" ;;
    and-to-or-bit) printf '%s' "$(sed -E 's/([^&])&([^&=])/\1|\2/' <<<"$text")" ;;
  esac
}

# Name the test run against each unit
test_for() {
  case $1 in
    rtl/hlv_replay_ctx.sv | rtl/hlv_replay_counters.sv) echo "replay:$REPLAY_CTX_TESTS" ;;
    rtl/hlv_replay_*.sv) echo "replay:$REPLAY_TESTS" ;;
    rtl/hlv_vpq.sv | rtl/hlv_validate.sv) echo "unit_vpq" ;;
    rtl/hlv_train*.sv | rtl/hlv_alloc.sv) echo "unit_train" ;;
    rtl/hlv_ctx_counters.sv) echo "top:counters_vs_model|smoke" ;;
    rtl/hlv_ctx_walk.sv) echo "top:walk_|mode_sharing|mode_partition" ;;
    rtl/hlv_ctx.sv) echo "top:regs_reset|mode_|reset_alone|smoke" ;;
    rtl/hlv_conf.sv) echo "top:random_partitioned|mode_profile|train_counter_floor" ;;
    *) echo "top:random_partitioned|random_shared|f4_|f11_|walk_invalidate|lookup_ports" ;;
  esac
}

all=$(mktemp)
candidates | while IFS=$'\t' read -r kind file line op; do
  if ! grep -qF -- "$(printf '\t%s\t%s\t' "$file" "$line")" "$table" 2>/dev/null; then
    printf '%s\t%s\t%s\t%s\n' "$kind" "$file" "$line" "$op"
  fi
done >"$all"
# Take half of the new rows from control lines unless CONTROL says how many
half=${CONTROL:-$((count / 2))}
random_source() { yes "$seed" | head -c 1048576; }
{
  grep '^control' "$all" | shuf -n "$half" --random-source=<(random_source)
  grep '^data' "$all" | shuf -n "$((count - half))" --random-source=<(random_source)
} >"$all.drawn"

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs, drawn by dv/mutants/draw.sh. Each row is applied to a copy of the RTL by dv/mutants/run.sh and must make its test fail.\n' >"$table"
  printf 'id\tkind\tfile\tline\ttest\told\tnew\n' >>"$table"
fi
next=$(($(grep '^M' "$table" | tail -1 | cut -c2-3 | sed 's/^0//') + 1))
while IFS=$'\t' read -r kind file line op; do
  old=$(sed -n "${line}p" "$file")
  new=$(mutate "$op" "$old")
  printf 'M%02d\t%s\t%s\t%d\t%s\t%s\t%s\n' "$next" "$kind" "$file" "$line" \
    "$(test_for "$file")" "$old" "$new" >>"$table"
  next=$((next + 1))
done <"$all.drawn"
rm -f "$all" "$all.drawn"
echo "drew $count mutants into $table"
