// Directed tests of transfers that meet in one cycle

// A verdict frees token k while a dispatch reads a register that holds k
task automatic test_meet_verdict_and_dispatch();
  start_test("meet_verdict_and_dispatch");

  // L 0 holds token k, fifteen more loads take the rest
  dispatch_loads(0, 0, 16, 0);
  advance();
  expect_credit(0, 0, "all tokens live");
  put_issue(0, 0);
  advance();

  // v: correct verdict of L; m: Y reads L's register while k is freed
  put_verdict(0, 0, 0);
  advance();
  put_dispatch(0, 20, 20, 0, 0);
  advance();
  expect_credit(0, 0, "match cycle");

  // m+1: the only free token is k, taken by N; Z reads N
  put_dispatch(0, 21, 21, 1);
  put_dispatch(0, 22, 22, 0, 21);
  advance();
  expect_credit(0, 1, "k free");
  put_issue(0, 20);
  put_issue(0, 21);
  advance();
  expect_credit(0, 0, "k granted again");
  put_issue(0, 22);
  advance();

  // Mispredict N: Z is replayed, Y is not
  put_verdict(0, 21, 1);
  advance();
  drain();
  expect_never_shown(0, 20, "dispatch that met the free of k");
  expect_accepted_once(0, 22, "consumer of N");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("meet_verdict_and_dispatch");
endtask

