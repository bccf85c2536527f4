# Prediction isolation proofs

[tasks]
induction
cover

[options]
induction: mode prove
induction: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS hlv_pkg.sv hlv_train_pkg.sv hlv_conf.sv hlv_lookup_arb.sv hlv_lookup.sv hlv_alloc.sv hlv_formal_isolation.sv --top hlv_formal_isolation
prep -top hlv_formal_isolation

[files]
../rtl/hlv_pkg.sv
../rtl/hlv_train_pkg.sv
../rtl/hlv_conf.sv
../rtl/hlv_lookup_arb.sv
../rtl/hlv_lookup.sv
../rtl/hlv_alloc.sv
hlv_formal_isolation.sv
