# Urgent grant proofs

[tasks]
pdr
cover

[options]
pdr: mode prove
cover: mode cover
cover: depth 8

[engines]
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS hlv_pkg.sv hlv_lookup_arb.sv hlv_formal_arbiter.sv --top hlv_formal_arbiter
prep -top hlv_formal_arbiter

[files]
../rtl/hlv_pkg.sv
../rtl/hlv_lookup_arb.sv
hlv_formal_arbiter.sv
