// Directed tests of chains, tokens, flushes, modes, backpressure and reset

// Dependents selected before, in and after the verdict and match cycles
task automatic test_chain_select_timing();
  start_test("chain_select_timing");

  // L 130; A reads L; B1-B5 read A; D1-D5 read L
  put_dispatch(0, 130, 130, 1);
  put_dispatch(0, 131, 131, 0, 130);
  for (int i = 0; i < 5; i++) begin
    if (dispatch_used == NumDispatch) advance();
    put_dispatch(0, 132 + i, 132 + i, 0, 131);
  end
  for (int i = 0; i < 5; i++) begin
    if (dispatch_used == NumDispatch) advance();
    put_dispatch(0, 137 + i, 137 + i, 0, 130);
  end
  advance();
  put_issue(0, 130);
  advance();
  put_issue(0, 131);
  advance();
  advance();

  // v-1, v, m = v+1, m+1, m+2: one B and one D each
  for (int step = 0; step < 5; step++) begin
    put_issue(0, 132 + step);
    put_issue(0, 137 + step);
    if (step == 1) put_verdict(0, 130, 1);
    advance();
  end
  advance_idle(6);
  drain();
  expect_accepted_once(0, 131, "A, issued before the verdict");
  for (int step = 0; step < 5; step++)
    expect_accepted_once(0, 132 + step, $sformatf("B%0d, through A's register", step + 1));
  for (int step = 0; step < 3; step++)
    expect_accepted_once(0, 137 + step, $sformatf("D%0d, selected up to the match cycle", step + 1));
  expect_never_shown(0, 140, "D4, selected after the match, read the actual value");
  expect_never_shown(0, 141, "D5, selected after the match, read the actual value");
  expect_counter(0, CntAccepted, 9, "accepted");
  finish_test("chain_select_timing");
endtask

// Sixteen predicted loads in flight, the seventeenth gets no token
task automatic test_no_free_token();
  start_test("no_free_token");
  dispatch_loads(0, 0, 16, 0);
  put_dispatch(0, 16, 16, 1);
  advance();
  expect_credit(0, 0, "seventeenth load");
  expect_credit(1, 16, "other thread");
  advance();
  expect_register(RegErrors, error_bit(0, KindNoCredit), "ERR_NO_CREDIT of thread 0 only");
  put_issue(0, 16);
  advance();

  // Its mispredict gives a refetch report and, finding no token, raises no barrier
  put_verdict(0, 16, 1);
  advance();
  expect_barrier(0, 0, 0, "v");
  advance();
  expect_refetch(0, 1, 16, "v+1");
  expect_barrier(0, 0, 0, "v+1");
  advance();
  expect_refetch(0, 0, 0, "v+2");
  expect_barrier(0, 0, 0, "v+2");
  advance();
  expect_barrier(0, 0, 0, "v+3");
  expect_credit(0, 0, "no token freed");
  expect_counter(0, CntGranted, 16, "grants");
  expect_counter(0, CntNoToken, 1, "no token");
  expect_counter(0, CntRefetch, 1, "refetch report");
  expect_counter(0, CntMispredicted, 0, "not counted as a mispredict");
  expect_counter(0, CntBarrier, 0, "no barrier cycle");
  expect_counter(0, CntErrors, 1, "one protocol error");
  expect_counter(1, CntErrors, 0, "other thread");
  expect_register(RegErrors, error_bit(0, KindNoCredit), "no ERR_VERDICT for a predicted load");
  finish_test("no_free_token");
endtask

