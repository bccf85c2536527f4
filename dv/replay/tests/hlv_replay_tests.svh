// Directed tests of the replay engine

`include "hlv_replay_tests_common.svh"
`include "hlv_replay_tests_review.svh"
`include "hlv_replay_tests_meet.svh"
`include "hlv_replay_tests_flow.svh"
`include "hlv_replay_tests_rates.svh"
`include "hlv_replay_tests_apb.svh"
`include "hlv_replay_tests_findings.svh"

// Run the directed test of that name; found is 0 for an unknown name
task automatic run_directed(string name, output bit found);
  found = 1;
  case (name)
    "r1_squashed_consumer": test_r1_squashed_consumer();
    "r2_replayed_store": test_r2_replayed_store();
    "r3_pending_load_verdict": test_r3_pending_load_verdict();
    "r4_reset_mid_replay": test_r4_reset_mid_replay();
    "r5_accept_wins_over_issue": test_r5_accept_wins_over_issue();
    "r6_select_in_match_cycle": test_r6_select_in_match_cycle();
    "r7_credit_after_grants": test_r7_credit_after_grants();
    "r8_dependence_through_registers": test_r8_dependence_through_registers();
    "r9_threads_take_turns": test_r9_threads_take_turns();
    "r10_oldest_first_after_wrap": test_r10_oldest_first_after_wrap();
    "r11_dispatch_bypass": test_r11_dispatch_bypass();
    "r12_no_destination": test_r12_no_destination();
    "r13_verdict_every_execution": test_r13_verdict_every_execution();
    "r14_request_withdrawn_after_flush": test_r14_request_withdrawn_after_flush();
    "meet_verdict_and_dispatch": test_meet_verdict_and_dispatch();
    "meet_two_verdicts_one_cycle": test_meet_two_verdicts_one_cycle();
    "meet_two_mispredicts_consecutive": test_meet_two_mispredicts_consecutive();
    "meet_match_and_issue": test_meet_match_and_issue();
    "meet_flush_verdict_first": test_meet_flush_verdict_first();
    "meet_flush_verdict_match": test_meet_flush_verdict_match();
    "meet_accept_and_issue": test_meet_accept_and_issue();
    "meet_accept_producer_and_reader": test_meet_accept_producer_and_reader();
    "meet_accept_and_match": test_meet_accept_and_match();
    "meet_issue_after_dispatch": test_meet_issue_after_dispatch();
    "meet_dispatch_wins_over_match": test_meet_dispatch_wins_over_match();
    "meet_token_freed_and_granted": test_meet_token_freed_and_granted();
    "meet_accept_and_flush": test_meet_accept_and_flush();
    "meet_verdict_and_accept": test_meet_verdict_and_accept();
    "meet_dispatch_live_token": test_meet_dispatch_live_token();
    "meet_ctrl_write_and_dispatch": test_meet_ctrl_write_and_dispatch();
    "meet_verdict_pending_in_match": test_meet_verdict_pending_in_match();
    "chain_select_timing": test_chain_select_timing();
    "no_free_token": test_no_free_token();
    "verdict_without_token": test_verdict_without_token();
    "verdict_after_free": test_verdict_after_free();
    "slot_reuse_live_token": test_slot_reuse_live_token();
    "disable_under_traffic": test_disable_under_traffic();
    "refetch_only_under_traffic": test_refetch_only_under_traffic();
    "hold_both_threads": test_hold_both_threads();
    "reset_first_cycle": test_reset_first_cycle();
    "rate_dispatch_issue_verdict": test_rate_dispatch_issue_verdict();
    "latency_barrier": test_latency_barrier();
    "latency_first_request": test_latency_first_request();
    "rate_requests_one_thread": test_rate_requests_one_thread();
    "rate_requests_two_threads": test_rate_requests_two_threads();
    "apb_register_map": test_apb_register_map();
    "apb_errors": test_apb_errors();
    "apb_errors_rw1c": test_apb_errors_rw1c();
    "apb_clear": test_apb_clear();
    "apb_counter_hold": test_apb_counter_hold();
    "barrier_full_window": test_barrier_full_window();
    "reset_clears_registers": test_reset_clears_registers();
    "rate_requests_two_ranges": test_rate_requests_two_ranges();
    "meet_reuse_index_verdict_cycle": test_meet_reuse_index_verdict_cycle();
    "murphi_ce1_reset_after_commit": test_murphi_ce1_reset_after_commit();
    "murphi_ce2_match_cycle_selection": test_murphi_ce2_match_cycle_selection();
    default: found = 0;
  endcase
endtask

task automatic run_directed_test(string name, output bit found);
  run_directed(name, found);
endtask
