hlv_pkg.sv
hlv_ram_1r1w.sv
hlv_table.sv
hlv_conf.sv
hlv_lookup.sv
hlv_vpq.sv
hlv_validate.sv
hlv_alloc.sv
hlv_train.sv
hlv_ctx.sv
hlv_top.sv
