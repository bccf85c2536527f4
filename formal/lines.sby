# Line uniqueness proofs

[tasks]
pdr
cover

[options]
pdr: mode prove
cover: mode cover
cover: depth 12

[engines]
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS hlv_pkg.sv hlv_train_pkg.sv hlv_alloc.sv hlv_train_queue.sv hlv_train_snoop.sv hlv_train_update.sv hlv_train_lane.sv hlv_train_walk.sv hlv_train.sv hlv_formal_lines.sv --top hlv_formal_lines
prep -top hlv_formal_lines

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
