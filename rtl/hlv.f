rtl/hlv_pkg.sv
rtl/hlv_ram_1r1w.sv
rtl/hlv_table.sv
rtl/hlv_conf.sv
rtl/hlv_lookup_arb.sv
rtl/hlv_lookup.sv
rtl/hlv_vpq.sv
rtl/hlv_validate.sv
rtl/hlv_alloc.sv
rtl/hlv_train_pkg.sv
rtl/hlv_train_queue.sv
rtl/hlv_train_snoop.sv
rtl/hlv_train_update.sv
rtl/hlv_train_lane.sv
rtl/hlv_train_walk.sv
rtl/hlv_train.sv
rtl/hlv_ctx_counters.sv
rtl/hlv_ctx_walk.sv
rtl/hlv_ctx.sv
rtl/hlv_top.sv
