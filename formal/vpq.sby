# VPQ retirement proofs

[tasks]
pdr
cover

[options]
pdr: mode prove
cover: mode cover
cover: depth 10

[engines]
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS hlv_pkg.sv hlv_vpq.sv hlv_validate.sv hlv_formal_vpq.sv --top hlv_formal_vpq
prep -top hlv_formal_vpq

[files]
../rtl/hlv_pkg.sv
../rtl/hlv_vpq.sv
../rtl/hlv_validate.sv
hlv_formal_vpq.sv
