# Line uniqueness proofs

[tasks]
induction
cover

[options]
induction: mode prove
induction: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS hlv_pkg.sv hlv_train_pkg.sv hlv_alloc.sv hlv_train_queue.sv hlv_train_snoop.sv hlv_train_update.sv hlv_train_lane.sv hlv_train_walk.sv hlv_train.sv hlv_formal_lines.sv --top hlv_formal_lines
prep -top hlv_formal_lines
# Free the queue heads, the walk's domains and the NRU bits. The rule must hold
# for any order of updates, any walked domain and any victim among the
# candidates, and the freed logic leaves the proof small.
cutpoint w:*u_queue.head_o w:*u_queue.request_o w:*u_queue.urgent_o w:*u_queue.drop_suppressed_o w:*u_queue.drop_full_o
cutpoint w:*u_walk.s1_domains_q w:*u_alloc.nru_q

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
hlv_formal_lines.sv
