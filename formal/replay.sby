# Replay engine proofs

[tasks]
tokens cut
withdraw cut
barrier rules
rename full
cover full

[options]
tokens: mode prove
tokens: depth 3
withdraw: mode prove
withdraw: depth 3
barrier: mode bmc
barrier: depth 11
rename: mode bmc
rename: depth 5
cover: mode cover
cover: depth 12

[engines]
tokens: smtbmc yices
withdraw: smtbmc yices
barrier: abc bmc3
rename: abc bmc3
cover: smtbmc yices

[script]
cut: read_slang -D SYNTHESIS -D HLV_FORMAL_CUT -f rtl/hlv_replay.f hlv_formal_replay_top.sv --top hlv_formal_replay_top
barrier: read_slang -D SYNTHESIS -D HLV_FORMAL_RENAME_RULES -f rtl/hlv_replay.f hlv_formal_replay_top.sv --top hlv_formal_replay_top
rename: read_slang -D SYNTHESIS -f rtl/hlv_replay.f hlv_formal_replay_top.sv --top hlv_formal_replay_top
cover: read_slang -D SYNTHESIS -f rtl/hlv_replay.f hlv_formal_replay_top.sv --top hlv_formal_replay_top
prep -top hlv_formal_replay_top
# Free the register table's outputs. The token and request tasks hold whatever they are,
# the barrier task takes the rules that the rename task shows.
cut: cutpoint w:u_top.vector w:u_top.issue_stale
rules: cutpoint w:u_top.vector w:u_top.issue_stale
tokens: chformal -remove c:*a_help_* c:*a_rename_* c:*a_pending_* c:*a_commit_* c:*a_request_*
withdraw: chformal -remove c:*a_help_* c:*a_rename_* c:*a_token_* c:*a_grant_* c:*a_free_* c:*a_pending_* c:*a_commit_* c:*a_request_in_flight
barrier: chformal -remove c:*a_token_* c:*a_grant_* c:*a_free_* c:*a_request_withdrawn
rename: chformal -remove c:*a_help_* c:*a_token_* c:*a_grant_* c:*a_free_* c:*a_pending_* c:*a_commit_* c:*a_request_*
cover: chformal -assert -remove

[files]
rtl ../rtl
hlv_formal_replay_top.sv
