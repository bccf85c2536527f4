// Directed tests of the replay engine

`include "hlv_replay_tests_common.svh"
`include "hlv_replay_tests_review.svh"
`include "hlv_replay_tests_meet.svh"
`include "hlv_replay_tests_flow.svh"
`include "hlv_replay_tests_rates.svh"
`include "hlv_replay_tests_apb.svh"
`include "hlv_replay_tests_findings.svh"
`include "hlv_replay_tests_cover.svh"
`include "hlv_replay_tests_tie.svh"
`include "hlv_replay_tests_order.svh"
`include "hlv_replay_tests_split.svh"
`include "hlv_replay_tests_window.svh"

// Start the directed test of that name and wait for its end; found is 0 for an
// unknown name. Each test runs in a process of its own, because Verilator inlines a
// test's tasks into the process that calls them, and one process holding every test
// made a C++ function too large to compile in the memory of a CI machine.
string directed_name;
bit directed_start;
bit directed_done;

task automatic run_directed(string name, output bit found);
  found = 1;
  case (name)
    "r1_squashed_consumer": ;
    "r2_replayed_store": ;
    "r3_pending_load_verdict": ;
    "r4_reset_mid_replay": ;
    "r5_accept_wins_over_issue": ;
    "r6_select_in_match_cycle": ;
    "r7_credit_after_grants": ;
    "r8_dependence_through_registers": ;
    "r9_threads_take_turns": ;
    "r10_oldest_first_after_wrap": ;
    "r11_dispatch_bypass": ;
    "r12_no_destination": ;
    "r13_verdict_every_execution": ;
    "r14_request_withdrawn_after_flush": ;
    "meet_verdict_and_dispatch": ;
    "meet_two_verdicts_one_cycle": ;
    "meet_two_mispredicts_consecutive": ;
    "meet_match_and_issue": ;
    "meet_flush_verdict_first": ;
    "meet_flush_verdict_match": ;
    "meet_accept_and_issue": ;
    "meet_accept_producer_and_reader": ;
    "meet_accept_and_match": ;
    "meet_issue_after_dispatch": ;
    "meet_dispatch_wins_over_match": ;
    "meet_token_freed_and_granted": ;
    "meet_accept_and_flush": ;
    "meet_verdict_and_accept": ;
    "meet_dispatch_live_token": ;
    "meet_ctrl_write_and_dispatch": ;
    "meet_verdict_pending_in_match": ;
    "chain_select_timing": ;
    "no_free_token": ;
    "verdict_without_token": ;
    "verdict_after_free": ;
    "slot_reuse_live_token": ;
    "disable_under_traffic": ;
    "refetch_only_under_traffic": ;
    "hold_both_threads": ;
    "reset_first_cycle": ;
    "rate_dispatch_issue_verdict": ;
    "latency_barrier": ;
    "latency_first_request": ;
    "rate_requests_one_thread": ;
    "rate_requests_two_threads": ;
    "apb_register_map": ;
    "apb_errors": ;
    "apb_errors_rw1c": ;
    "apb_clear": ;
    "apb_counter_hold": ;
    "barrier_full_window": ;
    "reset_clears_registers": ;
    "rate_requests_two_ranges": ;
    "meet_reuse_index_verdict_cycle": ;
    "murphi_ce1_reset_after_commit": ;
    "murphi_ce2_match_cycle_selection": ;
    "rate_requests_lower_part": ;
    "slots_thread1_alone": ;
    "rate_requests_lower_behind": ;
    "rate_requests_two_groups_behind": ;
    "barrier_tie_full_window": ;
    "flush_tie_full_window": ;
    "flush_tie_verdict_oldest": ;
    "verdict_other_wrap_had_token": ;
    "unordered_refetch_pair": ;
    "unordered_refetch_three": ;
    "unordered_refetch_circle": ;
    "unordered_barrier_kept": ;
    "unordered_barrier_kept_circle": ;
    "unordered_barrier_raising_tie": ;
    "barrier_tie_three_raising": ;
    "barrier_split_group_order": ;
    "barrier_split_sweep": ;
    "barrier_outside_window": ;
    "barrier_outside_past_youngest": ;
    "barrier_outside_no_barrier": ;
    "barrier_outside_other_thread": ;
    "barrier_outside_same_cycle": ;
    "refetch_window_first": ;
    "keep_needs_token": ;
    "no_token_no_barrier": ;
    "late_verdict_freed_token": ;
    default: found = 0;
  endcase
  if (!found) return;
  directed_name  = name;
  directed_start = 1;
  wait (directed_done);
endtask

task automatic run_directed_test(string name, output bit found);
  run_directed(name, found);
endtask

`define HLV_REPLAY_DIRECTED(name) \
  initial begin \
    wait (directed_start); \
    if (directed_name == `"name`") begin \
      test_``name(); \
      directed_done = 1; \
    end \
  end

