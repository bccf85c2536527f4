#!/usr/bin/env bash
# Gate-level simulation of hlv_top_layout and hlv_replay_top

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/gls}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
design=hlv_top_layout
cells=$flow_home/platforms/asap7/verilog/stdcell
blocks=" ${GLS_BLOCKS:-hlv_top hlv_replay_top} "
passed=0
failed=0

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

# Run the predictor at its layout configuration
if [[ $blocks == *" hlv_top "* ]]; then
  mkdir -p "$build/rtl" "$build/synth" "$build/netlist"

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
fi

# Run the engine at HlvReplayCfgLayout
if [[ $blocks == *" hlv_replay_top "* ]]; then
  replay_build=$build/replay
  mkdir -p "$replay_build/rtl" "$replay_build/synth" "$replay_build/netlist"

  # Run both tests on the RTL first
  echo "gls: building the RTL of hlv_replay_top_layout with Verilator"
  rtl_files=$(sed "s|^|$root/|" "$root/rtl/hlv_replay.f")
  if (cd "$replay_build/rtl" && verilator --binary --timing --assert -j 2 -Wno-lint -Wno-style \
    -Wno-TIMESCALEMOD --top-module tb_gls_replay -I"$root/rtl" $rtl_files \
    "$root/syn/hlv_replay_top_layout.sv" "$root/dv/gls/tb_gls_replay.v" -o tb_gls_replay \
    >build.log 2>&1); then
    run_test "replay RTL x-check" "$replay_build/rtl/x_check.log" \
      "$replay_build/rtl/obj_dir/tb_gls_replay" +test=x-check
    run_test "replay RTL directed" "$replay_build/rtl/directed.log" \
      "$replay_build/rtl/obj_dir/tb_gls_replay" +test=directed
  else
    echo "gls: replay RTL build FAILED, see $replay_build/rtl/build.log"
    failed=$((failed + 2))
  fi

  # Synthesize the whole engine at the layout configuration
  replay_netlist=${GLS_REPLAY_NETLIST:-}
  if [ -z "$replay_netlist" ]; then
    echo "gls: running the flow's synthesis step in $replay_build/synth"
    if ! (cd "$replay_build/synth" && TMPDIR=/tmp make --no-print-directory -f "$flow_home/Makefile" \
      DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=hlv_replay_top REPLAY_LAYOUT=1 synth \
      >"$replay_build/synth.log" 2>&1); then
      echo "gls: replay synthesis FAILED, see $replay_build/synth.log"
    else
      replay_netlist=$replay_build/synth/results/asap7/hlv_replay_top/base/1_2_yosys.v
    fi
  fi

  # Compile the netlist with the cell models
  if [ -r "$replay_netlist" ]; then
    echo "gls: compiling $replay_netlist with Icarus Verilog"
    if iverilog -g2012 -DREPLAY_DUT=hlv_replay_top -o "$replay_build/netlist/tb_gls_replay.vvp" \
      -s tb_gls_replay "$root/dv/gls/tb_gls_replay.v" "$replay_netlist" "$cells"/*RVT*.v \
      "$cells/empty.v" >"$replay_build/netlist/compile.log" 2>&1; then
      run_test "replay netlist x-check" "$replay_build/netlist/x_check.log" \
        vvp -n "$replay_build/netlist/tb_gls_replay.vvp" +test=x-check
      run_test "replay netlist directed" "$replay_build/netlist/directed.log" \
        vvp -n "$replay_build/netlist/tb_gls_replay.vvp" +test=directed
    else
      echo "gls: replay netlist compile FAILED, see $replay_build/netlist/compile.log"
      failed=$((failed + 2))
    fi
  else
    echo "gls: no replay netlist at $replay_netlist"
    failed=$((failed + 2))
  fi
fi

if [ $((passed + failed)) -eq 0 ]; then
  echo "gls: no block selected in GLS_BLOCKS ($blocks)"
  failed=1
fi
echo "gls: $passed passed, $failed failed"
[ $failed -eq 0 ]
