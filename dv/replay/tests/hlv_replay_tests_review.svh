// Directed tests of the design review findings

// R1: a flush squashes a consumer before its load mispredicts, then a flush meets a verdict
task automatic test_r1_squashed_consumer();
  start_test("r1_squashed_consumer");

  // Load 19 and its consumer 20, both issued
  put_dispatch(0, 19, 19, 1);
  put_dispatch(0, 20, 20, 0, 19);
  advance();
  put_issue(0, 19);
  advance();
  put_issue(0, 20);
  advance();

  // Squash the consumer, then mispredict the load
  put_flush(0, 20);
  advance();
  put_verdict(0, 19, 1);
  advance();
  expect_barrier(0, 0, 0, "verdict cycle");
  advance_idle(1, '1);
  expect_barrier(0, 1, 19, "v+1");
  advance_idle(1, '1);
  expect_barrier(0, 1, 19, "v+2, match of v");
  expect_credit(0, 16, "v+2, token freed in the match cycle");
  advance_idle(1, '1);
  expect_barrier(0, 0, 0, "v+3, nothing pending");
  advance_idle(10, '1);
  expect_never_shown(0, 20, "squashed consumer");
  check(slots_shown[0] == 0, "a request was shown for thread 0");

  // Flush the load in its own match cycle
  put_dispatch(0, 30, 30, 1);
  put_dispatch(0, 31, 31, 0, 30);
  advance();
  put_issue(0, 30);
  advance();
  put_issue(0, 31);
  advance();
  put_verdict(0, 30, 1);
  advance();
  put_flush(0, 30);
  advance();
  expect_barrier(0, 1, 30, "match cycle of the squashed load");
  expect_credit(0, 15, "match cycle");
  advance();
  expect_barrier(0, 0, 0, "after the flush of the barrier's load");
  expect_credit(0, 16, "token freed once by the flush");

  // Take every token again: a second free would show as a 17th
  for (int group = 0; group < 4; group++) begin
    for (int i = 0; i < 4; i++) put_dispatch(0, 40 + 4 * group + i, 40 + 4 * group + i, 1);
    advance();
    expect_credit(0, 16 - 4 * group, "grant round");
  end
  advance();
  expect_credit(0, 0, "after sixteen grants");
  advance_idle(8, '1);
  expect_never_shown(0, 31, "consumer of the squashed load");
  expect_counter(0, CntMispredicted, 1, "only the first verdict counts");
  expect_counter(0, CntDroppedPending, 0, "no pending drop");
  expect_counter(0, CntDroppedFreed, 0, "squashed verdict has no count");
  expect_counter(0, CntGranted, 18, "grants");
  expect_counter(0, CntNoToken, 0, "no load without token");
  expect_counter(0, CntRequested, 0, "no request");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("r1_squashed_consumer");
endtask

// R2: a store and a forwarding load after a mispredict. The engine replays
// only the register dependents (A and S). Flushing the loads that took the
// replayed store's data is the core's part (rule C6) and is done here by hand.
task automatic test_r2_replayed_store();
  start_test("r2_replayed_store");

  // L 60 predicted, A = L + 1, store S of A, load Y forwarded from S, Z = Y + x
  put_dispatch(0, 60, 60, 1);
  put_dispatch(0, 61, 61, 0, 60);
  put_dispatch(0, 62, -1, 0, 61, 5);
  put_dispatch(0, 63, 63, 0, 6);
  advance();
  put_dispatch(0, 64, 64, 0, 63, 7);
  put_issue(0, 60);
  advance();
  put_issue(0, 61);
  put_issue(0, 63);
  advance();
  put_issue(0, 62);
  put_issue(0, 64);
  advance();

  // Mispredict L
  put_verdict(0, 60, 1);
  advance();
  advance_idle(2);
  expect_barrier(0, 1, 60, "v+2");

  // v+3: exactly A and S, accepted
  put_ready('1);
  advance();
  expect_shown(0, '{61, 62}, "v+3");

  // Core: the replayed store flushes the forwarded load Y and everything younger
  put_flush(0, 63);
  put_ready('1);
  advance();
  expect_barrier(0, 1, 60, "v+4, pending at the start of v+3");
  advance_idle(1, '1);
  expect_barrier(0, 0, 0, "v+5");

  // Re-execute A and S
  put_issue(0, 61);
  advance();
  put_issue(0, 62);
  advance();
  advance_idle(8, '1);
  expect_never_shown(0, 63, "forwarded load");
  expect_never_shown(0, 64, "consumer of the forwarded load");
  expect_accepted_once(0, 61, "A");
  expect_accepted_once(0, 62, "S");
  expect_counter(0, CntAccepted, 2, "accepted");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("r2_replayed_store");
endtask

// R3: a correct verdict of a load that is pending is dropped and its token stays live
task automatic test_r3_pending_load_verdict();
  start_test("r3_pending_load_verdict");

  // L0 40 predicted, A = f(L0), L 42 predicted at address A, X = f(L)
  put_dispatch(0, 40, 40, 1);
  put_dispatch(0, 41, 41, 0, 40);
  put_dispatch(0, 42, 42, 1, 41);
  put_dispatch(0, 43, 43, 0, 42);
  advance();
  expect_credit(0, 16, "dispatch cycle");
  put_issue(0, 40);
  advance();
  expect_credit(0, 14, "after two grants");
  put_issue(0, 41);
  advance();
  put_issue(0, 42);
  advance();
  put_issue(0, 43);
  advance();

  // Mispredict L0, then L's wrong-address execution happens to be correct
  put_verdict(0, 40, 1);
  advance();
  advance();
  put_verdict(0, 42, 0);
  advance();
  expect_credit(0, 15, "v0+2, L0 freed");
  advance();
  expect_shown(0, '{41, 42, 43}, "v0+3");
  advance();
  expect_credit(0, 15, "v0+4, L's token still live");

  // v0+5: accept A, L and X
  put_ready('1);
  advance();
  expect_shown(0, '{41, 42, 43}, "v0+5");
  expect_credit(0, 15, "v0+5");

  // Re-execute A, L and X; L's own verdict is now a mispredict
  put_issue(0, 41);
  advance();
  put_issue(0, 42);
  advance();
  put_issue(0, 43);
  advance();
  put_verdict(0, 42, 1);
  advance();
  advance();
  expect_barrier(0, 1, 42, "v1+1");
  advance();
  expect_credit(0, 16, "v1+2, L's token freed by its counted verdict");
  put_ready('1);
  advance();
  expect_shown(0, '{43}, "v1+3, X marked by L's own token");
  drain();
  check(times_accepted(0, 43) == 2, $sformatf("X accepted %0d times, expected 2",
                                              times_accepted(0, 43)));
  expect_counter(0, CntMispredicted, 2, "L0 and L counted");
  expect_counter(0, CntCorrect, 0, "the chance match is not counted");
  expect_counter(0, CntDroppedPending, 1, "dropped as pending");
  expect_counter(0, CntDroppedFreed, 0, "nothing dropped as freed");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("r3_pending_load_verdict");
endtask

// R4: reset alone in mid-replay. Flushing and refetching while ready_o is
// low is the core's part (rule C8); here every transfer in reset must be lost.
task automatic test_r4_reset_mid_replay();
  int unsigned shown_before;
  logic [47:0] value;
  start_test("r4_reset_mid_replay");

  // One mispredicted load with a consumer in each thread, and a live token
  put_dispatch(0, 10, 10, 1);
  put_dispatch(0, 11, 11, 0, 10);
  put_dispatch(0, 12, 12, 1);
  put_dispatch(1, 10, 210, 1);
  advance();
  put_dispatch(1, 11, 211, 0, 210);
  put_issue(0, 10);
  put_issue(0, 12);
  put_issue(1, 10);
  advance();
  put_issue(0, 11);
  put_issue(1, 11);
  advance();
  put_verdict(0, 10, 1);
  put_verdict(1, 10, 1);
  advance();
  advance_idle(3);
  expect_shown(0, '{11}, "v+3 thread 0");
  expect_shown(1, '{11}, "v+3 thread 1");
  expect_barrier(0, 1, 10, "before reset");

  // Reset for three cycles with a transfer on every port
  shown_before = slots_shown[0] + slots_shown[1];
  for (int i = 0; i < 3; i++) begin
    stim.rst_n = 0;
    put_dispatch(0, 100 + i, 100 + i, 1);
    put_issue(0, 11);
    put_verdict(0, 12, 1);
    put_flush(1, 0);
    put_ready('1);
    put_bus(i > 0, 1, RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
    advance();
    check(!seen.ready, "ready_o high in reset");
    check(seen.credit[0] == 0 && seen.credit[1] == 0, "credit in reset");
    check(shown_all() == 0, "request in reset");
    check(!seen.barrier[0].valid && !seen.barrier[1].valid, "barrier in reset");
    check(!seen.refetch[0].valid && !seen.refetch[1].valid, "refetch report in reset");
    check(!seen.pready, "pready_o high in reset");
  end

  // First cycle with rst_ni high: ready_o still low, every transfer ignored
  put_dispatch(0, 104, 104, 1);
  put_verdict(0, 12, 1);
  put_bus(1, 1, RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
  advance();
  check(!seen.ready, "ready_o high in the cycle reset is released");

  // First ready cycle: the held APB write completes now
  put_bus(1, 1, RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
  advance();
  check(seen.ready, "ready_o low after reset");
  check(seen.pready && !seen.pslverr, "held APB write not completed in the first ready cycle");
  expect_credit(0, 16, "after reset");
  expect_credit(1, 16, "after reset");
  expect_barrier(0, 0, 0, "after reset");
  expect_barrier(1, 0, 0, "after reset");
  expect_refetch(0, 0, 0, "verdict in reset");
  advance();
  expect_credit(0, 0, "refetch-only written in the first ready cycle");
  expect_credit(1, 0, "refetch-only written in the first ready cycle");
  write_register(RegCtrl, ReplayCtrlEnable);
  advance_idle(8, '1);
  expect_credit(0, 16, "enabled again");
  check(slots_shown[0] + slots_shown[1] == shown_before, "a request shown after reset");
  for (int thread = 0; thread < 2; thread++) begin
    for (int index = 0; index < NumCounters; index++) begin
      read_counter(thread[0], index, value);
      check(value == 0, $sformatf("counter %0d of T%0d is %0d after reset", index, thread, value));
    end
  end
  expect_register(RegCtrl, ReplayCtrlEnable, "CTRL after reset");
  expect_register(RegErrors, 0, "ERRORS after reset");

  // The dispatches made in reset were not taken
  put_issue(0, 100);
  advance();
  expect_register(RegErrors, error_bit(0, KindIssue), "issue of a dispatch made in reset");

  // Stale state is gone: a reader of the old consumer's register stays clean
  put_dispatch(0, 20, 20, 0, 11);
  advance();
  put_issue(0, 20);
  advance();
  advance_idle(8, '1);
  expect_never_shown(0, 20, "reader of a register stale before reset");
  expect_counter(0, CntGranted, 0, "no grant since reset");
  finish_test("r4_reset_mid_replay");
endtask

// R5: acceptance and issue report of one entry in one cycle. That the
// execution is void and that L commits after its verdict is the core's part
// (rules C2 and C3); the engine must not count the entry as issued.
task automatic test_r5_accept_wins_over_issue();
  start_test("r5_accept_wins_over_issue");

  // Loads 70 and 71, X reads both
  put_dispatch(0, 70, 70, 1);
  put_dispatch(0, 71, 71, 1);
  put_dispatch(0, 72, 72, 0, 70, 71);
  advance();
  put_issue(0, 70);
  put_issue(0, 71);
  advance();
  put_issue(0, 72);
  advance();

  // Mispredict 70; at v+3 accept X and select it again in the same cycle
  put_verdict(0, 70, 1);
  advance();
  advance_idle(2);
  put_ready('1);
  put_issue(0, 72);
  advance();
  expect_shown(0, '{72}, "v+3");

  // Mispredict 71: X holds its bit but is not issued
  advance_idle(3, '1);
  put_verdict(0, 71, 1);
  put_ready('1);
  advance();
  advance_idle(1, '1);
  expect_barrier(0, 1, 71, "v+1 of the second verdict");
  advance_idle(1, '1);
  advance_idle(1, '1);
  expect_barrier(0, 0, 0, "v+3 of the second verdict, nothing pending");
  advance_idle(8, '1);
  expect_accepted_once(0, 72, "X");
  check(times_shown(0, 72) == 1, $sformatf("X shown %0d times, expected once", times_shown(0, 72)));
  expect_counter(0, CntMispredicted, 2, "both verdicts counted");
  expect_counter(0, CntAccepted, 1, "one acceptance");
  finish_test("r5_accept_wins_over_issue");
endtask

// R6: a consumer of a consumer selected in the match cycle
task automatic test_r6_select_in_match_cycle();
  start_test("r6_select_in_match_cycle");
  put_dispatch(0, 80, 80, 1);
  put_dispatch(0, 81, 81, 0, 80);
  put_dispatch(0, 82, 82, 0, 81);
  advance();
  put_issue(0, 80);
  advance();
  put_issue(0, 81);
  advance();

  // Verdict in v, B selected in the match cycle v+1
  put_verdict(0, 80, 1);
  advance();
  put_issue(0, 82);
  advance();
  advance();
  put_ready('1);
  advance();
  expect_shown(0, '{81, 82}, "v+3");
  drain();
  expect_accepted_once(0, 81, "A");
  expect_accepted_once(0, 82, "B");
  expect_counter(0, CntAccepted, 2, "accepted");
  finish_test("r6_select_in_match_cycle");
endtask

// R7: the credit of a cycle counts the grants of the cycle before
task automatic test_r7_credit_after_grants();
  start_test("r7_credit_after_grants");
  for (int group = 0; group < 4; group++) begin
    for (int i = 0; i < 4; i++) put_dispatch(0, 4 * group + i, 4 * group + i, 1);
    advance();
    expect_credit(0, 16 - 4 * group, $sformatf("grant round %0d", group));
    expect_credit(1, 16, "other thread");
  end
  advance();
  expect_credit(0, 0, "after sixteen grants");
  advance();
  expect_credit(0, 0, "no token is freed");
  expect_register(RegStatus, 32'h0001_0000, "STATUS with thread 0 out of tokens");
  expect_counter(0, CntGranted, 16, "grants");
  expect_counter(0, CntNoToken, 0, "every load got a token");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("r7_credit_after_grants");
endtask

// R8: dependence through registers, and nothing else, is replayed
task automatic test_r8_dependence_through_registers();
  start_test("r8_dependence_through_registers");

  // L0 90, A computes L's address, L 92 predicted, X reads L, W is independent
  put_dispatch(0, 90, 90, 1);
  put_dispatch(0, 91, 91, 0, 90);
  put_dispatch(0, 92, 92, 1, 91);
  put_dispatch(0, 93, 93, 0, 92);
  advance();
  put_dispatch(0, 94, 94, 0, 300, 301);
  put_issue(0, 90);
  advance();
  put_issue(0, 91);
  put_issue(0, 94);
  advance();
  put_issue(0, 92);
  advance();
  put_issue(0, 93);
  advance();
  put_verdict(0, 90, 1);
  advance();
  advance_idle(2);
  put_ready('1);
  advance();
  expect_shown(0, '{91, 92, 93}, "v+3");
  drain();
  expect_never_shown(0, 94, "independent instruction");
  expect_accepted_once(0, 91, "A");
  expect_accepted_once(0, 92, "L");
  expect_accepted_once(0, 93, "X");
  finish_test("r8_dependence_through_registers");
endtask

// R9: both threads shown every cycle while the core holds the slots
task automatic test_r9_threads_take_turns();
  int robs[$];
  int unsigned three_side;
  int unsigned last_three_side;
  start_test("r9_threads_take_turns");

  // A load and eight consumers in each thread
  for (int thread = 0; thread < 2; thread++) begin
    put_dispatch(thread[0], 0, 256 * thread, 1);
    for (int i = 1; i <= 8; i++) begin
      if (dispatch_used == NumDispatch) advance();
      put_dispatch(thread[0], i, 256 * thread + i, 0, 256 * thread);
    end
  end
  advance();
  for (int thread = 0; thread < 2; thread++) begin
    robs.delete();
    for (int i = 0; i <= 8; i++) robs.push_back(i);
    issue_all(thread[0], robs);
  end
  put_verdict(0, 0, 1);
  put_verdict(1, 0, 1);
  advance();
  advance_idle(2);

  // Hold the slots for twelve cycles
  last_three_side = 2;
  for (int cycle = 0; cycle < 12; cycle++) begin
    advance();
    check(shown_of(0) >= 1 && shown_of(1) >= 1,
          $sformatf("held cycle %0d: T0 shows %0d, T1 shows %0d", cycle, shown_of(0), shown_of(1)));
    check(shown_all() == 4, $sformatf("held cycle %0d: %0d slots valid", cycle, shown_all()));
    three_side = shown_of(0) == 3 ? 0 : 1;
    check(last_three_side == 2 || three_side != last_three_side,
          $sformatf("held cycle %0d: priority did not alternate", cycle));
    last_three_side = three_side;
  end

  // Release: every consumer accepted exactly once
  drain();
  for (int thread = 0; thread < 2; thread++) begin
    for (int i = 1; i <= 8; i++) expect_accepted_once(thread[0], i, "consumer");
    expect_counter(thread[0], CntAccepted, 8, "accepted");
    expect_counter(thread[0], CntRequested, slots_shown[thread], "requested matches the slots");
  end
  finish_test("r9_threads_take_turns");
endtask

// R10: a producer older than the barrier group's wrap is shown before its consumers
task automatic test_r10_oldest_first_after_wrap();
  start_test("r10_oldest_first_after_wrap");

  // L 249, A 250, consumers of A at 258, 262 and 266 (index 2, 6, 10 after the wrap)
  put_dispatch(0, 249, 249, 1);
  put_dispatch(0, 250, 250, 0, 249);
  put_dispatch(0, 258, 258, 0, 250);
  put_dispatch(0, 262, 262, 0, 250);
  advance();
  put_dispatch(0, 266, 266, 0, 250);
  put_issue(0, 249);
  advance();
  put_issue(0, 250);
  advance();
  put_issue(0, 258);
  put_issue(0, 262);
  put_issue(0, 266);
  advance();
  put_verdict(0, 249, 1);
  advance();
  advance_idle(2);

  // v+3: A from the barrier's range and the consumers from the next; accept the consumers
  put_accept(0, '{258, 262, 266});
  advance();
  expect_shown(0, '{250, 258, 262, 266}, "v+3");

  // v+4: the consumers are selected again and read A's stale result
  put_issue(0, 258);
  put_issue(0, 262);
  put_issue(0, 266);
  advance();
  expect_shown(0, '{}, "v+4, every pending entry shown in v+3");
  advance();
  expect_shown(0, '{250}, "v+5, the producer");
  put_accept(0, '{258, 262, 266});
  advance();
  expect_shown(0, '{258, 262, 266}, "v+6, consumers pending again");

  // v+7: again; the producer is shown and accepted
  put_issue(0, 258);
  put_issue(0, 262);
  put_issue(0, 266);
  put_accept(0, '{250});
  advance();
  expect_shown(0, '{250}, "v+7, the producer");
  expect_barrier(0, 1, 249, "v+7");
  drain();
  expect_accepted_once(0, 250, "A");
  check(times_accepted(0, 258) == 3, $sformatf("first consumer accepted %0d times, expected 3",
                                               times_accepted(0, 258)));
  finish_test("r10_oldest_first_after_wrap");
endtask

// R11: dispatch bypass within a group and from the previous group, and an
// issue report in the cycle after its own dispatch
task automatic test_r11_dispatch_bypass();
  start_test("r11_dispatch_bypass");
  put_dispatch(0, 100, 100, 1);
  put_dispatch(0, 101, 101, 0, 100);
  advance();
  put_dispatch(0, 102, 102, 0, 101);
  put_issue(0, 100);
  put_issue(0, 101);
  advance();
  put_dispatch(0, 103, 103, 0, 102);
  put_issue(0, 102);
  advance();
  put_issue(0, 103);
  advance();
  put_verdict(0, 100, 1);
  advance();
  advance_idle(2);
  put_ready('1);
  advance();
  expect_shown(0, '{101, 102, 103}, "v+3");
  drain();
  expect_register(RegErrors, 0, "issue after dispatch is no protocol error");
  finish_test("r11_dispatch_bypass");
endtask

// R12: an eliminated move is dispatched without destination; the core's part
// is to report no destination (rule C7), the engine's is to leave p111 alone
task automatic test_r12_no_destination();
  start_test("r12_no_destination");
  put_dispatch(0, 110, 110, 1);
  put_dispatch(0, 111, 111, 0, 110);
  advance();
  put_issue(0, 110);
  advance();
  put_issue(0, 111);
  advance();
  put_verdict(0, 110, 1);
  advance();
  advance();

  // v+2: the move reads p111 and names it in its unused destination field
  put_dispatch(0, 112, -1, 0, 111);
  stim.dispatch[0].dst = preg_id_t'(111);
  advance();
  put_dispatch(0, 113, 113, 0, 111);
  advance();
  put_issue(0, 113);
  advance();
  advance_idle(6);
  drain();
  expect_accepted_once(0, 111, "A");
  expect_accepted_once(0, 113, "reader of the stale register");
  expect_never_shown(0, 112, "eliminated move");
  finish_test("r12_no_destination");
endtask

// R13: a verdict for every execution; the core compares values itself and
// drives the port, and correct verdicts free tokens
task automatic test_r13_verdict_every_execution();
  int robs[$];
  start_test("r13_verdict_every_execution");
  dispatch_loads(0, 0, 16, 0);
  expect_credit(0, 4, "last grant round");
  for (int i = 0; i < 16; i++) robs.push_back(i);
  issue_all(0, robs);
  expect_credit(0, 0, "every token granted");

  // Correct verdicts, three a cycle, each freeing its token in the match cycle
  for (int round = 0; round < 6; round++) begin
    for (int i = 3 * round; i < 3 * round + 3 && i < 16; i++) put_verdict(0, i, 0);
    advance();
    expect_credit(0, round < 2 ? 0 : 3 * (round - 1), $sformatf("verdict round %0d", round));
  end
  advance();
  expect_credit(0, 15, "two cycles after the fifth round");
  advance();
  expect_credit(0, 16, "two cycles after the last verdict");

  // Two mispredicts in one cycle, both counted
  put_dispatch(0, 20, 20, 1);
  put_dispatch(0, 21, 21, 1);
  put_dispatch(0, 22, 22, 0, 20);
  put_dispatch(0, 23, 23, 0, 21);
  advance();
  issue_all(0, '{20, 21, 22, 23});
  put_verdict(0, 21, 1);
  put_verdict(0, 20, 1);
  advance();
  advance();
  expect_barrier(0, 1, 20, "v+1");
  drain();
  expect_accepted_once(0, 22, "consumer of 20");
  expect_accepted_once(0, 23, "consumer of 21");
  expect_counter(0, CntCorrect, 16, "correct verdicts");
  expect_counter(0, CntMispredicted, 2, "mispredicts");
  expect_counter(0, CntGranted, 18, "grants");
  finish_test("r13_verdict_every_execution");
endtask

// R14: a request of an entry squashed in the flush cycle is withdrawn in the next
task automatic test_r14_request_withdrawn_after_flush();
  start_test("r14_request_withdrawn_after_flush");
  put_dispatch(0, 120, 120, 1);
  for (int i = 121; i <= 125; i++) begin
    if (dispatch_used == NumDispatch) advance();
    put_dispatch(0, i, i, 0, 120);
  end
  advance();
  put_issue(0, 120);
  advance();
  issue_all(0, '{121, 122, 123, 124, 125});
  put_verdict(0, 120, 1);
  advance();
  advance_idle(2);
  advance();
  expect_shown(0, '{121, 122, 123, 124}, "v+3, held");
  advance();
  expect_shown(0, '{121, 122, 123, 124}, "v+4, held");

  // f = v+5: the core ignores the slots of the squashed entries
  put_flush(0, 121);
  advance();
  expect_shown(0, '{121, 122, 123, 124}, "flush cycle");
  advance();
  expect_shown(0, '{}, "f+1");
  expect_barrier(0, 0, 0, "f+1, the flush squashed the barrier's id");
  advance();
  expect_shown(0, '{}, "f+2");
  advance_idle(6, '1);
  check(slots_shown[0] == 12, $sformatf("%0d slots shown, expected 12", slots_shown[0]));
  expect_counter(0, CntAccepted, 0, "no acceptance");
  expect_counter(0, CntRequested, 12, "requested");
  finish_test("r14_request_withdrawn_after_flush");
endtask
