#!/usr/bin/env bash
# Layout sign-off check of the units

set -u
if [ $# -lt 2 ]; then
  echo "usage: pnr_check.sh PNR_BUILD_DIR UNIT..."
  exit 1
fi
build=$(cd "$1" && pwd) || exit 1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
summary=$build/pnr_summary.txt
failed_units=()

# Ask the flow for the Liberty files of both corners
flow_vars=$(make --no-print-directory -f "$flow_home/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=hlv_top_layout \
  print-WC_LIB_FILES print-BC_LIB_FILES 2>/dev/null)
WC_LIB_FILES=$(sed -n 's/^WC_LIB_FILES = //p; s/^WC_LIB_FILES: //p' <<<"$flow_vars")
BC_LIB_FILES=$(sed -n 's/^BC_LIB_FILES = //p; s/^BC_LIB_FILES: //p' <<<"$flow_vars")

printf '%-18s %7s %6s %10s %14s %14s %5s %8s %8s %s\n' unit cells macros "area um2" \
  "setup WC ps" "hold BC ps" DRC "time" "peak GB" result >"$summary"

check_unit() {
  local unit=$1
  local dir=$build/$unit
  local results=$dir/results/asap7/$unit/base
  local logs=$dir/logs/asap7/$unit/base
  local reports=$dir/reports/asap7/$unit/base
  local check_log=$dir/pnr_check.log
  local failures=0 drc_count=- log_count
  local cells=- macros=- area=- setup=- hold=- seconds peak

  fail() {
    echo "pnr: $unit FAIL $1"
    failures=$((failures + 1))
  }

  echo "pnr: checking $unit in $dir"

  # Count the violations of the router's final DRC report
  local drc_report=$reports/5_route_drc.rpt
  if [ -r "$drc_report" ]; then
    drc_count=$(grep -c "violation type" "$drc_report")
    echo "pnr: $unit router DRC report violations $drc_count"
    if [ "$drc_count" -ne 0 ]; then
      fail "$drc_count DRC violations in $drc_report"
    elif grep -q '[^[:space:]]' "$drc_report"; then
      fail "unparsed lines in $drc_report"
    fi
  else
    fail "missing $drc_report"
  fi

  # Take the router's last count from its log
  log_count=$(grep -oE 'Number of violations = [0-9]+' "$logs/5_2_route.log" 2>/dev/null |
    tail -1 | grep -oE '[0-9]+')
  if [ -n "$log_count" ]; then
    echo "pnr: $unit router log final violations $log_count"
    [ "$log_count" -eq 0 ] || fail "$log_count DRC violations in $logs/5_2_route.log"
  else
    fail "no violation count in $logs/5_2_route.log"
  fi

  # Time the routed database with its parasitics
  if [ -z "$WC_LIB_FILES" ] || [ -z "$BC_LIB_FILES" ]; then
    fail "no Liberty files from the flow for WC and BC"
  else
    HLV_ROOT=$root PNR_RESULTS=$results PNR_SDC=$root/syn/constraint.sdc \
      PNR_PATH_REPORT=$dir/pnr_check_paths.rpt \
      WC_LIB_FILES=$WC_LIB_FILES BC_LIB_FILES=$BC_LIB_FILES \
      openroad -no_init -exit "$root/syn/pnr_check.tcl" >"$check_log" 2>&1
    local openroad_status=$?
    sed -n "s/^pnr: /pnr: $unit /p" "$check_log"
    if [ $openroad_status -ne 0 ] || ! grep -q '^pnr: routing and timing PASS' "$check_log"; then
      fail "routing and timing check, see $check_log"
    fi
    cells=$(sed -n 's/^pnr: standard cells *//p' "$check_log")
    macros=$(sed -n 's/^pnr: macros *//p' "$check_log")
    area=$(sed -n 's/^pnr: cell and macro area (um2) *//p' "$check_log")
    setup=$(sed -n 's/^pnr: WC setup WNS \/ TNS (ps) *//p' "$check_log" | tr -d ' ')
    hold=$(sed -n 's/^pnr: BC hold WNS \/ TNS (ps) *//p' "$check_log" | tr -d ' ')
  fi

  # Add up the run time and take the peak memory of the flow steps
  seconds=$(cat "$logs"/[0-9]*.log 2>/dev/null | sed -n 's/^Elapsed time: \([0-9:.]*\)\[h:\]min:sec.*/\1/p' |
    awk -F: '{ s = 0; for (i = 1; i <= NF; i++) s = s * 60 + $i; total += s } END { printf "%d", total }')
  peak=$(cat "$logs"/[0-9]*.log 2>/dev/null | sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' |
    sort -n | tail -1)
  if [ -z "$peak" ]; then
    fail "no run time or peak memory in $logs"
    peak=-
  else
    peak=$(awk -v kb="$peak" 'BEGIN { printf "%.1f", kb / 1048576 }')
  fi

  printf '%-18s %7s %6s %10s %14s %14s %5s %8s %8s %s\n' "$unit" "${cells:--}" "${macros:--}" \
    "${area:--}" "${setup:--}" "${hold:--}" "$drc_count" \
    "$((seconds / 3600))h$(printf %02d $((seconds % 3600 / 60)))" "$peak" \
    "$([ $failures -eq 0 ] && echo PASS || echo FAIL)" >>"$summary"
  [ $failures -eq 0 ] || failed_units+=("$unit")
}

for unit in "$@"; do
  check_unit "$unit"
done

echo "pnr: summary (setup and hold as WNS/TNS)"
cat "$summary"
if [ ${#failed_units[@]} -eq 0 ]; then
  echo "pnr: PASS ($# units)"
else
  echo "pnr: FAIL (${failed_units[*]})"
  exit 1
fi