// Verdicts of entries that never had a token
task automatic test_verdict_without_token();
  start_test("verdict_without_token");
  put_dispatch(0, 30, 30, 0);
  put_dispatch(0, 33, 33, 0);
  put_dispatch(0, 35, 35, 0);
  advance();
  issue_all(0, '{30, 33, 35});

  // Mispredict of a load dispatched without predicted
  put_verdict(0, 30, 1);
  advance();
  advance();
  expect_refetch(0, 1, 30, "not predicted");
  expect_barrier(0, 0, 0, "no token, no barrier");
  advance();
  expect_barrier(0, 0, 0, "no token, nothing kept");
  expect_refetch(0, 0, 0, "one cycle only");
  expect_register(RegErrors, error_bit(0, KindVerdict), "ERR_VERDICT");
  write_register(RegErrors, '1);
  expect_register(RegErrors, 0, "cleared");

  // Correct verdict of it: ignored, still an error
  put_verdict(0, 30, 0);
  advance();
  advance();
  expect_refetch(0, 0, 0, "correct verdict");
  expect_register(RegErrors, error_bit(0, KindVerdict), "ERR_VERDICT of a correct verdict");

  // Mispredict of an entry never dispatched, in thread 1
  put_verdict(1, 77, 1);
  advance();
  advance();
  expect_refetch(1, 1, 77, "invalid entry");
  expect_barrier(1, 0, 0, "invalid entry, no barrier");
  expect_refetch(0, 0, 0, "other thread");
  expect_register(RegErrors, error_bit(0, KindVerdict) | error_bit(1, KindVerdict),
                  "ERR_VERDICT of thread 1");

  // Two in one cycle: the report names the older
  put_verdict(0, 35, 1);
  put_verdict(0, 33, 1);
  advance();
  advance();
  expect_refetch(0, 1, 33, "oldest of two");
  expect_barrier(0, 0, 0, "two without a token, no barrier");

  // Wrong wrap bit
  put_verdict(0, 256 + 30, 1);
  advance();
  advance();
  expect_refetch(0, 1, 256 + 30, "other wrap bit");
  expect_barrier(0, 0, 0, "other wrap bit, no barrier");

  // A flush in v+1 does not withdraw the report
  put_verdict(0, 30, 1);
  advance();
  put_flush(0, 30);
  advance();
  expect_refetch(0, 1, 30, "flush in v+1");
  advance_idle(4);
  expect_counter(0, CntRefetch, 4, "refetch reports of thread 0");
  expect_counter(1, CntRefetch, 1, "refetch reports of thread 1");
  expect_counter(0, CntMispredicted, 0, "nothing counted");
  expect_counter(0, CntCorrect, 0, "nothing counted");
  expect_counter(0, CntBarrier, 0, "no barrier cycle");
  expect_counter(1, CntBarrier, 0, "no barrier cycle");
  finish_test("verdict_without_token");
endtask

// A slot reused while its token is live: freed with its column clear
task automatic test_slot_reuse_live_token();
  start_test("slot_reuse_live_token");

  // L 5 with consumer X 6, fifteen more loads take every other token
  put_dispatch(0, 5, 5, 1);
  put_dispatch(0, 6, 6, 0, 5);
  advance();
  dispatch_loads(0, 7, 15, 7);
  advance();
  expect_credit(0, 0, "every token live");
  put_issue(0, 5);
  advance();
  put_issue(0, 6);
  advance();

  // Q reuses index 5; L's token is freed
  put_dispatch(0, 256 + 5, 40, 0);
  advance();
  expect_credit(0, 0, "reuse cycle");
  advance();
  expect_credit(0, 1, "credit returns");
  expect_register(RegErrors, error_bit(0, KindOverwrite), "ERR_OVERWRITE");

  // N takes the only free token, the one L held; Z reads N
  put_dispatch(0, 41, 41, 1);
  put_dispatch(0, 42, 42, 0, 41);
  advance();
  put_issue(0, 41);
  advance();
  put_issue(0, 42);
  advance();
  put_verdict(0, 41, 1);
  advance();
  drain();
  expect_accepted_once(0, 42, "consumer of N");
  expect_never_shown(0, 6, "X lost L's bit at the overwrite");
  expect_counter(0, CntGranted, 17, "grants");
  expect_counter(0, CntMispredicted, 1, "N counted");
  finish_test("slot_reuse_live_token");
endtask

// The engine disabled under traffic, then enabled again
task automatic test_disable_under_traffic();
  start_test("disable_under_traffic");
  put_dispatch(0, 0, 0, 1);
  put_dispatch(0, 1, 1, 1);
  put_dispatch(0, 2, 2, 0, 1);
  put_dispatch(1, 0, 300, 1);
  advance();
  put_issue(0, 0);
  put_issue(0, 1);
  put_issue(1, 0);
  advance();
  put_issue(0, 2);
  advance();

  // Disable: credits 0 from the cycle after the access
  put_bus(0, 1, RegCtrl, 32'h0);
  advance();
  put_bus(1, 1, RegCtrl, 32'h0);
  advance();
  expect_credit(0, 14, "access cycle");
  advance();
  expect_credit(0, 0, "disabled");
  expect_credit(1, 0, "disabled");
  expect_register(RegStatus, 32'h0000_F0E0, "STATUS keeps the free counts");

  // Granted tokens finish: a correct verdict and a mispredict with a replay
  put_verdict(0, 0, 0);
  put_verdict(1, 0, 0);
  advance();
  put_verdict(0, 1, 1);
  advance();
  advance();
  expect_barrier(0, 1, 1, "replay while disabled");
  drain();
  expect_accepted_once(0, 2, "consumer replayed while disabled");
  expect_credit(0, 0, "still disabled");
  expect_register(RegStatus, 32'h0001_0100, "every token free");

  // A predicted load while disabled gets no token and is a protocol error
  put_dispatch(0, 3, 3, 1);
  advance();
  put_issue(0, 3);
  advance();
  put_verdict(0, 3, 1);
  advance();
  advance();
  expect_refetch(0, 1, 3, "load without token");

  // Enable again
  write_register(RegCtrl, ReplayCtrlEnable);
  advance();
  expect_credit(0, 16, "enabled");
  expect_credit(1, 16, "enabled");
  drain();
  expect_counter(0, CntCorrect, 1, "correct while disabled");
  expect_counter(0, CntMispredicted, 1, "mispredict while disabled");
  expect_counter(1, CntCorrect, 1, "thread 1");
  expect_counter(0, CntNoToken, 1, "no token");
  expect_register(RegErrors, error_bit(0, KindNoCredit), "ERR_NO_CREDIT while disabled");
  finish_test("disable_under_traffic");
endtask

// Refetch-only under traffic: loads without token are no protocol error
task automatic test_refetch_only_under_traffic();
  start_test("refetch_only_under_traffic");
  put_dispatch(0, 0, 0, 1);
  put_dispatch(0, 1, 1, 0, 0);
  advance();
  put_issue(0, 0);
  advance();
  put_issue(0, 1);
  advance();
  write_register(RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
  advance();
  expect_credit(0, 0, "refetch-only");

  // Loads marked predicted get no token; their mispredicts are refetched
  put_dispatch(0, 2, 2, 1);
  put_dispatch(0, 3, 3, 1);
  put_dispatch(0, 4, 4, 0, 2);
  advance();
  issue_all(0, '{2, 3, 4});
  put_verdict(0, 3, 0);
  put_verdict(0, 2, 1);
  advance();
  advance();
  expect_refetch(0, 1, 2, "refetch-only mispredict");

  // The granted token finishes with a replay
  put_verdict(0, 0, 1);
  advance();
  drain();
  expect_accepted_once(0, 1, "consumer of the granted load");
  expect_never_shown(0, 4, "consumer of a load without token");
  expect_register(RegStatus, 32'h0001_0100, "every token free");
  expect_counter(0, CntNoToken, 2, "two loads without token");
  expect_counter(0, CntRefetch, 1, "one refetch report");
  expect_counter(0, CntMispredicted, 1, "granted load counted");
  expect_register(RegErrors, 0, "no protocol error in refetch-only mode");
  write_register(RegCtrl, ReplayCtrlEnable);
  advance();
  expect_credit(0, 16, "enabled");
  finish_test("refetch_only_under_traffic");
endtask

// Request slots held not ready for 200 cycles with both threads replaying
task automatic test_hold_both_threads();
  int robs[$];
  start_test("hold_both_threads");
  for (int thread = 0; thread < 2; thread++) begin
    if (dispatch_used == NumDispatch) advance();
    put_dispatch(thread[0], 0, 256 * thread, 1);
    for (int i = 1; i <= 20; i++) begin
      if (dispatch_used == NumDispatch) advance();
      put_dispatch(thread[0], i, 256 * thread + i, 0, 256 * thread);
    end
  end
  advance();
  for (int thread = 0; thread < 2; thread++) begin
    robs.delete();
    for (int i = 0; i <= 20; i++) robs.push_back(i);
    issue_all(thread[0], robs);
  end
  put_verdict(0, 0, 1);
  put_verdict(1, 0, 1);
  advance();
  advance_idle(2);
  for (int cycle = 0; cycle < 200; cycle++) begin
    advance();
    if (shown_of(0) == 0 || shown_of(1) == 0 || shown_all() != 4)
      check(0, $sformatf("held cycle %0d: T0 shows %0d, T1 shows %0d", cycle, shown_of(0),
                         shown_of(1)));
    if (!seen.barrier[0].valid || !seen.barrier[1].valid)
      check(0, $sformatf("held cycle %0d: a barrier dropped", cycle));
  end
  drain();
  for (int thread = 0; thread < 2; thread++) begin
    for (int i = 1; i <= 20; i++) expect_accepted_once(thread[0], i, "consumer");
    expect_counter(thread[0], CntAccepted, 20, "accepted");
    expect_counter(thread[0], CntRequested, slots_shown[thread], "requested matches the slots");
  end
  finish_test("hold_both_threads");
endtask

// A transfer on every port in the first cycle after reset
task automatic test_reset_first_cycle();
  logic [31:0] data;
  start_test("reset_first_cycle");
  reset_dut(2);

  // Cycle with rst_ni high and ready_o low: APB setup only
  put_bus(0, 1, RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
  advance();
  check(!seen.ready, "ready_o high in the cycle reset is released");

  // First ready cycle
  put_bus(1, 1, RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
  put_dispatch(0, 0, 0, 1);
  put_dispatch(0, 1, 1, 0, 0);
  put_issue_raw('{valid: 1'b1, thread: 1'b0, rob_id: 9'd9, dst_valid: 1'b0, dst: '0,
                  src_valid: '0, src: '0});
  put_issue_raw('{valid: 1'b1, thread: 1'b1, rob_id: 9'd5, dst_valid: 1'b0, dst: '0,
                  src_valid: '0, src: '0});
  put_verdict(0, 7, 1);
  put_verdict(1, 3, 1);
  put_flush(1, 0);
  put_ready('1);
  advance();
  check(seen.ready, "ready_o low in the first cycle after reset");
  check(seen.pready && !seen.pslverr, "APB write in the first cycle after reset");
  expect_credit(0, 16, "first cycle");
  expect_credit(1, 16, "first cycle");
  advance();
  expect_credit(0, 0, "refetch-only from the second cycle");
  expect_refetch(0, 1, 7, "verdict of the first cycle");
  expect_refetch(1, 0, 0, "verdict squashed by the flush of the first cycle");
  expect_barrier(0, 0, 0, "first cycle's mispredict finds no token");
  expect_barrier(1, 0, 0, "squashed");
  advance();
  expect_register(RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly, "CTRL");
  expect_register(RegStatus, 32'h0001_00F0, "one token granted in the first cycle");
  expect_register(RegErrors, error_bit(0, KindIssue) | error_bit(0, KindVerdict),
                  "thread 0 errors, thread 1 squashed silently");
  expect_counter(0, CntGranted, 1, "grant of the first cycle");

  // Second reset: an APB read in the first cycle after it
  reset_dut(2);
  put_bus(0, 0, RegStatus, '0);
  advance();
  put_bus(1, 0, RegStatus, '0);
  advance();
  check(seen.ready && seen.pready, "APB read in the first cycle after reset");
  check(seen.prdata == StatusReset && !seen.pslverr,
        $sformatf("STATUS read in the first cycle after reset 0x%08h", seen.prdata));
  expect_register(RegCtrl, ReplayCtrlEnable, "CTRL reset value");
  finish_test("reset_first_cycle");
endtask

// Verdicts of a load whose token an earlier verdict freed
task automatic test_verdict_after_free();
  start_test("verdict_after_free");
  put_dispatch(0, 60, 60, 1);
  put_dispatch(0, 61, 61, 0, 60);
  advance();
  put_issue(0, 60);
  advance();
  put_issue(0, 61);
  advance();

  // v: correct; v+1: a mispredict of a second execution, token still live in v+1
  put_verdict(0, 60, 0);
  advance();
  put_verdict(0, 60, 1);
  advance();
  expect_barrier(0, 0, 0, "v+1, a correct verdict raises nothing");
  advance();
  expect_barrier(0, 1, 60, "v+2, raised by the second verdict");
  expect_credit(0, 16, "token freed once");
  advance();
  expect_barrier(0, 1, 60, "v+3, kept for its match");
  advance();
  expect_barrier(0, 0, 0, "v+4, nothing pending");

  // A third verdict finds no live token; the entry had one, and nothing is raised
  advance_idle(4);
  put_verdict(0, 60, 1);
  advance();
  expect_barrier(0, 0, 0, "third verdict, v");
  advance();
  expect_refetch(0, 0, 0, "entry had a token");
  expect_barrier(0, 0, 0, "third verdict, v+1, no live token");
  advance();
  expect_barrier(0, 0, 0, "third verdict, v+2");
  advance_idle(6, '1);
  expect_never_shown(0, 61, "consumer of dropped verdicts");
  expect_counter(0, CntCorrect, 1, "first verdict");
  expect_counter(0, CntDroppedFreed, 2, "dropped as freed");
  expect_counter(0, CntMispredicted, 0, "no mispredict counted");
  expect_counter(0, CntRefetch, 0, "no refetch report");
  expect_counter(0, CntBarrier, 2, "barrier cycles of the second verdict only");
  expect_register(RegErrors, 0, "dropped verdicts are no protocol error");
  finish_test("verdict_after_free");
endtask
