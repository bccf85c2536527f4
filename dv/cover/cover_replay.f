dv/cover/hlv_cover_replay_top.sv
dv/cover/hlv_cover_replay_window.sv
dv/cover/hlv_cover_replay_verdict.sv
dv/cover/hlv_cover_replay_token.sv
dv/cover/hlv_cover_replay_select.sv
dv/cover/hlv_cover_replay_bind.sv
