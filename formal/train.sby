# Training bound proofs

[tasks]
bound_pdr cut bound
bound_bmc cut bound
order cut
lane full
cover_lane full cover
cover_bound cut cover

[options]
bound_pdr: mode prove
order: mode prove
order: depth 8
lane: mode prove
bound_bmc: mode bmc
bound_bmc: depth 45
lane: depth 8
cover: mode cover
cover_lane: depth 8
cover_bound: depth 20

[engines]
bound_pdr: abc pdr
order: smtbmc yices
bound_bmc: abc bmc3
lane: smtbmc yices
cover: smtbmc yices

[script]
cut: read_slang -D SYNTHESIS -D HLV_FORMAL_CUT hlv_pkg.sv hlv_train_pkg.sv hlv_alloc.sv hlv_train_queue.sv hlv_train_snoop.sv hlv_train_update.sv hlv_train_lane.sv hlv_train_walk.sv hlv_train.sv hlv_formal_train.sv --top hlv_formal_train
full: read_slang -D SYNTHESIS hlv_pkg.sv hlv_train_pkg.sv hlv_alloc.sv hlv_train_queue.sv hlv_train_snoop.sv hlv_train_update.sv hlv_train_lane.sv hlv_train_walk.sv hlv_train.sv hlv_formal_train.sv --top hlv_formal_train
prep -top hlv_formal_train
# Free the lane's decisions for the bound, which holds whatever they are
cut: cutpoint w:*u_lane.s1_keep w:*u_lane.stale_o w:*u_lane.refusal_o
cut: chformal -remove c:a_written
bound: chformal -remove c:a_stage_entry c:a_queue_entry c:a_ahead_in_queue c:a_queue_pointers c:a_queue_slot c:a_walk_urgent_waited
order: chformal -remove c:a_update_bound c:a_head_bound c:a_walk_urgent_waited
cover: chformal -assert -remove
cover_lane: chformal -cover -remove c:c_issued_late
cover_bound: chformal -cover -remove c:c_written
lane: chformal -remove c:a_update_bound c:a_head_bound c:a_stage_entry c:a_queue_entry c:a_ahead_in_queue c:a_queue_pointers c:a_queue_slot

[files]
../rtl/hlv_pkg.sv
../rtl/hlv_train_pkg.sv
../rtl/hlv_alloc.sv
../rtl/hlv_train_queue.sv
../rtl/hlv_train_snoop.sv
../rtl/hlv_train_update.sv
../rtl/hlv_train_lane.sv
../rtl/hlv_train_walk.sv
../rtl/hlv_train.sv
hlv_formal_train.sv
