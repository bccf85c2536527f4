# Flush isolation proofs

[tasks]
thread0 observe0
thread1
cover observe0

[options]
~cover: mode prove
cover: mode cover
cover: depth 10

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
observe0: read_slang -D SYNTHESIS -G Observed=0 hlv_pkg.sv hlv_vpq.sv hlv_validate.sv hlv_formal_flush.sv --top hlv_formal_flush
thread1: read_slang -D SYNTHESIS -G Observed=1 hlv_pkg.sv hlv_vpq.sv hlv_validate.sv hlv_formal_flush.sv --top hlv_formal_flush
prep -top hlv_formal_flush

[files]
../rtl/hlv_pkg.sv
../rtl/hlv_vpq.sv
../rtl/hlv_validate.sv
hlv_formal_flush.sv
