#!/usr/bin/env bash
# Gate-level simulation of hlv_top_layout

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/gls}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
design=hlv_top_layout
cells=$flow_home/platforms/asap7/verilog/stdcell
passed=0
failed=0

mkdir -p "$build/rtl" "$build/synth" "$build/netlist"

run_test() {
  local label=$1 log=$2
  shift 2
  echo "gls: running $label"
  "$@" >"$log" 2>&1
  grep -E '^gls|ERROR' "$log" | head -40
  if grep -qE "^gls [a-z-]+: PASS" "$log" && ! grep -qE "^gls [a-z-]+: FAIL" "$log"; then
    echo "gls: $label passed"
    passed=$((passed + 1))
  else
    echo "gls: $label FAILED, see $log"
    failed=$((failed + 1))
  fi
}

# Run the directed test on the RTL first, to tell a testbench slip from a netlist fault
echo "gls: building the RTL of $design with Verilator"
rtl_files=$(sed "s|^|$root/|" "$root/rtl/hlv.f")
if (cd "$build/rtl" && verilator --binary --timing -j 2 -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  -DHLV_MACROS --top-module tb_gls -I"$root/rtl" $rtl_files "$root/syn/hlv_top_layout.sv" \
  "$root/dv/gls/fakeregfile_models.v" "$root/dv/gls/tb_gls.v" -o tb_gls >build.log 2>&1); then
  run_test "RTL directed" "$build/rtl/directed.log" "$build/rtl/obj_dir/tb_gls" +test=directed
else
  echo "gls: RTL build FAILED, see $build/rtl/build.log"
  failed=$((failed + 1))
fi

# Synthesize hlv_top_layout with the flow's own synthesis step
# The routed netlist is not used, because its clock tree needs delays that a
# zero-delay simulation does not have.
netlist=${GLS_NETLIST:-}
if [ -z "$netlist" ]; then
  echo "gls: running the flow's synthesis step in $build/synth"
  if ! (cd "$build/synth" && TMPDIR=/tmp make --no-print-directory -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=$design synth >"$build/synth.log" 2>&1); then
    echo "gls: synthesis FAILED, see $build/synth.log"
  else
    netlist=$build/synth/results/asap7/$design/base/1_2_yosys.v
  fi
fi

# Compile the netlist with the cell and macro models
if [ -r "$netlist" ]; then
  echo "gls: compiling $netlist with Icarus Verilog"
  if iverilog -g2012 -o "$build/netlist/tb_gls.vvp" -s tb_gls "$root/dv/gls/tb_gls.v" \
    "$root/dv/gls/fakeregfile_models.v" "$netlist" "$cells"/*RVT*.v "$cells/empty.v" \
    >"$build/netlist/compile.log" 2>&1; then
    run_test "netlist x-check" "$build/netlist/x_check.log" \
      vvp -n "$build/netlist/tb_gls.vvp" +test=x-check
    run_test "netlist directed" "$build/netlist/directed.log" \
      vvp -n "$build/netlist/tb_gls.vvp" +test=directed
  else
    echo "gls: netlist compile FAILED, see $build/netlist/compile.log"
    failed=$((failed + 2))
  fi
else
  echo "gls: no netlist at $netlist"
  failed=$((failed + 2))
fi

echo "gls: $passed passed, $failed failed"
[ $failed -eq 0 ]
