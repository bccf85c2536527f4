# Mode sequencing proofs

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
read_slang -D SYNTHESIS hlv_pkg.sv hlv_ctx_counters.sv hlv_ctx_walk.sv hlv_ctx.sv hlv_formal_ctx.sv --top hlv_formal_ctx
prep -top hlv_formal_ctx

[files]
../rtl/hlv_pkg.sv
../rtl/hlv_ctx_counters.sv
../rtl/hlv_ctx_walk.sv
../rtl/hlv_ctx.sv
hlv_formal_ctx.sv
