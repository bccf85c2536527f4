// Directed replay tests of mispredicts of loads outside the window or without a token

localparam int WindowLoad = 'h00f;
localparam int WindowConsumer = 'h0a0;
localparam int WindowLoadRegister = 200;
localparam int WindowConsumerRegister = 201;

// Dispatch a predicted load, the instructions up to its consumer four a cycle, then issue
// the load and the consumer in one cycle
task automatic window_load_and_consumer(bit thread, int load, int consumer, int load_register,
                                        int consumer_register);
  for (int rob = load; rob <= consumer; rob++) begin
    if (rob == load) put_dispatch(thread, rob, load_register, 1);
    else if (rob == consumer) put_dispatch(thread, rob, consumer_register, 0, load_register);
    else put_dispatch(thread, rob, -1);
    if (dispatch_used == NumDispatch || rob == consumer) advance();
  end
  put_issue(thread, load);
  put_issue(thread, consumer);
  advance();
endtask

// Check that the only request of a thread in the last cycle, if any, names the given id
function automatic void expect_only_request(bit thread, int rob, string what);
  check(shown_of(thread) == 0 || (shown_of(thread) == 1 && shows(thread, rob)),
        $sformatf("%s: T%0d shows %0d requests, expected none or ROB 0x%03h", what, thread,
                  shown_of(thread), rob));
endfunction

function automatic void expect_barrier_of(bit thread, int rob, string what);
  check(seen.barrier[thread].valid && seen.barrier[thread].rob_id == rob_id_t'(rob),
        $sformatf("%s: barrier T%0d valid %0b ROB 0x%03h, expected valid 1 ROB 0x%03h", what, thread,
                  seen.barrier[thread].valid, seen.barrier[thread].rob_id, rob));
endfunction

// Refuse requests for a number of cycles, then accept every shown one until rob is accepted
task automatic window_accept(bit thread, int rob, int barrier_rob, int unsigned refused, string what);
  bit accepted = 0;
  for (int unsigned k = 0; k < refused + 4 && !accepted; k++) begin
    put_ready(k >= refused ? '1 : '0);
    advance();
    expect_barrier_of(thread, barrier_rob, $sformatf("%s, cycle %0d of the acceptance phase", what, k));
    expect_only_request(thread, rob, $sformatf("%s, cycle %0d of the acceptance phase", what, k));
    if (k >= refused && shows(thread, rob)) accepted = 1;
  end
  check(accepted, $sformatf("%s: T%0d ROB 0x%03h not shown in the four cycles after the refusals",
                            what, thread, rob));
endtask

