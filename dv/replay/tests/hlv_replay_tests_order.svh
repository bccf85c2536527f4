// Directed replay tests of ids that the age compare does not order

function automatic string rob_list_text(int robs[$]);
  string text = "";
  foreach (robs[i]) begin
    if (i != 0) text = {text, " "};
    text = {text, $sformatf("0x%03h", robs[i])};
  end
  return {"{", text, "}"};
endfunction

// Dispatch loads four a cycle, held in the window. Loads without a prediction give a refetch
// report on a mispredict, and loads with a prediction take a token each.
task automatic dispatch_in_window(bit thread, int robs[$], bit predicted = 0);
  foreach (robs[i]) begin
    put_dispatch(thread, robs[i], -1, predicted);
    if (dispatch_used == NumDispatch || i == robs.size() - 1) advance();
  end
endtask

// Mispredicts on ports in list order. Loads without a token give a refetch report that
// names oldest (none when oldest is negative), and loads with a live token raise the barrier
// to the instruction after barrier_load.
task automatic refetch_round(bit thread, int robs[$], int oldest, string what, int barrier_load = -1);
  bit raised = barrier_load >= 0;
  bit reported = oldest >= 0;
  $display("directed: %s, T%0d mispredicts %s on ports 0 up at cycle %0d", what, thread,
           rob_list_text(robs), now);
  foreach (robs[i]) put_verdict(thread, robs[i], 1);
  advance();
  expect_refetch(thread, 0, 0, {what, ", verdict cycle"});
  expect_barrier(thread, 0, 0, {what, ", verdict cycle"});

  // Check the report and the barrier of v+1
  advance();
  expect_refetch(thread, reported, reported ? oldest : 0, {what, ", v+1"});
  expect_barrier(thread, raised, barrier_load, {what, ", v+1"});

  // Keep a raised barrier while the verdicts are in their match cycle
  advance();
  expect_refetch(thread, 0, 0, {what, ", v+2, one cycle only"});
  expect_barrier(thread, raised, barrier_load, {what, ", v+2"});
  advance();
  expect_barrier(thread, 0, 0, {what, ", v+3, nothing pending"});
endtask