// Two verdicts of one thread in one cycle, and a correct one beside them
task automatic test_meet_two_verdicts_one_cycle();
  start_test("meet_two_verdicts_one_cycle");
  put_dispatch(0, 140, 140, 1);
  put_dispatch(0, 141, 141, 0, 140);
  put_dispatch(0, 144, 144, 1);
  put_dispatch(0, 145, 145, 0, 144);
  advance();
  put_dispatch(0, 146, 146, 1);
  put_issue(0, 140);
  put_issue(0, 144);
  advance();
  put_issue(0, 141);
  put_issue(0, 145);
  put_issue(0, 146);
  advance();
  expect_credit(0, 13, "three tokens live");

  // Younger on port 0, older on port 2, a correct verdict between them
  put_verdict(0, 144, 1);
  put_verdict(0, 146, 0);
  put_verdict(0, 140, 1);
  advance();
  put_ready('1);
  advance();
  expect_barrier(0, 1, 140, "v+1, the older id");
  put_ready('1);
  advance();
  expect_credit(0, 16, "v+2, three tokens freed together");
  put_ready('1);
  advance();
  expect_shown(0, '{141, 145}, "v+3, the barrier's range and the next");
  drain();
  expect_counter(0, CntMispredicted, 2, "both mispredicts counted");
  expect_counter(0, CntCorrect, 1, "correct verdict counted");
  expect_counter(0, CntAccepted, 2, "accepted");
  finish_test("meet_two_verdicts_one_cycle");
endtask

// Two mispredicts of one thread in consecutive cycles, younger first
task automatic test_meet_two_mispredicts_consecutive();
  start_test("meet_two_mispredicts_consecutive");
  put_dispatch(0, 140, 140, 1);
  put_dispatch(0, 141, 141, 0, 140);
  put_dispatch(0, 144, 144, 1);
  put_dispatch(0, 145, 145, 0, 144);
  advance();
  put_issue(0, 140);
  put_issue(0, 144);
  advance();
  put_issue(0, 141);
  put_issue(0, 145);
  advance();
  put_verdict(0, 144, 1);
  put_ready('1);
  advance();
  put_verdict(0, 140, 1);
  put_ready('1);
  advance();
  expect_barrier(0, 1, 144, "v+1");
  put_ready('1);
  advance();
  expect_barrier(0, 1, 140, "v+2, the older id");
  put_ready('1);
  advance();
  expect_shown(0, '{145}, "v+3, first match");
  expect_credit(0, 16, "v+3");
  put_ready('1);
  advance();
  expect_shown(0, '{141}, "v+4, second match");
  put_ready('1);
  advance();
  expect_barrier(0, 1, 140, "v+5");
  put_ready('1);
  advance();
  expect_barrier(0, 0, 0, "v+6");
  drain();
  expect_counter(0, CntMispredicted, 2, "both mispredicts counted");
  expect_counter(0, CntBarrier, 5, "barrier cycles v+1 to v+5");
  finish_test("meet_two_mispredicts_consecutive");
endtask

// A dependent selected in the match cycle of its load's mispredict
task automatic test_meet_match_and_issue();
  start_test("meet_match_and_issue");
  put_dispatch(0, 50, 50, 1);
  put_dispatch(0, 51, 51, 0, 50);
  put_dispatch(0, 52, 52, 0, 50);
  advance();
  put_issue(0, 50);
  advance();
  put_issue(0, 51);
  advance();
  put_verdict(0, 50, 1);
  advance();

  // D 52 reads L directly and is selected in the match cycle
  put_issue(0, 52);
  advance();
  advance();
  put_ready('1);
  advance();
  expect_shown(0, '{51, 52}, "v+3");
  drain();
  expect_accepted_once(0, 52, "dependent selected in the match cycle");
  finish_test("meet_match_and_issue");
endtask

// A flush squashes a load in the cycle of its verdict, beside an older load's verdict
task automatic test_meet_flush_verdict_first();
  start_test("meet_flush_verdict_first");
  put_dispatch(0, 128, 128, 1);
  put_dispatch(0, 129, 129, 0, 128);
  put_dispatch(0, 130, 130, 1);
  put_dispatch(0, 131, 131, 0, 130);
  advance();
  put_issue(0, 128);
  put_issue(0, 130);
  advance();
  put_issue(0, 129);
  put_issue(0, 131);
  advance();
  put_flush(0, 130);
  put_verdict(0, 130, 1);
  put_verdict(0, 128, 1);
  advance();
  expect_credit(0, 14, "flush cycle");
  put_ready('1);
  advance();
  expect_barrier(0, 1, 128, "v+1, the squashed verdict raises nothing");
  expect_refetch(0, 0, 0, "v+1");
  expect_credit(0, 15, "v+1, the flush freed the squashed load's token");
  put_ready('1);
  advance();
  expect_credit(0, 16, "v+2");
  put_ready('1);
  advance();
  expect_shown(0, '{129}, "v+3");
  drain();
  expect_never_shown(0, 131, "consumer of the squashed load");
  expect_counter(0, CntMispredicted, 1, "only the older load counts");
  expect_counter(0, CntDroppedPending, 0, "no pending drop");
  expect_counter(0, CntDroppedFreed, 0, "no freed drop");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("meet_flush_verdict_first");
endtask

// A flush in the match cycle, of the load and then of its consumer only
task automatic test_meet_flush_verdict_match();
  start_test("meet_flush_verdict_match");
  put_dispatch(0, 150, 150, 1);
  put_dispatch(0, 151, 151, 0, 150);
  advance();
  put_issue(0, 150);
  advance();
  put_issue(0, 151);
  advance();
  put_verdict(0, 150, 1);
  advance();
  put_flush(0, 150);
  advance();
  expect_barrier(0, 1, 150, "match cycle");
  advance();
  expect_barrier(0, 0, 0, "after the flush of the barrier's load");
  expect_credit(0, 16, "token freed by the flush");
  advance_idle(6, '1);
  expect_counter(0, CntMispredicted, 0, "squashed in the match cycle, no count");
  expect_counter(0, CntDroppedFreed, 0, "no freed drop");
  expect_counter(0, CntDroppedPending, 0, "no pending drop");

  // Squash only the consumer in the match cycle
  put_dispatch(0, 160, 160, 1);
  put_dispatch(0, 161, 161, 0, 160);
  advance();
  put_issue(0, 160);
  advance();
  put_issue(0, 161);
  advance();
  put_verdict(0, 160, 1);
  advance();
  put_flush(0, 161);
  advance();
  expect_barrier(0, 1, 160, "match cycle");
  advance();
  expect_barrier(0, 0, 0, "m+1, the flush squashed the barrier's id");
  expect_credit(0, 16, "counted verdict freed the token");
  advance_idle(6, '1);
  expect_never_shown(0, 151, "squashed consumer");
  expect_never_shown(0, 161, "consumer squashed in the match cycle");
  expect_counter(0, CntMispredicted, 1, "second verdict counted");
  finish_test("meet_flush_verdict_match");
endtask

// Acceptance and issue report of one entry whose source is stale
task automatic test_meet_accept_and_issue();
  start_test("meet_accept_and_issue");
  put_dispatch(0, 170, 170, 1);
  put_dispatch(0, 171, 171, 0, 170);
  put_dispatch(0, 172, 172, 0, 171);
  advance();
  put_issue(0, 170);
  advance();
  put_issue(0, 171);
  advance();
  put_issue(0, 172);
  advance();
  put_verdict(0, 170, 1);
  advance();
  advance_idle(2);

  // v+3: accept A and X; X is selected again reading A's stale register
  put_ready('1);
  put_issue(0, 172);
  advance();
  expect_shown(0, '{171, 172}, "v+3");

  // A and X re-execute in order, reading clean registers
  advance_idle(1, '1);
  put_issue(0, 171);
  put_ready('1);
  advance();
  put_issue(0, 172);
  put_ready('1);
  advance();
  drain();
  expect_accepted_once(0, 171, "A");
  expect_accepted_once(0, 172, "X, its same-cycle selection void");
  expect_counter(0, CntAccepted, 2, "accepted");
  finish_test("meet_accept_and_issue");
endtask

// Acceptance of a producer and an issue report reading its destination
task automatic test_meet_accept_producer_and_reader();
  start_test("meet_accept_producer_and_reader");
  put_dispatch(0, 180, 180, 1);
  put_dispatch(0, 181, 181, 0, 180);
  put_dispatch(0, 182, 182, 0, 181);
  put_dispatch(0, 183, 183, 0, 181);
  advance();
  put_issue(0, 180);
  advance();
  put_issue(0, 181);
  advance();
  put_verdict(0, 180, 1);
  advance();
  advance_idle(2);

  // v+3: A accepted while B reads A's register
  put_ready('1);
  put_issue(0, 182);
  advance();
  expect_shown(0, '{181}, "v+3");

  // A re-executes, then C reads the clean register
  put_ready('1);
  advance();
  put_issue(0, 181);
  put_ready('1);
  advance();
  put_issue(0, 183);
  put_ready('1);
  advance();
  drain();
  expect_accepted_once(0, 181, "A");
  expect_accepted_once(0, 182, "B saw the stale bit at the start of the cycle");
  expect_never_shown(0, 183, "C read the destination after it was cleaned");
  finish_test("meet_accept_producer_and_reader");
endtask

// Acceptance and a match of the same entry
task automatic test_meet_accept_and_match();
  start_test("meet_accept_and_match");

  // X reads three loads
  put_dispatch(0, 190, 190, 1);
  put_dispatch(0, 191, 191, 1);
  put_dispatch(0, 192, 192, 1);
  put_dispatch(0, 193, 193, 0, 190, 191, 192);
  advance();
  put_issue(0, 190);
  put_issue(0, 191);
  put_issue(0, 192);
  advance();
  put_issue(0, 193);
  advance();

  // v1: mispredict 190; v1+2: mispredict 191, whose match meets X's acceptance
  put_verdict(0, 190, 1);
  advance();
  advance();
  put_verdict(0, 191, 1);
  advance();
  put_ready('1);
  advance();
  expect_shown(0, '{193}, "v1+3, the match cycle of 191");
  advance_idle(8, '1);

  // 192 mispredicts: X holds its bit but is neither issued nor pending
  put_verdict(0, 192, 1);
  advance();
  advance_idle(8, '1);
  check(times_shown(0, 193) == 1, $sformatf("X shown %0d times, expected once", times_shown(0, 193)));
  expect_counter(0, CntMispredicted, 3, "mispredicts");
  expect_counter(0, CntAccepted, 1, "accepted");
  expect_counter(0, CntRequested, 1, "requested");
  finish_test("meet_accept_and_match");
endtask

// Issue report in the cycle after its own dispatch, which rewrote a stale register
task automatic test_meet_issue_after_dispatch();
  start_test("meet_issue_after_dispatch");

  // Make p201 stale: L 200, A 201 issued, L mispredicts; then squash A
  put_dispatch(0, 200, 200, 1);
  put_dispatch(0, 201, 201, 0, 200);
  advance();
  put_issue(0, 200);
  advance();
  put_issue(0, 201);
  advance();
  put_verdict(0, 200, 1);
  advance();
  advance();
  put_flush(0, 201);
  advance();

  // d: N rewrites p201, R reads it in the same group; both issued the cycle after
  put_dispatch(0, 201, 201, 0);
  put_dispatch(0, 202, 202, 0, 201);
  advance();
  put_issue(0, 201);
  advance();
  put_issue(0, 202);
  advance();
  advance_idle(8, '1);
  expect_never_shown(0, 201, "N");
  expect_never_shown(0, 202, "R read the register as written by the dispatch");
  expect_register(RegErrors, 0, "issue after dispatch is no protocol error");
  finish_test("meet_issue_after_dispatch");
endtask

// A dispatch reallocates a register in the match cycle that marks it
task automatic test_meet_dispatch_wins_over_match();
  start_test("meet_dispatch_wins_over_match");

  // L 210, A 211 writes p150; A is squashed before L's verdict
  put_dispatch(0, 210, 210, 1);
  put_dispatch(0, 211, 150, 0, 210);
  advance();
  put_issue(0, 210);
  advance();
  put_issue(0, 211);
  advance();
  put_flush(0, 211);
  advance();
  put_verdict(0, 210, 1);
  advance();

  // m: D reuses ROB 211 and p150
  put_dispatch(0, 211, 150, 0);
  advance();
  put_dispatch(0, 212, 151, 0, 150);
  put_issue(0, 211);
  advance();
  put_issue(0, 212);
  advance();
  advance_idle(8, '1);
  expect_never_shown(0, 211, "D");
  expect_never_shown(0, 212, "reader of the reallocated register");
  check(slots_shown[0] == 0, "a request was shown");
  finish_test("meet_dispatch_wins_over_match");
endtask

// A token freed and a grant in one cycle, without and with a free token at the start
task automatic test_meet_token_freed_and_granted();
  start_test("meet_token_freed_and_granted");
  dispatch_loads(0, 0, 16, 0);
  issue_all(0, '{0, 1, 2});
  expect_credit(0, 0, "no token");

  // Case 1: credit 0 in the match cycle of a correct verdict
  put_verdict(0, 0, 0);
  advance();
  put_dispatch(0, 16, 16, 1);
  advance();
  expect_credit(0, 0, "match cycle");
  put_dispatch(0, 17, 17, 1);
  advance();
  expect_credit(0, 1, "freed token counted from the next cycle");
  advance();
  expect_credit(0, 0, "taken by 17");

  // Case 2: one free token at the start of the match cycle
  put_verdict(0, 1, 0);
  advance();
  put_verdict(0, 2, 0);
  advance();
  put_dispatch(0, 18, 18, 1);
  advance();
  expect_credit(0, 1, "one free at the start of the match cycle");
  put_dispatch(0, 19, 19, 1);
  advance();
  expect_credit(0, 1, "18 took the other token, the one freed before is counted now");
  advance();
  expect_credit(0, 0, "taken by 19");

  // 17, 18 and 19 hold tokens; 16 has none
  issue_all(0, '{16, 17, 18, 19});
  put_verdict(0, 17, 1);
  put_verdict(0, 18, 1);
  put_verdict(0, 19, 1);
  advance();
  advance();
  expect_refetch(0, 0, 0, "tokens found");
  put_verdict(0, 16, 1);
  advance();
  advance();
  expect_refetch(0, 1, 16, "load without token");
  drain();
  expect_counter(0, CntGranted, 19, "grants");
  expect_counter(0, CntNoToken, 1, "16 got no token");
  expect_counter(0, CntMispredicted, 3, "three counted");
  expect_counter(0, CntCorrect, 3, "three correct");
  expect_counter(0, CntRefetch, 1, "one refetch report");
  expect_register(RegErrors, error_bit(0, KindNoCredit), "ERR_NO_CREDIT");
  finish_test("meet_token_freed_and_granted");
endtask

// Acceptance of an entry that the flush of the same cycle squashes
task automatic test_meet_accept_and_flush();
  start_test("meet_accept_and_flush");
  put_dispatch(0, 220, 220, 1);
  put_dispatch(0, 221, 221, 0, 220);
  advance();
  put_issue(0, 220);
  advance();
  put_issue(0, 221);
  advance();
  put_verdict(0, 220, 1);
  advance();
  advance_idle(2);
  put_ready('1);
  put_flush(0, 221);
  advance();
  expect_shown(0, '{221}, "v+3");
  put_ready('1);
  advance();
  expect_shown(0, '{}, "f+1");
  expect_barrier(0, 0, 0, "f+1, the flush squashed the barrier's id");
  advance_idle(6, '1);
  check(times_shown(0, 221) == 1, "squashed entry shown again");
  expect_counter(0, CntAccepted, 1, "acceptance of a squashed entry still counted");
  finish_test("meet_accept_and_flush");
endtask

// Verdict and acceptance of the same load in one cycle
task automatic test_meet_verdict_and_accept();
  start_test("meet_verdict_and_accept");

  // L0 230, L 231 reads L0
  put_dispatch(0, 230, 230, 1);
  put_dispatch(0, 231, 231, 1, 230);
  advance();
  put_issue(0, 230);
  advance();
  put_issue(0, 231);
  advance();
  put_verdict(0, 230, 1);
  advance();
  advance_idle(2);

  // v+3: L accepted and its verdict presented
  put_ready('1);
  put_verdict(0, 231, 0);
  advance();
  expect_shown(0, '{231}, "v+3");
  advance();
  expect_credit(0, 15, "L's token stays live");

  // The replay's own verdict counts
  put_issue(0, 231);
  advance();
  put_verdict(0, 231, 0);
  advance();
  advance();
  advance();
  expect_credit(0, 16, "freed by the replay's verdict");
  drain();
  expect_counter(0, CntDroppedPending, 1, "dropped as pending");
  expect_counter(0, CntCorrect, 1, "replay's verdict");
  finish_test("meet_verdict_and_accept");
endtask

// Dispatch into an entry whose token is live, with no credit and with one
task automatic test_meet_dispatch_live_token();
  start_test("meet_dispatch_live_token");
  dispatch_loads(0, 0, 16, 0);
  advance();
  expect_credit(0, 0, "every token live");

  // d: predicted load P reuses index 0 with no credit
  put_dispatch(0, 256, 100, 1);
  advance();
  expect_credit(0, 0, "d");
  advance();
  expect_credit(0, 1, "old token of index 0 freed");
  expect_register(RegErrors, error_bit(0, KindNoCredit) | error_bit(0, KindOverwrite),
                  "no credit and overwrite");
  expect_credit(0, 1, "still one");

  // Q reuses index 1 with one free token at the start of the cycle
  put_dispatch(0, 257, 101, 1);
  advance();
  expect_credit(0, 1, "d2");
  advance();
  expect_credit(0, 1, "Q took the free token, index 1's token freed");
  issue_all(0, '{257});
  put_verdict(0, 257, 1);
  advance();
  advance();
  expect_refetch(0, 0, 0, "Q has a token");
  drain();
  expect_counter(0, CntGranted, 17, "grants");
  expect_counter(0, CntNoToken, 1, "P got no token");
  expect_counter(0, CntMispredicted, 1, "Q counted");
  finish_test("meet_dispatch_live_token");
endtask

// CTRL write and a dispatch in the same access cycle
task automatic test_meet_ctrl_write_and_dispatch();
  start_test("meet_ctrl_write_and_dispatch");
  put_bus(0, 1, RegCtrl, 32'h0);
  advance();
  put_bus(1, 1, RegCtrl, 32'h0);
  put_dispatch(0, 0, 0, 1);
  put_dispatch(0, 1, 1, 1);
  advance();
  check(seen.pready && !seen.pslverr, "CTRL write");
  expect_credit(0, 16, "access cycle");
  put_dispatch(0, 2, 2, 1);
  advance();
  expect_credit(0, 0, "disabled from the next cycle");
  expect_credit(1, 0, "disabled from the next cycle");
  advance();
  expect_register(RegStatus, 32'h0001_00E0, "STATUS shows the free tokens whatever the mode");
  expect_counter(0, CntGranted, 2, "the access cycle's credit applied");
  expect_counter(0, CntNoToken, 1, "the next cycle's load got none");
  expect_register(RegErrors, error_bit(0, KindNoCredit), "ERR_NO_CREDIT");
  finish_test("meet_ctrl_write_and_dispatch");
endtask

// A load marked pending by an older load's match, its own verdict in v or in m
task automatic test_meet_verdict_pending_in_match();
  start_test("meet_verdict_pending_in_match");

  // L0 70 and L 71 at an address from L0; both verdicts in one cycle
  put_dispatch(0, 70, 70, 1);
  put_dispatch(0, 71, 71, 1, 70);
  advance();
  put_issue(0, 70);
  advance();
  put_issue(0, 71);
  advance();
  put_verdict(0, 70, 1);
  put_verdict(0, 71, 0);
  advance();
  advance();
  advance();
  expect_credit(0, 16, "v+2, L marked in its own match cycle is counted and freed");
  put_ready('1);
  advance();
  expect_shown(0, '{71}, "v+3");

  // L's re-execution: no live token, the entry had one
  put_issue(0, 71);
  advance();
  put_verdict(0, 71, 1);
  advance();
  advance();
  expect_refetch(0, 0, 0, "dropped as freed, no refetch");

  // L0 80 and L 81; L's verdict in the match cycle of L0's
  put_dispatch(0, 80, 80, 1);
  put_dispatch(0, 81, 81, 1, 80);
  advance();
  put_issue(0, 80);
  advance();
  put_issue(0, 81);
  advance();
  put_verdict(0, 80, 1);
  advance();
  put_verdict(0, 81, 0);
  advance();
  advance();
  expect_credit(0, 15, "v+2, L0 freed");
  put_ready('1);
  advance();
  expect_shown(0, '{81}, "v+3");
  expect_credit(0, 15, "v+3, L pending at the start of its match keeps its token");
  put_issue(0, 81);
  advance();
  put_verdict(0, 81, 0);
  advance();
  advance();
  advance();
  expect_credit(0, 16, "freed by the re-execution's verdict");
  drain();
  expect_counter(0, CntCorrect, 2, "71 in its first match, 81 after its replay");
  expect_counter(0, CntMispredicted, 2, "70 and 80");
  expect_counter(0, CntDroppedPending, 1, "81 in the match cycle of 80");
  expect_counter(0, CntDroppedFreed, 1, "71 after its replay");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("meet_verdict_pending_in_match");
endtask