// After the acceptance in a, the barrier is kept in a+1 and falls in a+2
task automatic window_barrier_falls(bit thread, int rob, int barrier_rob, string what);
  advance();
  expect_barrier_of(thread, barrier_rob, {what, ", a+1, entry pending at the start of a"});
  check(shown_of(thread) == 0, {what, ", a+1: request not withdrawn after its acceptance"});
  advance();
  expect_barrier(thread, 0, 0, {what, ", a+2, nothing pending"});
  advance_idle(4, '1);
  expect_barrier(thread, 0, 0, {what, ", after the replay"});
  expect_accepted_once(thread, rob, what);
  check(!model.is_pending(thread, rob & 'hff), {what, ": entry still pending after its acceptance"});
endtask

// A mispredict of 0x180, whose index holds 0x080, meets a barrier at 0x010 kept for the
// pending 0x0a0. The barrier must stay at 0x010 and the request must name 0x0a0.
task automatic test_barrier_outside_window();
  localparam int Outside = 'h180;
  start_test("barrier_outside_window");
  window_load_and_consumer(0, WindowLoad, WindowConsumer, WindowLoadRegister, WindowConsumerRegister);
  expect_credit(0, 15, "token of the load live");

  // Mispredict the load in v
  $display("directed barrier_outside_window: mispredict of 0x%03h at cycle %0d", WindowLoad, now);
  put_verdict(0, WindowLoad, 1);
  advance();
  expect_barrier(0, 0, 0, "v");
  advance();
  expect_barrier_of(0, 'h010, "v+1");
  expect_refetch(0, 0, 0, "v+1, load with a token");
  check(model.is_pending(0, WindowConsumer), "consumer not marked pending by the match of v+1");
  advance();
  expect_barrier_of(0, 'h010, "v+2");
  expect_credit(0, 16, "v+2, token freed");
  expect_only_request(0, WindowConsumer, "v+2");
  advance();
  expect_barrier_of(0, 'h010, "v+3");
  expect_shown(0, '{WindowConsumer}, "v+3, first request");

  // Mispredict 0x180 on port 0 in u = v+4
  $display("directed barrier_outside_window: mispredict of 0x%03h at cycle %0d", Outside, now);
  put_verdict(0, Outside, 1);
  advance();
  expect_barrier_of(0, 'h010, "u");
  expect_refetch(0, 0, 0, "u");
  expect_only_request(0, WindowConsumer, "u");
  advance();
  expect_refetch(0, 1, Outside, "u+1");
  expect_barrier_of(0, 'h010, "u+1, not raised by the load outside the window");
  expect_only_request(0, WindowConsumer, "u+1");
  advance();
  expect_refetch(0, 0, 0, "u+2, one cycle only");
  expect_barrier_of(0, 'h010, "u+2");
  expect_only_request(0, WindowConsumer, "u+2");

  // Refuse in u+3 to u+7, accept from u+8 on
  window_accept(0, WindowConsumer, 'h010, 5, "from u+3");
  window_barrier_falls(0, WindowConsumer, 'h010, "barrier_outside_window");
  expect_never_shown(0, 'h1a0, "consumer under the other wrap bit");
  expect_counter(0, CntMispredicted, 1, "the load");
  expect_counter(0, CntRefetch, 1, "report of 0x180");
  expect_counter(0, CntAccepted, 1, "the consumer");
  expect_counter(0, CntErrors, 1, "ERR_VERDICT of 0x180");
  expect_register(RegErrors, error_bit(0, KindVerdict), "ERR_VERDICT of thread 0");
  finish_test("barrier_outside_window");
endtask

// Mispredicts of ids never dispatched with the current wrap bit, one past the youngest and
// further, while a barrier is kept for a pending consumer
task automatic test_barrier_outside_past_youngest();
  localparam int Load = 'h020;
  localparam int Consumer = 'h021;
  localparam int Youngest = 'h02f;
  localparam int Barrier = 'h021;
  // One past the youngest, an index never dispatched, the consumer's and the load's index
  // under the other wrap bit, and the last index
  int outside[$] = '{Youngest + 1, 'h0c0, 'h121, 'h120, 'h1f0, 'h0ff};
  start_test("barrier_outside_past_youngest");

  // Load, consumer and no-ops up to the youngest, load and consumer issued
  put_dispatch(0, Load, 10, 1);
  put_dispatch(0, Consumer, 11, 0, 10);
  advance();
  for (int rob = Consumer + 1; rob <= Youngest; rob++) begin
    put_dispatch(0, rob, -1);
    if (dispatch_used == NumDispatch || rob == Youngest) advance();
  end
  put_issue(0, Load);
  put_issue(0, Consumer);
  advance();

  // Mispredict the load, which marks the consumer
  put_verdict(0, Load, 1);
  advance();
  advance();
  expect_barrier_of(0, Barrier, "v+1 of the load");
  advance();
  check(model.is_pending(0, Consumer), "consumer not pending after the match");

  // Mispredict each id outside the window, three cycles apart, with requests refused
  foreach (outside[i]) begin
    $display("directed barrier_outside_past_youngest: mispredict of 0x%03h at cycle %0d", outside[i], now);
    put_verdict(0, outside[i], 1);
    advance();
    expect_barrier_of(0, Barrier, $sformatf("verdict of 0x%03h", outside[i]));
    expect_only_request(0, Consumer, $sformatf("verdict of 0x%03h", outside[i]));
    advance();
    expect_refetch(0, 1, outside[i], $sformatf("v+1 of 0x%03h", outside[i]));
    expect_barrier_of(0, Barrier, $sformatf("v+1 of 0x%03h", outside[i]));
    expect_only_request(0, Consumer, $sformatf("v+1 of 0x%03h", outside[i]));
    advance();
    expect_refetch(0, 0, 0, $sformatf("v+2 of 0x%03h", outside[i]));
    expect_barrier_of(0, Barrier, $sformatf("v+2 of 0x%03h", outside[i]));
  end

  // Three in one cycle: the report names the oldest, 0x030
  put_verdict(0, 'h0c0, 1);
  put_verdict(0, 'h031, 1);
  put_verdict(0, Youngest + 1, 1);
  advance();
  advance();
  expect_refetch(0, 1, Youngest + 1, "three in one cycle");
  expect_barrier_of(0, Barrier, "three in one cycle, v+1");
  expect_only_request(0, Consumer, "three in one cycle, v+1");

  // Accept the consumer
  window_accept(0, Consumer, Barrier, 0, "after the verdicts");
  window_barrier_falls(0, Consumer, Barrier, "barrier_outside_past_youngest");
  expect_counter(0, CntRefetch, outside.size() + 1, "one report a cycle");
  expect_counter(0, CntErrors, outside.size() + 3, "ERR_VERDICT of every id outside");
  expect_counter(0, CntAccepted, 1, "the consumer once");
  finish_test("barrier_outside_past_youngest");
endtask

// Without a barrier, mispredicts outside the window raise nothing. A mispredict in the next
// cycle raises the barrier of its own load, and its consumer and a reader dispatched after it
// are requested under their own ids.
task automatic test_barrier_outside_no_barrier();
  localparam int Load = 'h050;
  localparam int Consumer = 'h0a0;
  localparam int Reader = 'h0a1;
  localparam int Outside = 'h180;
  int never_dispatched[$] = '{'h180, 'h0b0, 'h1ff, 'h150};
  start_test("barrier_outside_no_barrier");

  // Verdicts with nothing dispatched, and a few cycles of nothing after each
  foreach (never_dispatched[i]) begin
    put_verdict(0, never_dispatched[i], 1);
    advance();
    for (int k = 1; k <= 4; k++) begin
      advance();
      expect_barrier(0, 0, 0, $sformatf("v+%0d of 0x%03h", k, never_dispatched[i]));
      expect_refetch(0, k == 1, never_dispatched[i], $sformatf("v+%0d of 0x%03h", k, never_dispatched[i]));
    end
  end

  // Load 0x050 and its consumer 0x0a0, both issued
  window_load_and_consumer(0, Load, Consumer, 50, 51);

  // 0x180 in v, whose index holds 0x080, then the load in v+1, and a reader of the
  // consumer dispatched behind them
  $display("directed barrier_outside_no_barrier: mispredicts of 0x%03h and 0x%03h from cycle %0d",
           Outside, Load, now);
  put_verdict(0, Outside, 1);
  advance();
  put_verdict(0, Load, 1);
  put_dispatch(0, Reader, 52, 0, 51);
  advance();
  expect_barrier(0, 0, 0, "v+1, no barrier from 0x180");
  expect_refetch(0, 1, Outside, "v+1");
  advance();
  expect_barrier_of(0, Load + 1, "v+2, barrier of the load");
  expect_refetch(0, 0, 0, "v+2, load with a token");
  check(model.is_pending(0, Consumer), "consumer not pending after the match of v+2");

  // The reader reads the stale register, so it becomes pending
  put_issue(0, Reader);
  advance();
  expect_barrier_of(0, Load + 1, "v+3");
  advance();
  expect_barrier_of(0, Load + 1, "v+4");
  expect_shown(0, '{Consumer, Reader}, "v+4, first requests of the load's verdict in v+1");
  check(model.is_pending(0, Reader), "reader of a stale register not pending");

  // Refuse until v+8, then accept both
  for (int k = 5; k < 8; k++) begin
    advance();
    expect_barrier_of(0, Load + 1, $sformatf("v+%0d", k));
    check(shown_of(0) == 0 || shows(0, Consumer) || shows(0, Reader),
          $sformatf("v+%0d: request other than 0x0a0 and 0x0a1", k));
    check(shown_of(0) <= 2, $sformatf("v+%0d: more than two requests", k));
  end
  for (int k = 8; k < 16 && model.pending_count(0) != 0; k++) begin
    put_ready('1);
    advance();
    expect_barrier_of(0, Load + 1, $sformatf("v+%0d, accepting", k));
    check(shown_of(0) == 0 || shows(0, Consumer) || shows(0, Reader),
          $sformatf("v+%0d: request other than 0x0a0 and 0x0a1", k));
  end
  check(model.pending_count(0) == 0, "consumer and reader not accepted in eight cycles");
  advance();
  expect_barrier_of(0, Load + 1, "a+1");
  advance();
  expect_barrier(0, 0, 0, "a+2, nothing pending");
  expect_accepted_once(0, Consumer, "consumer");
  expect_accepted_once(0, Reader, "reader");
  expect_never_shown(0, 'h1a0, "consumer under the other wrap bit");
  expect_never_shown(0, 'h1a1, "reader under the other wrap bit");
  expect_counter(0, CntRefetch, never_dispatched.size() + 1, "one report per id outside");
  expect_counter(0, CntErrors, never_dispatched.size() + 1, "ERR_VERDICT per id outside");
  finish_test("barrier_outside_no_barrier");
endtask

// Thread 1 mispredicts loads outside its window while thread 0 keeps its barrier for a
// pending entry
task automatic test_barrier_outside_other_thread();
  int outside[$] = '{'h180, 'h00f, 'h1a0};
  start_test("barrier_outside_other_thread");
  window_load_and_consumer(0, WindowLoad, WindowConsumer, WindowLoadRegister, WindowConsumerRegister);

  // Thread 0's mispredict in v, then thread 1's from v+3
  put_verdict(0, WindowLoad, 1);
  advance();
  advance();
  expect_barrier_of(0, 'h010, "v+1");
  advance();
  advance();
  expect_shown(0, '{WindowConsumer}, "v+3");
  foreach (outside[i]) begin
    put_verdict(1, outside[i], 1);
    advance();
    advance();
    expect_refetch(1, 1, outside[i], $sformatf("thread 1, v+1 of 0x%03h", outside[i]));
    expect_refetch(0, 0, 0, $sformatf("thread 0, v+1 of thread 1's 0x%03h", outside[i]));
    expect_barrier(1, 0, 0, $sformatf("thread 1, v+1 of 0x%03h", outside[i]));
    expect_barrier_of(0, 'h010, $sformatf("thread 0, v+1 of thread 1's 0x%03h", outside[i]));
    expect_only_request(0, WindowConsumer, $sformatf("v+1 of thread 1's 0x%03h", outside[i]));
    check(shown_of(1) == 0, "thread 1 shows a request");
    advance();
    expect_barrier(1, 0, 0, $sformatf("thread 1, v+2 of 0x%03h", outside[i]));
  end

  // Accept thread 0's consumer
  window_accept(0, WindowConsumer, 'h010, 0, "after thread 1's verdicts");
  window_barrier_falls(0, WindowConsumer, 'h010, "barrier_outside_other_thread");
  expect_counter(1, CntBarrier, 0, "no barrier cycle of thread 1");
  expect_counter(1, CntRefetch, outside.size(), "thread 1 reports");
  expect_counter(0, CntRefetch, 0, "no thread 0 report");
  expect_register(RegErrors, error_bit(1, KindVerdict), "ERR_VERDICT of thread 1 only");
  finish_test("barrier_outside_other_thread");
endtask

// A mispredict outside the window and one of a load with a token in one cycle. Only the load
// with a token raises the barrier. Then three mispredicts without a token, one of them of a
// load held in the window: nothing is raised, and the report names the load of the window
// although an id outside it is older.
task automatic test_barrier_outside_same_cycle();
  localparam int NoToken = 'h090;
  start_test("barrier_outside_same_cycle");
  window_load_and_consumer(0, WindowLoad, WindowConsumer, WindowLoadRegister, WindowConsumerRegister);

  // 0x180 on port 0 and the load with a token on port 1
  put_verdict(0, 'h180, 1);
  put_verdict(0, WindowLoad, 1);
  advance();
  advance();
  expect_barrier_of(0, 'h010, "v+1, raised by the load alone");
  expect_refetch(0, 1, 'h180, "v+1, report of 0x180");
  advance();
  expect_barrier_of(0, 'h010, "v+2");
  expect_refetch(0, 0, 0, "v+2");
  advance();
  expect_barrier_of(0, 'h010, "v+3");
  expect_shown(0, '{WindowConsumer}, "v+3");
  window_accept(0, WindowConsumer, 'h010, 0, "first cycle");
  window_barrier_falls(0, WindowConsumer, 'h010, "first cycle");

  // 0x1a0 and 0x1f0 outside, and 0x090, held in the window without a token, between them.
  // 0x1a0 is the oldest of the three, but 0x090 is the only one held in the window.
  put_verdict(0, 'h1a0, 1);
  put_verdict(0, NoToken, 1);
  put_verdict(0, 'h1f0, 1);
  advance();
  expect_barrier(0, 0, 0, "second cycle, v");
  advance();
  expect_barrier(0, 0, 0, "second cycle, v+1, no load with a token");
  expect_refetch(0, 1, NoToken, "second cycle, v+1, load of the window first");
  advance();
  expect_barrier(0, 0, 0, "second cycle, v+2");
  expect_refetch(0, 0, 0, "second cycle, v+2");
  advance();
  expect_barrier(0, 0, 0, "second cycle, v+3");
  expect_counter(0, CntRefetch, 2, "one report a cycle");
  expect_counter(0, CntErrors, 4, "ERR_VERDICT of every verdict without a token");
  expect_counter(0, CntMispredicted, 1, "the load with a token");
  finish_test("barrier_outside_same_cycle");
endtask

// A load of the window without a token (refetch-only mode) and a consumer reading it. A
// mispredict of an id outside the window, older by the age compare, on port 0 meets the
// load's mispredict on a higher port. The report names the load, and nothing is raised.
task automatic test_refetch_window_first();
  localparam int Load = 'h040;
  localparam int Consumer = 'h041;
  localparam int SecondLoad = 'h042;
  localparam int SecondConsumer = 'h043;
  start_test("refetch_window_first");
  write_register(RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
  advance();
  expect_credit(0, 0, "refetch-only mode");

  // Load and consumer, both issued
  put_dispatch(0, Load, 40, 1);
  put_dispatch(0, Consumer, 41, 0, 40);
  advance();
  put_issue(0, Load);
  advance();
  put_issue(0, Consumer);
  advance();

  // 0x030, never dispatched and older than the load, on port 0 and the load on port 1
  $display("directed refetch_window_first: mispredicts of 0x030 and 0x%03h at cycle %0d", Load, now);
  put_verdict(0, 'h030, 1);
  put_verdict(0, Load, 1);
  advance();
  expect_barrier(0, 0, 0, "v");
  expect_refetch(0, 0, 0, "v");

  // Flush after the reported load in v+1, as the core does
  put_flush(0, Consumer);
  advance();
  expect_refetch(0, 1, Load, "v+1, load of the window before the older id outside it");
  expect_barrier(0, 0, 0, "v+1, no token");
  advance();
  expect_refetch(0, 0, 0, "v+2");
  expect_barrier(0, 0, 0, "v+2");
  advance();
  expect_barrier(0, 0, 0, "v+3");

  // Second load; 0x150 and 0x1c0 lie outside the window and are older than it by the compare
  put_dispatch(0, SecondLoad, 42, 1);
  put_dispatch(0, SecondConsumer, 43, 0, 42);
  advance();
  put_issue(0, SecondLoad);
  advance();
  put_issue(0, SecondConsumer);
  advance();
  $display("directed refetch_window_first: mispredicts of 0x150, 0x1c0 and 0x%03h at cycle %0d",
           SecondLoad, now);
  put_verdict(0, 'h150, 1);
  put_verdict(0, 'h1c0, 1);
  put_verdict(0, SecondLoad, 1);
  advance();
  expect_barrier(0, 0, 0, "second load, v");
  put_flush(0, SecondConsumer);
  advance();
  expect_refetch(0, 1, SecondLoad, "second load, v+1, load of the window on port 2");
  expect_barrier(0, 0, 0, "second load, v+1");
  advance();
  expect_refetch(0, 0, 0, "second load, v+2");
  expect_barrier(0, 0, 0, "second load, v+2");
  advance_idle(4, '1);
  expect_barrier(0, 0, 0, "after the second load");

  expect_never_shown(0, Consumer, "consumer of a load without a token");
  expect_never_shown(0, SecondConsumer, "consumer of a load without a token");
  expect_counter(0, CntRefetch, 2, "one report per cycle of verdicts");
  expect_counter(0, CntErrors, 3, "ERR_VERDICT of each id outside the window");
  expect_counter(0, CntNoToken, 2, "the two loads");
  expect_counter(0, CntMispredicted, 0, "no token, nothing counted");
  expect_counter(0, CntBarrier, 0, "no barrier cycle");
  expect_register(RegErrors, error_bit(0, KindVerdict), "ERR_VERDICT only, refetch-only mode");
  finish_test("refetch_window_first");
endtask

// Check whether the request slots of the coming cycle show an entry
function automatic bit presents(bit thread, int rob);
  for (int i = 0; i < NumSlots; i++)
    if (request_o[i].valid && request_o[i].thread == thread && request_o[i].rob_id == rob_id_t'(rob))
      return 1;
  return 0;
endfunction

// Mispredict a load with a token that marks its consumer, then accept the consumer in cycle
// a while a mispredict without a token arrives. The barrier is kept in a+1 for the entry
// pending at the start of a, and falls in a+2 as it would without that verdict.
task automatic keep_accept_round(int load, int consumer, int verdict_rob, bit flush_after, string what);
  int unsigned waited = 0;
  put_verdict(0, load, 1);
  advance();
  advance();
  expect_barrier(0, 1, load, {what, ", v+1"});
  advance();
  check(model.is_pending(0, consumer), {what, ": consumer not pending after the match"});

  // Refuse until the consumer is presented
  while (!presents(0, consumer) && waited < 6) begin
    advance();
    waited++;
  end
  check(presents(0, consumer), {what, ": consumer never presented"});

  // Cycle a: acceptance and the verdict without a token
  $display("directed keep_needs_token: %s, acceptance and mispredict of 0x%03h at cycle %0d", what,
           verdict_rob, now);
  put_accept(0, '{consumer});
  put_verdict(0, verdict_rob, 1);
  advance();
  check(shows(0, consumer), {what, ": consumer not shown in a"});
  expect_barrier(0, 1, load, {what, ", a"});
  if (flush_after) put_flush(0, verdict_rob + 1);
  advance();
  expect_barrier(0, 1, load, {what, ", a+1, consumer pending at the start of a"});
  expect_refetch(0, 1, verdict_rob, {what, ", a+1"});
  advance();
  expect_barrier(0, 0, 0, {what, ", a+2, the verdict of a found no token"});
  advance();
  expect_barrier(0, 0, 0, {what, ", a+3"});
  check(model.pending_count(0) == 0, {what, ": entries still pending"});
endtask

// A barrier kept only by a pending entry falls in a+2 after the last acceptance in a, also
// when a mispredict without a token (outside the window, then a load beyond credit) arrives
// in a
task automatic test_keep_needs_token();
  start_test("keep_needs_token");

  // Load 0x020 and its consumer; 0x180 lies outside the window
  put_dispatch(0, 'h020, 20, 1);
  put_dispatch(0, 'h021, 21, 0, 20);
  advance();
  put_issue(0, 'h020);
  put_issue(0, 'h021);
  advance();
  keep_accept_round('h020, 'h021, 'h180, 0, "outside the window");

  // Load 0x030 with a token and its consumer, then 0x032 without a token in refetch-only mode
  put_dispatch(0, 'h030, 30, 1);
  put_dispatch(0, 'h031, 31, 0, 30);
  advance();
  put_issue(0, 'h030);
  put_issue(0, 'h031);
  advance();
  write_register(RegCtrl, ReplayCtrlEnable | ReplayCtrlRefetchOnly);
  put_dispatch(0, 'h032, 32, 1);
  advance();
  put_issue(0, 'h032);
  advance();
  keep_accept_round('h030, 'h031, 'h032, 1, "load without a token");

  expect_accepted_once(0, 'h021, "first consumer");
  expect_accepted_once(0, 'h031, "second consumer");
  expect_counter(0, CntMispredicted, 2, "the two loads with tokens");
  expect_counter(0, CntRefetch, 2, "0x180 and 0x032");
  expect_counter(0, CntNoToken, 1, "0x032");
  expect_counter(0, CntErrors, 1, "ERR_VERDICT of 0x180");
  expect_register(RegErrors, error_bit(0, KindVerdict), "ERR_VERDICT of 0x180 only");
  finish_test("keep_needs_token");
endtask

// Free one token of a thread whose sixteen are live, by a correct verdict of load rob
task automatic free_one_token(int rob);
  put_verdict(0, rob, 0);
  advance();
  advance();
  advance();
  expect_credit(0, 1, $sformatf("token of 0x%03h freed", rob));
endtask

// Mispredicts of loads of the window beyond credit raise no barrier: alone, beside a counted
// mispredict of a younger load with a token in the same cycle, and in the cycle after one.
// The core flushes after every reported load, as rule C10 asks.
task automatic test_no_token_no_barrier();
  start_test("no_token_no_barrier");
  dispatch_loads(0, 'h000, 16, 0);
  advance();
  expect_credit(0, 0, "sixteen tokens live");

  // Alone
  put_dispatch(0, 'h010, 16, 1);
  advance();
  put_issue(0, 'h010);
  advance();
  put_verdict(0, 'h010, 1);
  advance();
  expect_barrier(0, 0, 0, "alone, v");
  put_flush(0, 'h011);
  advance();
  expect_refetch(0, 1, 'h010, "alone, v+1");
  expect_barrier(0, 0, 0, "alone, v+1");
  advance();
  expect_refetch(0, 0, 0, "alone, v+2");
  expect_barrier(0, 0, 0, "alone, v+2");
  advance();
  expect_barrier(0, 0, 0, "alone, v+3");

  // Same cycle: 0x011 without a token on port 0, the younger 0x012 with one on port 1
  put_dispatch(0, 'h011, 17, 1);
  advance();
  free_one_token('h000);
  put_dispatch(0, 'h012, 18, 1);
  advance();
  expect_credit(0, 1, "grant of 0x012 in this cycle");
  put_issue(0, 'h011);
  put_issue(0, 'h012);
  advance();
  expect_credit(0, 0, "0x012 holds the last token");
  put_verdict(0, 'h011, 1);
  put_verdict(0, 'h012, 1);
  advance();
  expect_barrier(0, 0, 0, "same cycle, v");
  put_flush(0, 'h012);
  advance();
  expect_barrier(0, 1, 'h012, "same cycle, v+1, the load with a token only");
  expect_refetch(0, 1, 'h011, "same cycle, v+1");
  advance();
  expect_barrier(0, 0, 0, "same cycle, v+2, the flush of v+1 squashed the barrier and the load");
  expect_refetch(0, 0, 0, "same cycle, v+2");
  expect_credit(0, 1, "token of 0x012 freed by the flush");
  advance();
  expect_barrier(0, 0, 0, "same cycle, v+3");

  // Next cycle: 0x014 with a token in v, the older 0x013 without one in v+1
  put_dispatch(0, 'h012, 18, 1);
  put_dispatch(0, 'h013, 19, 1);
  advance();
  free_one_token('h001);
  put_dispatch(0, 'h014, 20, 1);
  advance();
  put_issue(0, 'h013);
  put_issue(0, 'h014);
  advance();
  put_verdict(0, 'h014, 1);
  advance();
  expect_barrier(0, 0, 0, "next cycle, v");
  put_verdict(0, 'h013, 1);
  advance();
  expect_barrier(0, 1, 'h014, "next cycle, v+1");
  expect_refetch(0, 0, 0, "next cycle, v+1");
  put_flush(0, 'h014);
  advance();
  expect_barrier(0, 1, 'h014, "next cycle, v+2, kept for the match of 0x014 only");
  expect_refetch(0, 1, 'h013, "next cycle, v+2");
  advance();
  expect_barrier(0, 0, 0, "next cycle, v+3, no token found in v+1");
  advance();
  expect_barrier(0, 0, 0, "next cycle, v+4");

  expect_counter(0, CntRefetch, 3, "one report per load without a token");
  expect_counter(0, CntNoToken, 3, "0x010, 0x011 and 0x013");
  expect_counter(0, CntGranted, 19, "sixteen, 0x012 twice and 0x014");
  expect_counter(0, CntCorrect, 2, "the two freeing verdicts");
  expect_counter(0, CntMispredicted, 1, "0x014; 0x012 squashed in its match cycle");
  expect_counter(0, CntBarrier, 3, "v+1 of the same cycle, v+1 and v+2 of the next");
  expect_counter(0, CntErrors, 3, "ERR_NO_CREDIT of each load without a token");
  expect_register(RegErrors, error_bit(0, KindNoCredit), "ERR_NO_CREDIT only");
  finish_test("no_token_no_barrier");
endtask

// A mispredict of a load whose token a counted verdict freed is dropped as freed and raises
// nothing, after a correct verdict and after a counted mispredict
task automatic test_late_verdict_freed_token();
  localparam int CorrectLoad = 'h050;
  localparam int CorrectConsumer = 'h051;
  localparam int MispredictedLoad = 'h052;
  localparam int MispredictedConsumer = 'h053;
  start_test("late_verdict_freed_token");
  put_dispatch(0, CorrectLoad, 50, 1);
  put_dispatch(0, CorrectConsumer, 51, 0, 50);
  put_dispatch(0, MispredictedLoad, 52, 1);
  put_dispatch(0, MispredictedConsumer, 53, 0, 52);
  advance();
  issue_all(0, '{CorrectLoad, CorrectConsumer, MispredictedLoad, MispredictedConsumer});

  // Correct verdict, then a mispredict two cycles after its match
  put_verdict(0, CorrectLoad, 0);
  advance();
  advance();
  advance();
  expect_credit(0, 15, "token of the correct verdict freed");
  put_verdict(0, CorrectLoad, 1);
  advance();
  expect_barrier(0, 0, 0, "after the correct verdict, v");
  advance();
  expect_barrier(0, 0, 0, "after the correct verdict, v+1, token freed");
  expect_refetch(0, 0, 0, "after the correct verdict, v+1, the entry had a token");
  advance();
  expect_barrier(0, 0, 0, "after the correct verdict, v+2");
  check(model.pending_count(0) == 0, "dropped verdict marked an entry");

  // Counted mispredict, its replay, then a second mispredict
  put_verdict(0, MispredictedLoad, 1);
  advance();
  advance();
  expect_barrier_of(0, MispredictedConsumer, "counted mispredict, v+1");
  window_accept(0, MispredictedConsumer, MispredictedConsumer, 0, "counted mispredict");
  window_barrier_falls(0, MispredictedConsumer, MispredictedConsumer, "counted mispredict");
  put_verdict(0, MispredictedLoad, 1);
  advance();
  expect_barrier(0, 0, 0, "after the counted mispredict, v");
  advance();
  expect_barrier(0, 0, 0, "after the counted mispredict, v+1, token freed");
  expect_refetch(0, 0, 0, "after the counted mispredict, v+1");
  advance();
  expect_barrier(0, 0, 0, "after the counted mispredict, v+2");
  advance_idle(4, '1);
  expect_barrier(0, 0, 0, "at the end");

  expect_never_shown(0, CorrectConsumer, "consumer of the correct load");
  expect_counter(0, CntCorrect, 1, "first verdict of 0x050");
  expect_counter(0, CntMispredicted, 1, "first mispredict of 0x052");
  expect_counter(0, CntDroppedFreed, 2, "the two late verdicts");
  expect_counter(0, CntRefetch, 0, "no refetch report");
  expect_counter(0, CntAccepted, 1, "the consumer of 0x052");
  expect_register(RegErrors, 0, "dropped verdicts are no protocol error");
  finish_test("late_verdict_freed_token");
endtask
