// Rates and latencies of the replay engine

// Dispatch 4, issue 6 and verdicts 3 a cycle, sustained for 40 cycles
task automatic test_rate_dispatch_issue_verdict();
  localparam int Groups = 40;
  int rob_next[2];
  int preg_next;
  int group_rob[Groups][4];
  int unsigned in_flight;
  int unsigned dispatched;
  int unsigned verdicts;
  int unsigned issued_window;
  logic [47:0] count;
  longint unsigned counted;
  bit thread;
  start_test("rate_dispatch_issue_verdict");
  rob_next = '{0, 0};
  preg_next = 0;
  dispatched = 0;
  verdicts = 0;
  issued_window = 0;

  // Cycle k: dispatch group k, issue group k-1 and two older ALU results again,
  // verdicts of group k-2
  for (int k = 0; k < Groups + 2; k++) begin
    if (k < Groups) begin
      thread = k[0];
      for (int slot = 0; slot < 4; slot++) begin
        group_rob[k][slot] = rob_next[thread];
        rob_next[thread]++;
        if (slot < 3) put_dispatch(thread, group_rob[k][slot], preg_next, 1);
        else put_dispatch(thread, group_rob[k][slot], preg_next, 0, preg_next - 3);
        preg_next++;
      end
      dispatched += 4;
    end
    if (k >= 1 && k - 1 < Groups) for (int slot = 0; slot < 4; slot++) put_issue(k[0] ^ 1'b1, group_rob[k-1][slot]);
    if (k >= 2 && k - 2 < Groups) put_issue(k[0], group_rob[k-2][3]);
    if (k >= 3 && k - 3 < Groups) put_issue(k[0] ^ 1'b1, group_rob[k-3][3]);
    if (k >= 2 && k - 2 < Groups) begin
      for (int slot = 0; slot < 3; slot++)
        put_verdict(k[0], group_rob[k-2][slot], k - 2 == Groups - 1 && slot == 0);
      verdicts += 3;
    end

    if (k >= 3 && k <= Groups) issued_window += issue_used;
    advance();

    // Credit expected from the grants of the three cycles before
    for (int t = 0; t < 2; t++) begin
      in_flight = 0;
      for (int c = k - 3; c < k; c++) if (c >= 0 && c < Groups && c % 2 == t) in_flight += 3;
      expect_credit(t[0], 16 - in_flight, $sformatf("stream cycle %0d", k));
    end
    check(seen.ready, "ready_o low under traffic");
  end
  drain();

  // Every load got a token and every verdict was counted
  counted = 0;
  for (int t = 0; t < 2; t++) begin
    expect_counter(t[0], CntGranted, 60, "grants");
    expect_counter(t[0], CntNoToken, 0, "no load without token");
    read_counter(t[0], CntCorrect, count);
    counted += count;
    read_counter(t[0], CntMispredicted, count);
    counted += count;
  end
  check(counted == verdicts, $sformatf("%0d verdicts counted of %0d", counted, verdicts));
  expect_counter(1, CntMispredicted, 1, "last group's mispredict");
  expect_accepted_once(1, group_rob[Groups-1][3], "consumer issued at full rate");
  expect_register(RegErrors, 0, "no protocol error");
  $display("MEASURE dispatch_per_cycle %0.2f", real'(dispatched) / Groups);
  $display("MEASURE issue_per_cycle %0.2f", real'(issued_window) / (Groups - 2));
  $display("MEASURE verdict_per_cycle %0.2f", real'(counted) / Groups);
  check(dispatched == 4 * Groups, "dispatch rate below 4");
  check(issued_window == 6 * (Groups - 2), "issue rate below 6");
  check(real'(counted) / Groups == 3.0, "verdict rate below 3");
  finish_test("rate_dispatch_issue_verdict");
endtask

// Barrier valid in the cycle after a mispredict verdict
task automatic test_latency_barrier();
  int unsigned latency;
  start_test("latency_barrier");
  put_dispatch(0, 10, 10, 1);
  put_dispatch(1, 20, 300, 1);
  advance();
  put_issue(0, 10);
  put_issue(1, 20);
  advance();
  put_verdict(0, 10, 1);
  put_verdict(1, 20, 1);
  advance();
  expect_barrier(0, 0, 0, "verdict cycle");
  latency = 0;
  while (!seen.barrier[0].valid && latency < 8) begin
    advance();
    latency++;
  end
  expect_barrier(1, 1, 20, "thread 1 with thread 0");
  $display("MEASURE barrier_latency %0d", latency);
  check(latency == 1, $sformatf("barrier valid %0d cycles after the verdict, expected 1", latency));
  finish_test("latency_barrier");
endtask

// First request of a mispredict, the thread having no other pending entry
task automatic test_latency_first_request();
  int unsigned latency;
  int unsigned worst;
  int bases[4] = '{3, 30, 126, 250};
  start_test("latency_first_request");
  worst = 0;
  foreach (bases[i]) begin
    bit thread = i[0];
    put_dispatch(thread, bases[i], 100 + 2 * i, 1);
    put_dispatch(thread, bases[i] + 1, 101 + 2 * i, 0, 100 + 2 * i);
    advance();
    put_issue(thread, bases[i]);
    advance();
    put_issue(thread, bases[i] + 1);
    advance();
    put_verdict(thread, bases[i], 1);
    advance();
    latency = 0;
    while (shown_of(thread) == 0 && latency < 10) begin
      put_ready('1);
      advance();
      latency++;
    end
    check(shows(thread, bases[i] + 1), $sformatf("consumer of %0d not requested", bases[i]));
    check(latency == 3, $sformatf("first request %0d cycles after the verdict, expected 3", latency));
    if (latency > worst) worst = latency;
    drain();
  end
  $display("MEASURE first_request_latency %0d", worst);
  finish_test("latency_first_request");
endtask

// Load 15 and 64 consumers from 16 on; returns after the mispredict verdict
task automatic make_pending_block(bit thread, int consumers, int preg_base);
  int robs[$];
  put_dispatch(thread, 15, preg_base + 15, 1);
  for (int i = 0; i < consumers; i++) begin
    if (dispatch_used == NumDispatch) advance();
    put_dispatch(thread, 16 + i, preg_base + 16 + i, 0, preg_base + 15);
  end
  advance();
  for (int i = 0; i <= consumers; i++) robs.push_back(15 + i);
  issue_all(thread, robs);
endtask

// Four requests a cycle from one thread with 64 pending entries
task automatic test_rate_requests_one_thread();
  int unsigned cycles;
  int unsigned accepted;
  int unsigned short_cycles;
  start_test("rate_requests_one_thread");
  make_pending_block(0, 64, 0);
  put_verdict(0, 15, 1);
  advance();
  cycles = 0;
  accepted = 0;
  short_cycles = 0;
  while (shown_all() == 0 && cycles < 10) begin
    put_ready('1);
    advance();
    cycles++;
  end
  cycles = 0;
  while (shown_all() != 0 && cycles < 100) begin
    accepted += shown_of(0);
    if (shown_of(0) != 4) short_cycles++;
    cycles++;
    put_ready('1);
    advance();
  end
  check(accepted == 64, $sformatf("%0d requests accepted, expected 64", accepted));
  check(short_cycles == 0, $sformatf("%0d cycles with fewer than 4 requests", short_cycles));
  $display("MEASURE requests_per_cycle_one_thread %0.2f", real'(accepted) / cycles);
  check(cycles == 16, $sformatf("64 requests took %0d cycles, expected 16", cycles));
  drain();
  expect_counter(0, CntAccepted, 64, "accepted");
  finish_test("rate_requests_one_thread");
endtask

// At least one request a cycle for each thread while both have candidates
task automatic test_rate_requests_two_threads();
  int unsigned cycles;
  int unsigned low_cycles;
  int unsigned least;
  int unsigned remaining[2];
  start_test("rate_requests_two_threads");
  make_pending_block(0, 32, 0);
  make_pending_block(1, 32, 256);
  put_verdict(0, 15, 1);
  put_verdict(1, 15, 1);
  advance();
  cycles = 0;
  while (shown_all() == 0 && cycles < 10) begin
    put_ready('1);
    advance();
    cycles++;
  end
  remaining = '{32, 32};
  cycles = 0;
  low_cycles = 0;
  least = 4;
  while ((remaining[0] > 0 || remaining[1] > 0) && cycles < 100) begin
    if (remaining[0] > 0 && remaining[1] > 0) begin
      if (shown_of(0) < least) least = shown_of(0);
      if (shown_of(1) < least) least = shown_of(1);
      if (shown_of(0) == 0 || shown_of(1) == 0) low_cycles++;
      check(shown_all() == 4, $sformatf("cycle %0d of both threads: %0d slots valid", cycles,
                                        shown_all()));
    end
    remaining[0] -= shown_of(0);
    remaining[1] -= shown_of(1);
    cycles++;
    put_ready('1);
    advance();
  end
  check(low_cycles == 0, $sformatf("%0d cycles left a thread without a request", low_cycles));
  check(cycles == 16, $sformatf("64 requests of two threads took %0d cycles, expected 16", cycles));
  $display("MEASURE requests_per_cycle_each_thread_min %0d", least);
  $display("MEASURE requests_per_cycle_two_threads %0.2f", 64.0 / cycles);
  drain();
  expect_counter(0, CntAccepted, 32, "accepted");
  expect_counter(1, CntAccepted, 32, "accepted");
  finish_test("rate_requests_two_threads");
endtask