// Two mispredicts on one index with the other wrap bit, which neither compare orders. Neither
// load has a token, so no barrier rises.
task automatic test_unordered_refetch_pair();
  int pair[$];
  start_test("unordered_refetch_pair");

  // Take the lower port, which both orders put first
  pair = '{'h005, 'h105};
  refetch_round(0, pair, 'h005, "0x005 and 0x105");
  pair = '{'h105, 'h005};
  refetch_round(0, pair, 'h105, "0x105 and 0x005");

  // Thread 1, with a barrier id that carries into the wrap bit
  pair = '{'h1ff, 'h0ff};
  refetch_round(1, pair, 'h1ff, "0x1ff and 0x0ff");
  expect_barrier(0, 0, 0, "thread 0 after the thread 1 pair");

  // Every verdict is a protocol error, and each pair gives one report
  advance_idle(2);
  expect_counter(0, CntRefetch, 2, "one report per pair");
  expect_counter(1, CntRefetch, 1, "one report per pair");
  expect_counter(0, CntErrors, 4, "two ERR_VERDICT a pair");
  expect_counter(1, CntErrors, 2, "two ERR_VERDICT a pair");
  expect_counter(0, CntBarrier, 0, "no barrier from loads without a token");
  expect_counter(1, CntBarrier, 0, "no barrier from loads without a token");
  expect_register(RegErrors, error_bit(0, KindVerdict) | error_bit(1, KindVerdict), "ERR_VERDICT");
  finish_test("unordered_refetch_pair");
endtask

// Three mispredicts of which one pair ties. One id has no older id among the three. No load
// has a token, so no barrier rises.
task automatic test_unordered_refetch_three();
  int robs[$];
  start_test("unordered_refetch_three");

  // 0x005 is older than 0x007, which is older than 0x105
  robs = '{'h105, 'h005, 'h007};
  refetch_round(0, robs, 'h005, "0x105, 0x005, 0x007");
  robs = '{'h007, 'h105, 'h005};
  refetch_round(0, robs, 'h005, "0x007, 0x105, 0x005");
  robs = '{'h005, 'h007, 'h105};
  refetch_round(0, robs, 'h005, "0x005, 0x007, 0x105");

  // 0x105 is older than 0x003, which is older than 0x005
  robs = '{'h005, 'h105, 'h003};
  refetch_round(0, robs, 'h105, "0x005, 0x105, 0x003");
  robs = '{'h003, 'h005, 'h105};
  refetch_round(0, robs, 'h105, "0x003, 0x005, 0x105");
  robs = '{'h105, 'h003, 'h005};
  refetch_round(0, robs, 'h105, "0x105, 0x003, 0x005");

  advance_idle(2);
  expect_counter(0, CntRefetch, 6, "one report per cycle of verdicts");
  expect_counter(0, CntErrors, 18, "three ERR_VERDICT a cycle");
  expect_counter(0, CntBarrier, 0, "no barrier from loads without a token");
  finish_test("unordered_refetch_three");
endtask

// Three mispredicts whose ids compare in a circle, so every one has an older one and the
// lowest port is taken. The rounds run first with no load in the window, then with the three
// held in it without a token, and last with the three holding tokens. Loads 0x010, 0x0d8 and
// 0x1a0 in flight together put the thread past its limit of 256, the only way their barrier
// ids 0x011, 0x0d9 and 0x1a1 can meet. The barrier then takes the lowest port's id.
task automatic test_unordered_refetch_circle();
  int robs[$];
  int circle[$] = '{'h010, 'h0d8, 'h1a0};
  start_test("unordered_refetch_circle");

  // 0x010 before 0x0d8 before 0x1a0 before 0x010, in each rotation
  robs = '{'h010, 'h0d8, 'h1a0};
  refetch_round(0, robs, 'h010, "0x010, 0x0d8, 0x1a0");
  robs = '{'h0d8, 'h1a0, 'h010};
  refetch_round(0, robs, 'h0d8, "0x0d8, 0x1a0, 0x010");
  robs = '{'h1a0, 'h010, 'h0d8};
  refetch_round(0, robs, 'h1a0, "0x1a0, 0x010, 0x0d8");
  robs = '{'h0d8, 'h010, 'h1a0};
  refetch_round(1, robs, 'h0d8, "0x0d8, 0x010, 0x1a0");

  // Held in the window without a token: the report takes the same pick, and nothing is raised
  dispatch_in_window(0, circle);
  dispatch_in_window(1, circle);
  robs = '{'h010, 'h0d8, 'h1a0};
  refetch_round(0, robs, 'h010, "in the window, 0x010, 0x0d8, 0x1a0");
  robs = '{'h0d8, 'h1a0, 'h010};
  refetch_round(0, robs, 'h0d8, "in the window, 0x0d8, 0x1a0, 0x010");
  robs = '{'h1a0, 'h010, 'h0d8};
  refetch_round(0, robs, 'h1a0, "in the window, 0x1a0, 0x010, 0x0d8");
  robs = '{'h0d8, 'h010, 'h1a0};
  refetch_round(1, robs, 'h0d8, "in the window, 0x0d8, 0x010, 0x1a0");

  // Loads with tokens, dispatched afresh for each round: barrier ids in the same circle
  dispatch_in_window(0, circle, 1);
  robs = '{'h010, 'h0d8, 'h1a0};
  refetch_round(0, robs, -1, "tokens, 0x010, 0x0d8, 0x1a0", 'h010);
  dispatch_in_window(0, circle, 1);
  robs = '{'h0d8, 'h1a0, 'h010};
  refetch_round(0, robs, -1, "tokens, 0x0d8, 0x1a0, 0x010", 'h0d8);
  dispatch_in_window(0, circle, 1);
  robs = '{'h1a0, 'h010, 'h0d8};
  refetch_round(0, robs, -1, "tokens, 0x1a0, 0x010, 0x0d8", 'h1a0);
  dispatch_in_window(1, circle, 1);
  robs = '{'h0d8, 'h010, 'h1a0};
  refetch_round(1, robs, -1, "tokens, 0x0d8, 0x010, 0x1a0", 'h0d8);

  advance_idle(2);
  expect_counter(0, CntRefetch, 6, "one report per cycle of verdicts without a token");
  expect_counter(1, CntRefetch, 2, "one report per cycle of verdicts without a token");
  expect_counter(0, CntErrors, 18, "ERR_VERDICT of every verdict without a token");
  expect_counter(1, CntErrors, 6, "ERR_VERDICT of every verdict without a token");
  expect_counter(0, CntMispredicted, 9, "every load with a token");
  expect_counter(1, CntMispredicted, 3, "every load with a token");
  expect_counter(0, CntBarrier, 6, "two barrier cycles per round with tokens");
  expect_counter(1, CntBarrier, 2, "two barrier cycles per round with tokens");
  finish_test("unordered_refetch_circle");
endtask

// A barrier kept for a pending consumer meets the raising ids of loads with live tokens. Load
// First (0x010) and its consumer are issued, and the mispredict of First raises 0x011 and
// marks the consumer, whose requests are refused. Loads of older are dispatched with tokens
// before First, and loads of younger in First's match cycle, when First may commit and its
// index be reused. Then robs mispredict on ports in list order: loads of older and younger
// raise, every other id finds no token and gives a refetch report (refetch_rob, or none when
// negative). The barrier must name barrier_rob until the consumer is accepted.
task automatic kept_round(int robs[$], int older[$], int younger[$], int barrier_rob,
                          int refetch_rob, string what);
  localparam int First = 'h010;
  localparam int Consumer = 'h011;
  localparam int FirstRegister = 60;
  int unsigned accepted_before;
  bit accepted;
  $display("directed: %s, kept barrier 0x%03h, then mispredicts %s at cycle %0d", what,
           First + 1, rob_list_text(robs), now);
  accepted_before = times_accepted(0, Consumer);
  foreach (older[i]) put_dispatch(0, older[i], FirstRegister + 2 + i, 1);
  put_dispatch(0, First, FirstRegister, 1);
  put_dispatch(0, Consumer, FirstRegister + 1, 0, FirstRegister);
  advance();
  put_issue(0, First);
  put_issue(0, Consumer);
  advance();

  // Mispredict First in v0, dispatch the younger loads in its match cycle
  put_verdict(0, First, 1);
  advance();
  foreach (younger[i]) put_dispatch(0, younger[i], FirstRegister + 4 + i, 1);
  advance();
  expect_barrier(0, 1, First, {what, ", barrier of First"});
  expect_refetch(0, 0, 0, {what, ", First had a token"});
  check(model.is_pending(0, Consumer), {what, ": consumer not pending after First's match"});

  // Rank the raising ids with the kept one
  foreach (robs[i]) put_verdict(0, robs[i], 1);
  advance();
  expect_barrier(0, 1, First, {what, ", verdict cycle"});
  advance();
  expect_barrier_id(barrier_rob, {what, ", v+1"});
  expect_refetch(0, refetch_rob >= 0, refetch_rob >= 0 ? refetch_rob : 0, {what, ", v+1"});
  advance();
  expect_barrier_id(barrier_rob, {what, ", v+2, consumer pending"});
  expect_refetch(0, 0, 0, {what, ", v+2"});

  // Accept the consumer; the barrier is kept in a+1 and falls in a+2
  accepted = 0;
  for (int k = 0; k < 4 && !accepted; k++) begin
    put_ready('1);
    advance();
    expect_barrier_id(barrier_rob, $sformatf("%s, acceptance cycle %0d", what, k));
    expect_only_request(0, Consumer, $sformatf("%s, acceptance cycle %0d", what, k));
    accepted = shows(0, Consumer);
  end
  check(accepted, {what, ": consumer not shown in four cycles"});
  advance();
  expect_barrier_id(barrier_rob, {what, ", a+1"});
  advance();
  expect_barrier(0, 0, 0, {what, ", a+2, nothing pending"});
  check(times_accepted(0, Consumer) == accepted_before + 1, {what, ": consumer not accepted once"});
endtask

// 0x111 ties with the kept 0x011 and ranks behind it. 0x109 is younger than 0x011. Loads
// 0x108 and 0x110 hold tokens while First's consumer 0x011 is the oldest in flight, which is
// 256 instructions in flight, within the limit.
task automatic test_unordered_barrier_kept();
  start_test("unordered_barrier_kept");
  kept_round('{'h110, 'h108}, '{}, '{'h108, 'h110}, 'h011, -1, "kept, 0x110 and 0x108");
  kept_round('{'h108, 'h110}, '{}, '{'h108, 'h110}, 'h011, -1, "kept, 0x108 and 0x110");

  advance_idle(2);
  expect_counter(0, CntRefetch, 0, "loads with tokens only");
  expect_counter(0, CntMispredicted, 6, "First and two loads per round");
  expect_counter(0, CntAccepted, 2, "the consumer once per round");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("unordered_barrier_kept");
endtask

// 0x00f is older than the kept 0x011, which ranks before 0x111, and 0x111 is older than
// 0x00f: a circle, so the barrier takes the raising id of port 0. Loads 0x00e and 0x110 hold
// tokens together, which puts 259 ids in flight, past the limit of 256. Only a core past that
// limit can give this case.
task automatic test_unordered_barrier_kept_circle();
  start_test("unordered_barrier_kept_circle");
  kept_round('{'h110, 'h00e}, '{'h00e}, '{'h110}, 'h111, -1, "kept, 0x110 and 0x00e");
  kept_round('{'h00e, 'h110}, '{'h00e}, '{'h110}, 'h00f, -1, "kept, 0x00e and 0x110");

  advance_idle(2);
  expect_counter(0, CntRefetch, 0, "loads with tokens only");
  expect_counter(0, CntMispredicted, 6, "First and two loads per round");
  expect_counter(0, CntAccepted, 2, "the consumer once per round");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("unordered_barrier_kept_circle");
endtask

// Mispredicts of 0x1a0 and 0x0a0 beside the kept barrier 0x011. Their raising ids 0x1a1 and
// 0x0a1 tie, but they can no longer meet: both loads sit on index 0x0a0, so a dispatch of one
// frees the other's token, and only a load with a live token raises. The held load has a
// token and the other gives a refetch report. With 0x1a0 held (older than First, within the
// limit), 0x1a1 is older than the kept 0x011 and takes the barrier. With 0x0a0 held, 0x0a1 is
// younger and the kept id stays.
task automatic test_unordered_barrier_raising_tie();
  start_test("unordered_barrier_raising_tie");
  kept_round('{'h1a0, 'h0a0}, '{'h1a0}, '{}, 'h1a1, 'h0a0, "kept, 0x1a0 held and 0x0a0");
  kept_round('{'h0a0, 'h1a0}, '{'h1a0}, '{}, 'h1a1, 'h0a0, "kept, 0x0a0 and 0x1a0 held");
  kept_round('{'h1a0, 'h0a0}, '{}, '{'h0a0}, 'h011, 'h1a0, "kept, 0x1a0 and 0x0a0 held");
  kept_round('{'h0a0, 'h1a0}, '{}, '{'h0a0}, 'h011, 'h1a0, "kept, 0x0a0 held and 0x1a0");

  advance_idle(2);
  expect_counter(0, CntRefetch, 4, "one report per round");
  expect_counter(0, CntErrors, 4, "ERR_VERDICT of the load outside the window");
  expect_counter(0, CntMispredicted, 8, "First and the held load per round");
  expect_counter(0, CntAccepted, 4, "the consumer once per round");
  finish_test("unordered_barrier_raising_tie");
endtask

// Three loads of a full window mispredict while the barrier stands at the oldest. The
// youngest raises 0x101, which ties with the kept 0x001, and the other two lie between.
task automatic test_barrier_tie_three_raising();
  localparam int Load = 'h000;
  localparam int KeptBarrier = 'h001;
  localparam int Middle = 'h080;
  localparam int MiddleConsumer = 'h081;
  localparam int Late = 'h0c0;
  localparam int Youngest = 'h100;
  localparam int LoadRegister = 1;
  localparam int MiddleRegister = 10;
  int unsigned accepted_all;
  start_test("barrier_tie_three_raising");

  // Load L and consumers 1 to 3, all issued, then mispredict L
  put_dispatch(0, Load, LoadRegister, 1);
  for (int rob = 1; rob <= 3; rob++) put_dispatch(0, rob, LoadRegister + rob, 0, LoadRegister);
  advance();
  issue_all(0, '{0, 1, 2, 3});
  put_verdict(0, Load, 1);
  advance();
  advance();
  expect_barrier_id(KeptBarrier, "v+1 of L");
  advance();

  // Fill the window behind the committed L while every request is refused
  $display("directed barrier_tie_three_raising: filling the window from cycle %0d", now);
  for (int rob = 4; rob <= Youngest; rob++) begin
    case (rob)
      Middle: put_dispatch(0, rob, MiddleRegister, 1);
      MiddleConsumer: put_dispatch(0, rob, MiddleRegister + 1, 0, MiddleRegister);
      Late: put_dispatch(0, rob, MiddleRegister + 2, 1);
      Youngest: put_dispatch(0, rob, MiddleRegister + 3, 1);
      default: put_dispatch(0, rob, -1);
    endcase
    if (dispatch_used == NumDispatch || rob == Youngest) advance();
  end
  put_issue(0, Middle);
  put_issue(0, Late);
  put_issue(0, Youngest);
  advance();
  put_issue(0, MiddleConsumer);
  advance();
  expect_barrier_id(KeptBarrier, "window full");
  expect_credit(0, 13, "three tokens live");
  check(model.pending_count(0) == 3, "consumers of L not pending before the three mispredicts");

  // Mispredict the three loads in one cycle, the tying id on the lowest port
  $display("directed barrier_tie_three_raising: mispredicts of 0x%03h, 0x%03h and 0x%03h at cycle %0d",
           Youngest, Middle, Late, now);
  put_verdict(0, Youngest, 1);
  put_verdict(0, Middle, 1);
  put_verdict(0, Late, 1);
  advance();
  expect_barrier_id(KeptBarrier, "verdict cycle");
  advance();
  expect_barrier_id(KeptBarrier, "v+1, kept 0x001 before 0x081, 0x0c1 and 0x101");
  advance();
  expect_barrier_id(KeptBarrier, "v+2");
  expect_credit(0, 16, "three tokens freed by the match");
  check(model.is_pending(0, MiddleConsumer), "consumer of the middle load not pending after its match");
  expect_refetch(0, 0, 0, "loads with tokens");

  // Accept the four pending entries when they are shown
  accepted_all = 0;
  for (int i = 0; i < 8 && accepted_all == 0; i++) begin
    put_accept(0, '{1, 2, 3, MiddleConsumer});
    advance();
    expect_barrier_id(KeptBarrier, $sformatf("acceptance attempt %0d", i + 1));
    if (model.pending_count(0) == 0) accepted_all = now;
  end
  check(accepted_all != 0, "pending entries not all accepted in eight cycles");
  advance();
  advance();
  expect_barrier(0, 0, 0, "two cycles after the last acceptance");
  for (int rob = 1; rob <= 3; rob++) expect_accepted_once(0, rob, "consumer of L");
  expect_accepted_once(0, MiddleConsumer, "consumer of the middle load");
  expect_counter(0, CntMispredicted, 4, "L and the three loads");
  expect_counter(0, CntAccepted, 4, "every pending entry replayed once");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("barrier_tie_three_raising");
endtask