`HLV_REPLAY_DIRECTED(r1_squashed_consumer)
`HLV_REPLAY_DIRECTED(r2_replayed_store)
`HLV_REPLAY_DIRECTED(r3_pending_load_verdict)
`HLV_REPLAY_DIRECTED(r4_reset_mid_replay)
`HLV_REPLAY_DIRECTED(r5_accept_wins_over_issue)
`HLV_REPLAY_DIRECTED(r6_select_in_match_cycle)
`HLV_REPLAY_DIRECTED(r7_credit_after_grants)
`HLV_REPLAY_DIRECTED(r8_dependence_through_registers)
`HLV_REPLAY_DIRECTED(r9_threads_take_turns)
`HLV_REPLAY_DIRECTED(r10_oldest_first_after_wrap)
`HLV_REPLAY_DIRECTED(r11_dispatch_bypass)
`HLV_REPLAY_DIRECTED(r12_no_destination)
`HLV_REPLAY_DIRECTED(r13_verdict_every_execution)
`HLV_REPLAY_DIRECTED(r14_request_withdrawn_after_flush)
`HLV_REPLAY_DIRECTED(meet_verdict_and_dispatch)
`HLV_REPLAY_DIRECTED(meet_two_verdicts_one_cycle)
`HLV_REPLAY_DIRECTED(meet_two_mispredicts_consecutive)
`HLV_REPLAY_DIRECTED(meet_match_and_issue)
`HLV_REPLAY_DIRECTED(meet_flush_verdict_first)
`HLV_REPLAY_DIRECTED(meet_flush_verdict_match)
`HLV_REPLAY_DIRECTED(meet_accept_and_issue)
`HLV_REPLAY_DIRECTED(meet_accept_producer_and_reader)
`HLV_REPLAY_DIRECTED(meet_accept_and_match)
`HLV_REPLAY_DIRECTED(meet_issue_after_dispatch)
`HLV_REPLAY_DIRECTED(meet_dispatch_wins_over_match)
`HLV_REPLAY_DIRECTED(meet_token_freed_and_granted)
`HLV_REPLAY_DIRECTED(meet_accept_and_flush)
`HLV_REPLAY_DIRECTED(meet_verdict_and_accept)
`HLV_REPLAY_DIRECTED(meet_dispatch_live_token)
`HLV_REPLAY_DIRECTED(meet_ctrl_write_and_dispatch)
`HLV_REPLAY_DIRECTED(meet_verdict_pending_in_match)
`HLV_REPLAY_DIRECTED(chain_select_timing)
`HLV_REPLAY_DIRECTED(no_free_token)
`HLV_REPLAY_DIRECTED(verdict_without_token)
`HLV_REPLAY_DIRECTED(verdict_after_free)
`HLV_REPLAY_DIRECTED(slot_reuse_live_token)
`HLV_REPLAY_DIRECTED(disable_under_traffic)
`HLV_REPLAY_DIRECTED(refetch_only_under_traffic)
`HLV_REPLAY_DIRECTED(hold_both_threads)
`HLV_REPLAY_DIRECTED(reset_first_cycle)
`HLV_REPLAY_DIRECTED(rate_dispatch_issue_verdict)
`HLV_REPLAY_DIRECTED(latency_barrier)
`HLV_REPLAY_DIRECTED(latency_first_request)
`HLV_REPLAY_DIRECTED(rate_requests_one_thread)
`HLV_REPLAY_DIRECTED(rate_requests_two_threads)
`HLV_REPLAY_DIRECTED(apb_register_map)
`HLV_REPLAY_DIRECTED(apb_errors)
`HLV_REPLAY_DIRECTED(apb_errors_rw1c)
`HLV_REPLAY_DIRECTED(apb_clear)
`HLV_REPLAY_DIRECTED(apb_counter_hold)
`HLV_REPLAY_DIRECTED(barrier_full_window)
`HLV_REPLAY_DIRECTED(reset_clears_registers)
`HLV_REPLAY_DIRECTED(rate_requests_two_ranges)
`HLV_REPLAY_DIRECTED(meet_reuse_index_verdict_cycle)
`HLV_REPLAY_DIRECTED(murphi_ce1_reset_after_commit)
`HLV_REPLAY_DIRECTED(murphi_ce2_match_cycle_selection)
`HLV_REPLAY_DIRECTED(rate_requests_lower_part)
`HLV_REPLAY_DIRECTED(slots_thread1_alone)
`HLV_REPLAY_DIRECTED(rate_requests_lower_behind)
`HLV_REPLAY_DIRECTED(rate_requests_two_groups_behind)
`HLV_REPLAY_DIRECTED(barrier_tie_full_window)
`HLV_REPLAY_DIRECTED(flush_tie_full_window)
`HLV_REPLAY_DIRECTED(flush_tie_verdict_oldest)
`HLV_REPLAY_DIRECTED(verdict_other_wrap_had_token)
`HLV_REPLAY_DIRECTED(unordered_refetch_pair)
`HLV_REPLAY_DIRECTED(unordered_refetch_three)
`HLV_REPLAY_DIRECTED(unordered_refetch_circle)
`HLV_REPLAY_DIRECTED(unordered_barrier_kept)
`HLV_REPLAY_DIRECTED(unordered_barrier_kept_circle)
`HLV_REPLAY_DIRECTED(unordered_barrier_raising_tie)
`HLV_REPLAY_DIRECTED(barrier_tie_three_raising)
`HLV_REPLAY_DIRECTED(barrier_split_group_order)
`HLV_REPLAY_DIRECTED(barrier_split_sweep)
`HLV_REPLAY_DIRECTED(barrier_outside_window)
`HLV_REPLAY_DIRECTED(barrier_outside_past_youngest)
`HLV_REPLAY_DIRECTED(barrier_outside_no_barrier)
`HLV_REPLAY_DIRECTED(barrier_outside_other_thread)
`HLV_REPLAY_DIRECTED(barrier_outside_same_cycle)
`HLV_REPLAY_DIRECTED(refetch_window_first)
`HLV_REPLAY_DIRECTED(keep_needs_token)
`HLV_REPLAY_DIRECTED(no_token_no_barrier)
`HLV_REPLAY_DIRECTED(late_verdict_freed_token)

`undef HLV_REPLAY_DIRECTED
