// Directed replay tests of ids at the wrap

// Check the barrier of thread 0 against an exact ROB id
function automatic void expect_barrier_id(int rob, string what);
  check(seen.barrier[0].valid && seen.barrier[0].rob_id == rob_id_t'(rob),
        $sformatf("%s: barrier T0 valid %0b ROB 0x%03h, expected valid 1 ROB 0x%03h", what,
                  seen.barrier[0].valid, seen.barrier[0].rob_id, rob));
endfunction

// The youngest of 256 instructions mispredicts while the barrier stands at the oldest
task automatic test_barrier_tie_full_window();
  localparam int Load = 'h000;
  localparam int Youngest = 'h100;
  localparam int KeptBarrier = 'h001;
  localparam int LoadRegister = 1;
  localparam int YoungestRegister = 5;
  int unsigned accept_cycle;
  start_test("barrier_tie_full_window");

  // Dispatch load L and consumers 1 to 3 of its register, then issue all four
  put_dispatch(0, Load, LoadRegister, 1);
  for (int rob = 1; rob <= 3; rob++) put_dispatch(0, rob, LoadRegister + rob, 0, LoadRegister);
  advance();
  issue_all(0, '{0, 1, 2, 3});

  // Mispredict L, which marks the consumers
  put_verdict(0, Load, 1);
  advance();
  expect_barrier(0, 0, 0, "verdict cycle of L");
  advance();
  expect_barrier_id(KeptBarrier, "v+1 of L");
  advance();
  expect_barrier_id(KeptBarrier, "v+2 of L");
  expect_credit(0, 16, "v+2 of L, its token freed");
  for (int rob = 1; rob <= 3; rob++)
    check(model.is_pending(0, rob), $sformatf("consumer %0d not pending after the match", rob));

  // Fill the window behind the committed L while every request is refused. Ids 4 to 255 are
  // dispatched after the commit, so the wrapped id on index 0 makes 256 in flight.
  $display("directed barrier_tie_full_window: filling the window from cycle %0d", now);
  for (int rob = 4; rob < Youngest; rob++) begin
    put_dispatch(0, rob, -1);
    if (dispatch_used == NumDispatch || rob == Youngest - 1) begin
      advance();
      expect_barrier_id(KeptBarrier, $sformatf("filling, ROB 0x%03h dispatched", rob));
    end
  end
  check(times_shown(0, 1) > 0 && times_accepted(0, 1) == 0,
        "consumer 1 not shown, or accepted, while requests were refused");

  // Dispatch the youngest, a predicted load on index 0 with the other wrap bit
  put_dispatch(0, Youngest, YoungestRegister, 1);
  advance();
  expect_barrier_id(KeptBarrier, "dispatch of the youngest");
  put_issue(0, Youngest);
  advance();
  expect_barrier_id(KeptBarrier, "issue of the youngest");
  expect_credit(0, 15, "token of the youngest live");

  // Mispredict the youngest, whose raising id 0x101 ties with the kept 0x001
  $display("directed barrier_tie_full_window: mispredict of ROB 0x%03h at cycle %0d", Youngest, now);
  check(model.pending_count(0) == 3, "consumers not pending when the youngest mispredicts");
  put_verdict(0, Youngest, 1);
  advance();
  expect_barrier_id(KeptBarrier, "verdict cycle of the youngest");
  for (int i = 1; i <= 4; i++) begin
    advance();
    expect_barrier_id(KeptBarrier, $sformatf("v+%0d of the youngest", i));
  end
  expect_credit(0, 16, "token of the youngest freed");
  for (int rob = 1; rob <= 3; rob++)
    check(model.is_pending(0, rob), $sformatf("consumer %0d not pending after the tie", rob));

  // Accept the consumers when they are shown
  accept_cycle = 0;
  for (int i = 0; i < 4 && accept_cycle == 0; i++) begin
    put_accept(0, '{1, 2, 3});
    advance();
    expect_barrier_id(KeptBarrier, $sformatf("acceptance attempt %0d", i + 1));
    if (times_accepted(0, 1) > 0) accept_cycle = now;
  end
  check(accept_cycle != 0, "consumers not shown in the four cycles after the refusals");
  check(model.pending_count(0) == 0, "consumers still pending after their acceptance");

  // Keep the barrier one cycle, then drop it
  advance();
  expect_barrier_id(KeptBarrier, "a+1, consumers pending at the start of a");
  advance();
  expect_barrier(0, 0, 0, "a+2, nothing pending at the start of a+1");
  advance_idle(4, '1);
  expect_barrier(0, 0, 0, "after the replays");
  for (int rob = 1; rob <= 3; rob++) expect_accepted_once(0, rob, "consumer of L");
  expect_never_shown(0, Youngest, "youngest load");
  expect_counter(0, CntMispredicted, 2, "both loads counted");
  expect_counter(0, CntAccepted, 3, "every consumer replayed once");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("barrier_tie_full_window");
endtask

// A flush from one past the youngest of 256 squashes nothing
task automatic test_flush_tie_full_window();
  localparam int Load = 'h000;
  localparam int Youngest = 'h100;
  localparam int OnePast = 'h101;
  localparam int KeptBarrier = 'h001;
  localparam int LoadRegister = 1;
  int unsigned accept_cycle;
  start_test("flush_tie_full_window");

  // Dispatch load L and consumers 1 to 3 of its register, then issue all four
  put_dispatch(0, Load, LoadRegister, 1);
  for (int rob = 1; rob <= 3; rob++) put_dispatch(0, rob, LoadRegister + rob, 0, LoadRegister);
  advance();
  issue_all(0, '{0, 1, 2, 3});

  // Mispredict L, which marks the consumers and raises the barrier at 0x001
  put_verdict(0, Load, 1);
  advance();
  advance();
  expect_barrier_id(KeptBarrier, "v+1 of L");
  advance();

  // Fill the window behind the committed L while every request is refused
  $display("directed flush_tie_full_window: filling the window from cycle %0d", now);
  for (int rob = 4; rob <= Youngest; rob++) begin
    put_dispatch(0, rob, -1);
    if (dispatch_used == NumDispatch || rob == Youngest) advance();
  end
  advance();
  expect_barrier_id(KeptBarrier, "window full");

  // Flush after the youngest. Id 0x101 has the oldest entry's index and the other wrap bit.
  $display("directed flush_tie_full_window: flush from ROB 0x%03h at cycle %0d", OnePast, now);
  check(model.pending_count(0) == 3, "consumers not pending before the flush");
  put_flush(0, OnePast);
  advance();
  expect_barrier_id(KeptBarrier, "flush cycle");
  advance();
  expect_barrier_id(KeptBarrier, "f+1, barrier not squashed");
  for (int rob = 1; rob <= 3; rob++)
    check(model.is_pending(0, rob), $sformatf("consumer %0d not pending after the flush", rob));

  // Accept the consumers when they are shown
  accept_cycle = 0;
  for (int i = 0; i < 4 && accept_cycle == 0; i++) begin
    put_accept(0, '{1, 2, 3});
    advance();
    if (times_accepted(0, 1) > 0) accept_cycle = now;
  end
  check(accept_cycle != 0, "consumers not shown after the flush that squashes nothing");
  advance_idle(4, '1);
  expect_barrier(0, 0, 0, "after the replays");
  for (int rob = 1; rob <= 3; rob++) expect_accepted_once(0, rob, "consumer of L");
  expect_counter(0, CntAccepted, 3, "every consumer replayed once");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("flush_tie_full_window");
endtask

// A verdict of the oldest load meets a flush from one past the youngest of 256
task automatic test_flush_tie_verdict_oldest();
  localparam int Load = 'h000;
  localparam int Consumer = 'h001;
  localparam int OnePast = 'h100;
  localparam int LoadRegister = 1;
  int unsigned accept_cycle;
  start_test("flush_tie_verdict_oldest");

  // Dispatch load L and its consumer, then issue both
  put_dispatch(0, Load, LoadRegister, 1);
  put_dispatch(0, Consumer, LoadRegister + 1, 0, LoadRegister);
  advance();
  issue_all(0, '{Load, Consumer});

  // Fill the window up to 256 in flight
  $display("directed flush_tie_verdict_oldest: filling the window from cycle %0d", now);
  for (int rob = 2; rob < OnePast; rob++) begin
    put_dispatch(0, rob, -1);
    if (dispatch_used == NumDispatch || rob == OnePast - 1) advance();
  end
  advance();
  expect_credit(0, 15, "token of L live");

  // Mispredict L in the cycle of a flush after the youngest, which squashes nothing
  $display("directed flush_tie_verdict_oldest: verdict and flush at cycle %0d", now);
  put_verdict(0, Load, 1);
  put_flush(0, OnePast);
  advance();
  expect_barrier(0, 0, 0, "verdict cycle");
  advance();
  expect_barrier_id(Consumer, "v+1, verdict not squashed");
  advance();
  check(model.is_pending(0, Consumer), "consumer not pending after the verdict");
  expect_credit(0, 16, "token of L freed by its verdict");

  // Accept the consumer when it is shown
  accept_cycle = 0;
  for (int i = 0; i < 4 && accept_cycle == 0; i++) begin
    put_accept(0, '{Consumer});
    advance();
    if (times_accepted(0, Consumer) > 0) accept_cycle = now;
  end
  check(accept_cycle != 0, "consumer not shown after the verdict");
  advance_idle(4, '1);
  expect_barrier(0, 0, 0, "after the replay");
  expect_accepted_once(0, Consumer, "consumer of L");
  expect_counter(0, CntMispredicted, 1, "the verdict counted");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("flush_tie_verdict_oldest");
endtask

// A mispredict with the other wrap bit of an entry that had a token
task automatic test_verdict_other_wrap_had_token();
  localparam int Load = 'h004;
  localparam int OtherWrap = 'h104;
  start_test("verdict_other_wrap_had_token");

  // Dispatch the load with a token, issue it and free the token by a correct verdict
  put_dispatch(0, Load, 4, 1);
  advance();
  put_issue(0, Load);
  advance();
  put_verdict(0, Load, 0);
  advance();
  advance();
  advance();
  expect_credit(0, 16, "token freed by the correct verdict");

  // The other wrap bit takes the last row of the outcome table
  put_verdict(0, OtherWrap, 1);
  advance();
  advance();
  expect_refetch(0, 1, OtherWrap, "other wrap bit of an entry that had a token");
  expect_barrier(0, 0, 0, "other wrap bit, no live token");
  advance();
  expect_barrier(0, 0, 0, "other wrap bit, v+2");
  expect_register(RegErrors, error_bit(0, KindVerdict), "ERR_VERDICT");
  write_register(RegErrors, '1);

  // The load's own id takes the row of an entry that had a token
  put_verdict(0, Load, 1);
  advance();
  advance();
  expect_refetch(0, 0, 0, "own wrap bit, entry had a token");
  expect_barrier(0, 0, 0, "own wrap bit, token freed");
  advance();
  expect_barrier(0, 0, 0, "own wrap bit, v+2");
  advance_idle(4, '1);
  expect_counter(0, CntCorrect, 1, "first verdict");
  expect_counter(0, CntDroppedFreed, 1, "own wrap bit dropped as freed");
  expect_counter(0, CntRefetch, 1, "one refetch report");
  expect_counter(0, CntBarrier, 0, "no barrier cycle");
  expect_register(RegErrors, 0, "no error for the own wrap bit");
  finish_test("verdict_other_wrap_had_token");
endtask
