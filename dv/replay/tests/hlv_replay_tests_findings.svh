// Directed tests of full windows, resets and model cases

// Hold rst_ni low alone, then wait for ready_o with no transfer
task automatic reset_engine_alone(int unsigned cycles);
  int unsigned waited;
  for (int i = 0; i < cycles; i++) begin
    stim.rst_n = 0;
    advance();
    check(!seen.ready, "ready_o high in reset");
    check(seen.credit[0] == 0 && seen.credit[1] == 0, "credit in reset");
    check(shown_all() == 0, "request in reset");
    check(!seen.barrier[0].valid && !seen.barrier[1].valid, "barrier in reset");
  end
  waited = 0;
  do begin
    advance();
    waited++;
  end while (!seen.ready && waited < 4);
  check(waited == 2, $sformatf("ready_o rose %0d cycles after rst_ni, expected 2", waited));
endtask

// Check that a flush of the youngest id of a full window keeps the barrier
task automatic test_barrier_full_window();
  localparam int Load = 'h010;
  localparam int Consumer = 'h011;
  localparam int Youngest = 'h110;
  int unsigned flush_cycle;
  int unsigned accept_cycle;
  start_test("barrier_full_window");

  // Load M, consumer E issued before the verdict
  put_dispatch(0, Load, 16, 1);
  put_dispatch(0, Consumer, 17, 0, 16);
  advance();
  put_issue(0, Load);
  advance();
  put_issue(0, Consumer);
  advance();

  // Mispredict M in v
  put_verdict(0, Load, 1);
  advance();
  expect_barrier(0, 0, 0, "verdict cycle");
  advance();
  expect_barrier(0, 1, Load, "v+1");
  advance();
  expect_barrier(0, 1, Load, "v+2");
  expect_credit(0, 16, "v+2, token of M freed");
  check(model.is_pending(0, Consumer), "E not pending after the match");

  // Fill the window up to 0x110 behind the committed M
  for (int rob = Consumer + 1; rob <= Youngest; rob++) begin
    put_dispatch(0, rob, -1);
    if (dispatch_used == NumDispatch || rob == Youngest) begin
      advance();
      expect_barrier(0, 1, Load, $sformatf("filling, ROB 0x%03h dispatched", rob));
    end
  end
  advance();
  expect_barrier(0, 1, Load, "window full");
  check(times_shown(0, Consumer) > 0, "E not requested while the window filled");

  // Flush from the youngest id
  put_flush(0, Youngest);
  advance();
  flush_cycle = now;
  expect_barrier(0, 1, Load, "flush cycle");
  check(model.is_pending(0, Consumer), "E not pending after the flush");

  // Accept E when it is shown, within two cycles
  accept_cycle = 0;
  for (int i = 0; i < 4 && accept_cycle == 0; i++) begin
    put_accept(0, '{Consumer});
    advance();
    expect_barrier(0, 1, Load, $sformatf("f+%0d", i + 1));
    if (times_accepted(0, Consumer) > 0) accept_cycle = now;
  end
  check(accept_cycle != 0 && accept_cycle - flush_cycle <= 2,
        "E not requested in the two cycles after the flush");

  // Keep the barrier one cycle, then drop it
  advance();
  check(!shows(0, Consumer), "E shown after its acceptance");
  expect_barrier(0, 1, Load, "a+1, E pending at the start of a");
  advance();
  expect_barrier(0, 0, 0, "a+2, nothing pending at the start of a+1");
  advance_idle(6, '1);
  expect_barrier(0, 0, 0, "after the drain");
  expect_accepted_once(0, Consumer, "E");
  expect_never_shown(0, Youngest, "squashed youngest");
  expect_counter(0, CntMispredicted, 1, "M counted");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("barrier_full_window");
endtask

// Check that a reset alone clears the stale bits and vectors of the registers
task automatic test_reset_clears_registers();
  localparam int StaleRegister = 21;
  localparam int VectorRegister = 57;
  int unsigned shown_before;
  start_test("reset_clears_registers");

  // Make R stale: load 0 mispredicted, producer P of R issued
  put_dispatch(0, 0, 20, 1);
  put_dispatch(0, 1, StaleRegister, 0, 20);
  advance();
  put_issue(0, 0);
  advance();
  put_issue(0, 1);
  advance();
  put_verdict(0, 0, 1);
  advance();
  advance();
  advance();
  expect_credit(0, 16, "load 0 freed");
  check(model.stale(StaleRegister), "R not stale before the reset");
  check(model.is_pending(0, 1), "P not pending before the reset");

  // Give Q every token bit through a chain over sixteen loads
  dispatch_loads(0, 2, 16, 30);
  advance();
  expect_credit(0, 0, "sixteen tokens live");
  put_dispatch(0, 18, 50, 0, 30, 31, 32);
  advance();
  for (int i = 0; i < 6; i++) begin
    put_dispatch(0, 19 + i, 51 + i, 0, 50 + i, 33 + 2 * i, 34 + 2 * i);
    advance();
  end
  put_dispatch(0, 25, VectorRegister, 0, 56, 45);
  advance();

  // Reset the engine alone
  shown_before = times_shown(0, 1);
  reset_engine_alone(3);

  // First ready cycle: N, readers of R and Q, consumer C of N
  put_dispatch(0, 40, 60, 1);
  put_dispatch(0, 41, 61, 0, StaleRegister);
  put_dispatch(0, 42, 62, 0, VectorRegister);
  put_dispatch(0, 43, 63, 0, 60);
  advance();
  expect_credit(0, 16, "first ready cycle");
  expect_credit(1, 16, "first ready cycle");
  expect_barrier(0, 0, 0, "first ready cycle");
  check(shown_all() == 0, "request in the first ready cycle");
  put_issue(0, 40);
  put_issue(0, 41);
  put_issue(0, 42);
  advance();
  put_issue(0, 43);
  advance();

  // Mispredict N: only C is replayed
  put_verdict(0, 40, 1);
  advance();
  drain();
  expect_accepted_once(0, 43, "C");
  expect_never_shown(0, 41, "reader of R");
  expect_never_shown(0, 42, "reader of Q");
  check(times_shown(0, 1) == shown_before, "P requested after the reset");
  expect_counter(0, CntGranted, 1, "grant to N");
  expect_counter(0, CntMispredicted, 1, "N counted");
  expect_counter(0, CntAccepted, 1, "only C accepted");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("reset_clears_registers");
endtask

// Measure four requests a cycle from the first two ranges
task automatic test_rate_requests_two_ranges();
  localparam int Load = 15;
  int groups[4] = '{16, 32, 48, 64};
  int expected[5][4] = '{
      '{16, 17, 18, 19},
      '{20, 32, 33, 34},
      '{35, 36, 48, 49},
      '{50, 51, 52, 64},
      '{65, 66, 67, 68}
  };
  int robs[$];
  int unsigned accepted;
  int unsigned cycles;
  int unsigned short_cycles;
  start_test("rate_requests_two_ranges");

  // Load 15, five consumers at the start of each group from 16 on
  put_dispatch(0, Load, Load, 1);
  for (int rob = 16; rob <= 68; rob++) begin
    if (dispatch_used == NumDispatch) advance();
    if (rob % 16 < 5) begin
      put_dispatch(0, rob, rob, 0, Load);
      robs.push_back(rob);
    end else begin
      put_dispatch(0, rob, -1);
    end
  end
  advance();
  robs.push_front(Load);
  issue_all(0, robs);

  // Mispredict in v, nothing shown before v+3
  put_verdict(0, Load, 1);
  advance();
  for (int i = 1; i <= 2; i++) begin
    put_ready('1);
    advance();
    check(shown_all() == 0, $sformatf("request in v+%0d", i));
  end
  check(model.pending_count(0) == 20, $sformatf("%0d entries pending, expected 20",
                                                model.pending_count(0)));

  // Take every request from v+3 on
  accepted = 0;
  cycles = 0;
  short_cycles = 0;
  for (int i = 0; i < 5; i++) begin
    put_ready('1);
    advance();
    robs.delete();
    for (int j = 0; j < 4; j++) robs.push_back(expected[i][j]);
    expect_shown(0, robs, $sformatf("v+%0d", 3 + i));
    if (shown_of(0) != 4) short_cycles++;
    accepted += shown_of(0);
    cycles++;
  end
  put_ready('1);
  advance();
  check(shown_all() == 0, "request in v+8");
  expect_barrier(0, 1, Load, "v+8, pending at the start of v+7");
  put_ready('1);
  advance();
  expect_barrier(0, 0, 0, "v+9");
  $display("MEASURE requests_per_cycle_two_ranges %0.2f", real'(accepted) / cycles);
  check(short_cycles == 0, $sformatf("%0d cycles with fewer than 4 requests", short_cycles));
  check(accepted == 20, $sformatf("%0d requests accepted in 5 cycles, expected 20", accepted));
  foreach (groups[g]) for (int i = 0; i < 5; i++) expect_accepted_once(0, groups[g] + i, "consumer");
  expect_counter(0, CntAccepted, 20, "accepted");
  finish_test("rate_requests_two_ranges");
endtask

// Check an index reused in the match cycle of the load's counted verdict
task automatic test_meet_reuse_index_verdict_cycle();
  localparam int Load = 'h020;
  localparam int Other = 'h11E;
  localparam int Reader = 'h11F;
  localparam int Reuse = 'h120;
  start_test("meet_reuse_index_verdict_cycle");

  // L predicted, the window filled behind it
  put_dispatch(0, Load, 40, 1);
  advance();
  put_issue(0, Load);
  advance();
  for (int rob = Load + 1; rob < Other; rob++) begin
    put_dispatch(0, rob, -1);
    if (dispatch_used == NumDispatch) advance();
  end
  put_dispatch(0, Other, 50, 1);
  put_dispatch(0, Reader, 51, 0, 50);
  advance();
  put_issue(0, Other);
  advance();
  put_issue(0, Reader);
  advance();

  // Make Y pending and its destination stale through K
  put_verdict(0, Other, 1);
  advance();
  advance();
  expect_barrier(0, 1, Other, "barrier of K");
  advance();
  expect_credit(0, 15, "only L's token live");
  check(model.is_pending(0, Reader), "Y not pending after K's match");

  // Correct verdict of L in v
  put_verdict(0, Load, 0);
  advance();
  expect_credit(0, 15, "v");

  // m: N reuses L's index, reading Y's stale destination and L's
  put_dispatch(0, Reuse, 52, 0, 51, 40);
  advance();
  expect_credit(0, 15, "m, token still live at its start");
  put_issue(0, Reuse);
  advance();
  expect_credit(0, 16, "m+1, L's token freed once");
  advance();
  expect_credit(0, 16, "m+2");
  check(model.is_pending(0, Reuse), "N not pending after reading a stale source");
  expect_register(RegErrors, 0, "no overwrite error");

  // Replay Y and N
  drain();
  expect_accepted_once(0, Reader, "Y");
  expect_accepted_once(0, Reuse, "N");
  expect_credit(0, 16, "after the drain");

  // Take every token again: a second free would show as a 17th
  dispatch_loads(0, Reuse + 1, 16, 100);
  advance();
  expect_credit(0, 0, "after sixteen grants");
  expect_counter(0, CntCorrect, 1, "L counted");
  expect_counter(0, CntMispredicted, 1, "K counted");
  expect_counter(0, CntDroppedFreed, 0, "nothing dropped as freed");
  expect_counter(0, CntGranted, 18, "grants");
  expect_counter(0, CntNoToken, 0, "no load without token");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("meet_reuse_index_verdict_cycle");
endtask

// Check that a reset after the load's commit leaves nothing of its consumer
task automatic test_murphi_ce1_reset_after_commit();
  start_test("murphi_ce1_reset_after_commit");

  // c0 to c3: L and A dispatched and issued
  put_dispatch(0, 0, 10, 1);
  advance();
  put_dispatch(0, 1, 11, 0, 10);
  advance();
  put_issue(0, 0);
  advance();
  put_issue(0, 1);
  advance();

  // c4: mispredict L; c5: barrier up, A marked, L free to commit
  put_verdict(0, 0, 1);
  advance();
  expect_barrier(0, 0, 0, "c4");
  advance();
  expect_barrier(0, 1, 0, "c5");
  check(model.is_pending(0, 1), "A not pending at the end of c5");

  // c6: reset the engine alone
  // Leave the squash of every uncommitted instruction to the core (rule C8)
  reset_engine_alone(2);

  // First ready cycle: nothing of A is left
  put_issue(0, 1);
  put_ready('1);
  advance();
  check(shown_all() == 0, "request in the first ready cycle");
  expect_barrier(0, 0, 0, "first ready cycle");
  expect_credit(0, 16, "first ready cycle");
  expect_credit(1, 16, "first ready cycle");
  for (int i = 0; i < 8; i++) begin
    put_ready('1);
    advance();
    check(shown_all() == 0, "request after the reset");
    expect_barrier(0, 0, 0, "after the reset");
  end
  expect_never_shown(0, 1, "A");
  expect_register(RegErrors, error_bit(0, KindIssue), "issue of A after the reset");
  expect_counter(0, CntMispredicted, 0, "counters cleared");
  finish_test("murphi_ce1_reset_after_commit");
endtask

// Check that selections in the match cycle are marked and hold the barrier
task automatic test_murphi_ce2_match_cycle_selection();
  start_test("murphi_ce2_match_cycle_selection");

  // c0: L; c1: issue L, dispatch A and B
  put_dispatch(0, 0, 10, 1);
  advance();
  put_issue(0, 0);
  put_dispatch(0, 1, 11, 0, 10);
  put_dispatch(0, 2, 12, 0, 11);
  advance();

  // c2: mispredict L, issue A; c3: issue B in the match cycle
  put_verdict(0, 0, 1);
  put_issue(0, 1);
  advance();
  expect_barrier(0, 0, 0, "c2");
  put_issue(0, 2);
  advance();
  expect_barrier(0, 1, 0, "c3");
  check(model.is_pending(0, 1) && model.is_pending(0, 2), "A and B not both pending after c3");

  // c4: nothing shown yet
  advance();
  check(shown_all() == 0, "request in c4");
  expect_barrier(0, 1, 0, "c4");

  // c5: A and B shown, accept A only
  put_accept(0, '{1});
  advance();
  expect_shown(0, '{1, 2}, "c5");
  expect_barrier(0, 1, 0, "c5");

  // c6: both were shown in c5, so no range was picked
  advance();
  check(shown_all() == 0, "request in c6");
  expect_barrier(0, 1, 0, "c6, B pending");

  // c7: accept B
  put_accept(0, '{2});
  advance();
  expect_shown(0, '{2}, "c7");
  expect_barrier(0, 1, 0, "c7, B pending");
  advance();
  expect_barrier(0, 1, 0, "c8, B pending at the start of c7");
  check(shown_all() == 0, "request in c8");
  advance();
  expect_barrier(0, 0, 0, "c9");
  advance_idle(4, '1);
  expect_accepted_once(0, 1, "A");
  expect_accepted_once(0, 2, "B");
  expect_counter(0, CntMispredicted, 1, "L counted");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("murphi_ce2_match_cycle_selection");
endtask
