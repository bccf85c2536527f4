dv/cover/hlv_cover_top.sv
dv/cover/hlv_cover_arb.sv
dv/cover/hlv_cover_lookup.sv
dv/cover/hlv_cover_lane.sv
dv/cover/hlv_cover_alloc.sv
dv/cover/hlv_cover_queue.sv
dv/cover/hlv_cover_ctx.sv
dv/cover/hlv_cover_bind.sv
