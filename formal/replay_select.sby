# Replay request order proofs

[tasks]
order
bound
cover

[options]
order: mode prove
bound: mode prove
bound: depth 13
cover: mode cover
cover: depth 10

[engines]
order: abc pdr
bound: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -f rtl/hlv_replay.f hlv_formal_replay_select.sv --top hlv_formal_replay_select
prep -top hlv_formal_replay_select
order: chformal -remove c:a_present_bound c:*a_help_*
bound: chformal -remove c:*a_oldest_shown c:*a_shown_pending
cover: chformal -assert -remove

[files]
rtl ../rtl
hlv_formal_replay_select.sv
