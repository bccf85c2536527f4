rtl/hlv_replay_pkg.sv
rtl/hlv_replay_token.sv
rtl/hlv_replay_rename_bank.sv
rtl/hlv_replay_rename.sv
rtl/hlv_replay_verdict.sv
rtl/hlv_replay_window.sv
rtl/hlv_replay_select.sv
rtl/hlv_replay_counters.sv
rtl/hlv_replay_ctx.sv
rtl/hlv_replay_top.sv
