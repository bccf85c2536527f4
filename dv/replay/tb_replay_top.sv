// Selective-replay engine testbench

module tb_replay_top;
  import hlv_replay_pkg::*;
  import hlv_replay_tb_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;
  localparam realtime DriveDelay = 0.1ns;
  localparam realtime SampleLead = 0.2ns;
  localparam int unsigned ApbTimeout = 64;
  localparam int unsigned DrainLimit = 20000;

  logic clk_i;
  logic rst_ni;
  logic ready_o;
  hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_i;
  logic [NumThreads-1:0][CreditBits-1:0] credit_o;
  hlv_replay_issue_t [NumIssue-1:0] issue_i;
  hlv_replay_verdict_t [NumVerdict-1:0] verdict_i;
  hlv_replay_request_t [NumSlots-1:0] request_o;
  logic [NumSlots-1:0] request_ready_i;
  hlv_replay_rob_t [NumThreads-1:0] barrier_o;
  hlv_replay_rob_t [NumThreads-1:0] refetch_o;
  hlv_replay_rob_t [NumThreads-1:0] flush_i;
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  logic [ApbAddrBits-1:0] paddr_i;
  logic [ApbDataBits-1:0] pwdata_i;
  logic [ApbDataBits/8-1:0] pstrb_i;
  logic [2:0] pprot_i;
  logic pready_o;
  logic [ApbDataBits-1:0] prdata_o;
  logic pslverr_o;

  // Clock
  initial begin
    clk_i = 0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  hlv_replay_top dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (ready_o),
      .dispatch_i     (dispatch_i),
      .credit_o       (credit_o),
      .issue_i        (issue_i),
      .verdict_i      (verdict_i),
      .request_o      (request_o),
      .request_ready_i(request_ready_i),
      .barrier_o      (barrier_o),
      .refetch_o      (refetch_o),
      .flush_i        (flush_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o)
  );

  // Environment
  hlv_replay_model model;
  hlv_replay_core core;
  bit core_on;
  hlv_replay_tb_in_t drive;
  hlv_replay_tb_out_t last_out;
  longint unsigned cycle;
  longint unsigned budget;
  int unsigned tb_errors;
  int unsigned model_errors;
  string test_name;
  int unsigned seed;
  bit last_pslverr;
  bit finished;
  bit trace;

  function automatic hlv_replay_tb_out_t sample();
    hlv_replay_tb_out_t out;
    out.ready = ready_o;
    out.credit = credit_o;
    out.request = request_o;
    out.barrier = barrier_o;
    out.refetch = refetch_o;
    out.pready = pready_o;
    out.prdata = prdata_o;
    out.pslverr = pslverr_o;
    return out;
  endfunction

  function automatic void apply(hlv_replay_tb_in_t in);
    rst_ni = in.rst_n;
    dispatch_i = in.dispatch;
    issue_i = in.issue;
    verdict_i = in.verdict;
    flush_i = in.flush;
    request_ready_i = in.request_ready;
    psel_i = in.psel;
    penable_i = in.penable;
    pwrite_i = in.pwrite;
    paddr_i = in.paddr;
    pwdata_i = in.pwdata;
    pstrb_i = in.pstrb;
    pprot_i = in.pprot;
  endfunction

  function automatic hlv_replay_tb_in_t idle_in();
    hlv_replay_tb_in_t in;
    in = '0;
    in.rst_n = 1;
    in.pprot = 3'b001;
    return in;
  endfunction

  function automatic int unsigned total_errors();
    return tb_errors + model_errors + core.errors;
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) return;
    tb_errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  task automatic conclude(bit ran_to_end);
    if (finished) return;
    finished = 1;
    $display("SUMMARY test %s seed %0d: %0d cycles, %0d errors (testbench %0d, model %0d, core %0d)",
             test_name, seed, cycle, total_errors(), tb_errors, model_errors, core.errors);
    $display("SUMMARY core: %s", core.summary());
    if (ran_to_end && total_errors() == 0) $display("RESULT PASS %s %0d", test_name, seed);
    else $display("RESULT FAIL %s %0d", test_name, seed);
    $finish;
  endtask

  // Hand one cycle to the cycle driver below and wait for its outputs. Verilator inlines
  // every task at each call site, and the directed tests call this one from hundreds of
  // places, so the cycle's body runs in a process of its own.
  hlv_replay_tb_in_t cycle_in;
  hlv_replay_tb_out_t cycle_out;
  bit cycle_busy;

  task automatic tick(input hlv_replay_tb_in_t in, output hlv_replay_tb_out_t out);
    cycle_in = in;
    cycle_busy = 1;
    wait (!cycle_busy);
    out = cycle_out;
  endtask

  // The flag starts at 0 as a 2-state bit, so no test can race an initial assignment
  initial begin
    forever begin
      wait (cycle_busy);
      run_cycle(cycle_in, cycle_out);
      cycle_busy = 0;
    end
  end

  // One cycle: the core fills its inputs from the outputs at the start of the cycle, the
  // outputs are sampled just before the rising edge and checked by the model
  task automatic run_cycle(input hlv_replay_tb_in_t in, output hlv_replay_tb_out_t out);
    hlv_replay_tb_out_t now;
    now = sample();
    if (core_on) core.step(in, now, cycle);
    drive = in;
    apply(in);
    #(2 * HalfPeriod - DriveDelay - SampleLead);
    out = sample();
    if (in.rst_n && now.ready)
      check(out.ready == now.ready && out.credit == now.credit && out.request == now.request &&
            out.barrier == now.barrier && out.refetch == now.refetch,
            "ready, credit, request, barrier or refetch output changed within the cycle");
    if (trace) hlv_replay_trace::print(in, out, cycle);
    model_errors += model.cycle(in, out, cycle);
    last_out = out;
    cycle++;
    if (cycle % 5000 == 0)
      $display("[%0d] progress: %0d errors, %s", cycle, total_errors(), core.summary());
    if (cycle >= budget) begin
      check(0, $sformatf("watchdog: test %s did not finish within %0d cycles", test_name, budget));
      conclude(0);
    end
    if (core.hung) conclude(0);
    @(posedge clk_i);
    #(DriveDelay);
  endtask

  task automatic run_cycles(int unsigned count);
    hlv_replay_tb_out_t out;
    repeat (count) tick(idle_in(), out);
  endtask

  task automatic reset_dut(int unsigned cycles);
    hlv_replay_tb_in_t in;
    hlv_replay_tb_out_t out;
    in = idle_in();
    in.rst_n = 0;
    repeat (cycles) tick(in, out);
  endtask

  // APB transfers: setup phase, then the access phase until PREADY
  task automatic apb_transfer(bit write, logic [ApbAddrBits-1:0] addr, logic [ApbDataBits-1:0] data,
                              output logic [ApbDataBits-1:0] read_data);
    hlv_replay_tb_in_t in;
    hlv_replay_tb_out_t out;
    int unsigned waited;
    in = idle_in();
    in.psel = 1;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = write ? data : '0;
    in.pstrb = write ? 4'hF : 4'h0;
    tick(in, out);
    in.penable = 1;
    waited = 0;
    do begin
      tick(in, out);
      waited++;
    end while (!out.pready && waited < ApbTimeout);
    check(out.pready, $sformatf("APB access to %h not ready within %0d cycles", addr, ApbTimeout));
    read_data = out.prdata;
    last_pslverr = out.pslverr;
  endtask

  task automatic apb_write(logic [ApbAddrBits-1:0] addr, logic [ApbDataBits-1:0] data);
    logic [ApbDataBits-1:0] unused;
    apb_transfer(1, addr, data, unused);
  endtask

  task automatic apb_read(logic [ApbAddrBits-1:0] addr, output logic [ApbDataBits-1:0] data);
    apb_transfer(0, addr, '0, data);
  endtask

  task automatic counter_read(int unsigned thread, int unsigned index, output longint unsigned value);
    logic [ApbDataBits-1:0] low;
    logic [ApbDataBits-1:0] high;
    apb_read(replay_counter_address(thread, index, 0), low);
    apb_read(replay_counter_address(thread, index, 1), high);
    value = {high[15:0], low};
  endtask

  // Stop dispatch, let everything commit, then compare the state, the credits and the counters
  task automatic drain_and_check(longint unsigned min_commits);
    int unsigned waited;
    logic [ApbDataBits-1:0] data;
    longint unsigned counters[NumThreads][NumCounters];
    bit credit_mode;
    $display("[%0d] draining: %s", cycle, core.summary());
    core.drain = 1;
    core.hold_not_ready = 0;
    core.exception_rate = 0;
    waited = 0;
    while (!core.idle() && waited < DrainLimit) begin
      run_cycles(1);
      waited++;
    end
    check(core.idle(), $sformatf("drain: instructions still in flight after %0d cycles", DrainLimit));
    run_cycles(16);

    // Architectural state and progress
    core.check_state();
    for (int t = 0; t < NumThreads; t++)
      if (core.thread_active[t])
        check(core.commits[t] >= min_commits, $sformatf(
              "thread %0d committed %0d instructions, at least %0d expected", t, core.commits[t],
              min_commits));

    // Every token returned
    apb_read(RegCtrl, data);
    credit_mode = data[0] && !data[1];
    for (int t = 0; t < NumThreads; t++) begin
      check(!last_out.barrier[t].valid, $sformatf("barrier of thread %0d still valid after the drain", t));
      if (credit_mode)
        check(last_out.credit[t] == MaxTokens, $sformatf(
              "credit_o[%0d] is %0d after the drain, %0d expected", t, last_out.credit[t],
              MaxTokens));
    end
    check(last_out.request == '0, "requests still shown after the drain");
    apb_read(RegStatus, data);
    check(data[8:4] == MaxTokens && data[16:12] == MaxTokens && data[1:0] == 0, $sformatf(
          "STATUS reads %h after the drain", data));
    apb_read(RegErrors, data);
    check(data == 0, $sformatf("ERRORS reads %h, the core follows every rule", data));

    // Event counters against the core's own counts
    for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < NumCounters; i++) counter_read(t, i, counters[t][i]);
    for (int t = 0; t < NumThreads; t++) begin
      string name;
      name = $sformatf("thread %0d", t);
      check(counters[t][CntGranted] == core.granted[t], $sformatf(
            "%s: GRANTED %0d, %0d loads marked within the credit", name, counters[t][CntGranted],
            core.granted[t]));
      check(counters[t][CntNoToken] == core.no_token[t], $sformatf(
            "%s: NO_TOKEN %0d, %0d loads marked beyond the credit", name, counters[t][CntNoToken],
            core.no_token[t]));
      check(counters[t][CntRefetch] == core.refetches_seen[t], $sformatf(
            "%s: REFETCH %0d, %0d refetch reports taken", name, counters[t][CntRefetch],
            core.refetches_seen[t]));
      check(counters[t][CntAccepted] == core.handshakes[t], $sformatf(
            "%s: ACCEPTED %0d, %0d requests accepted", name, counters[t][CntAccepted],
            core.handshakes[t]));
      check(counters[t][CntRequested] == core.requests_seen[t], $sformatf(
            "%s: REQUESTED %0d, %0d request slots seen", name, counters[t][CntRequested],
            core.requests_seen[t]));
      check(counters[t][CntBarrier] == core.barrier_cycles[t], $sformatf(
            "%s: BARRIER %0d, %0d cycles with a barrier seen", name, counters[t][CntBarrier],
            core.barrier_cycles[t]));
      check(counters[t][CntErrors] == 0, $sformatf("%s: ERRORS counter %0d", name,
                                                   counters[t][CntErrors]));
      check(counters[t][CntCorrect] + counters[t][CntMispredicted] <= core.granted[t] &&
            counters[t][CntCorrect] + counters[t][CntMispredicted] >=
            core.token_loads_committed[t], $sformatf(
            "%s: CORRECT + MISPREDICTED is %0d, outside [%0d committed, %0d granted]", name,
            counters[t][CntCorrect] + counters[t][CntMispredicted], core.token_loads_committed[t],
            core.granted[t]));
      check(counters[t][CntCorrect] + counters[t][CntMispredicted] + counters[t][CntDroppedPending]
            + counters[t][CntDroppedFreed] <= core.verdicts_with_token[t], $sformatf(
            "%s: %0d verdicts counted or dropped, %0d sent for loads with a token", name,
            counters[t][CntCorrect] + counters[t][CntMispredicted] +
            counters[t][CntDroppedPending] + counters[t][CntDroppedFreed],
            core.verdicts_with_token[t]));
      $display("[%0d] %s counters: granted %0d correct %0d mispredicted %0d dropped %0d/%0d requested %0d accepted %0d refetch %0d barrier %0d no-token %0d",
               cycle, name, counters[t][CntGranted], counters[t][CntCorrect],
               counters[t][CntMispredicted], counters[t][CntDroppedPending],
               counters[t][CntDroppedFreed], counters[t][CntRequested],
               counters[t][CntAccepted], counters[t][CntRefetch], counters[t][CntBarrier],
               counters[t][CntNoToken]);
    end
  endtask

  // Replays must have happened where predictions were wrong
  function automatic void check_replays();
    for (int t = 0; t < NumThreads; t++) begin
      if (!core.thread_active[t]) continue;
      check(core.mispredicts_sent[t] > 0, $sformatf("thread %0d sent no mispredict verdict", t));
      check(core.replays_done[t] > 0, $sformatf("thread %0d replayed nothing", t));
    end
  endfunction

  // Random traffic of a given length, then the end checks
  task automatic random_traffic(int unsigned cycles);
    core_on = 1;
    $display("[%0d] traffic for %0d cycles", cycle, cycles);
    run_cycles(cycles);
  endtask

  task automatic test_random_both();
    random_traffic(6000);
    check_replays();
    drain_and_check(1000);
  endtask

  task automatic test_random_thread0();
    core.thread_active[1] = 0;
    random_traffic(6000);
    check_replays();
    drain_and_check(1000);
    check(core.commits[1] == 0, "thread 1 committed while inactive");
  endtask

  task automatic test_random_backpressure();
    core.ready_rate = 250;
    core.accept_bound = 12;
    core_on = 1;
    for (int block = 0; block < 12; block++) begin
      if (block % 4 == 3) core.hold_not_ready = 20 + $urandom % 100;
      run_cycles(500);
    end
    check_replays();
    drain_and_check(500);
  endtask

  task automatic test_random_flushes();
    core.exception_rate = 25;
    core.branch_share = 200;
    core.store_share = 200;
    random_traffic(6000);
    check_replays();
    check(core.flushes[0] > 300 && core.flushes[1] > 300, "fewer than 300 flushes in a thread");
    drain_and_check(300);
  endtask

  task automatic test_random_rob_wrap();
    core.max_in_flight = 256;
    core.dispatch_rate = 950;
    core.commit_rate = 250;
    core.addresses = 8;
    core.stall_limit = 5000;
    random_traffic(10000);
    check_replays();
    for (int t = 0; t < NumThreads; t++)
      check(core.rob_wraps[t] >= 5, $sformatf("ROB ids of thread %0d wrapped %0d times", t,
                                               core.rob_wraps[t]));
    drain_and_check(500);
  endtask

  task automatic test_random_modes();
    logic [ApbDataBits-1:0] mode;
    logic [ApbDataBits-1:0] data;
    int unsigned order[$];

    // Draw every mode at least twice in a random order, then end enabled
    for (int unsigned value = 0; value < 11; value++) order.push_back(value % 4);
    order.shuffle();
    core_on = 1;
    for (int block = 0; block < 12; block++) begin
      run_cycles(200 + $urandom % 500);
      mode = (block == 11) ? ReplayCtrlEnable : ApbDataBits'(order[block]);
      $display("[%0d] CTRL <- %0d", cycle, mode);
      if (!mode[1]) core.refetch_only = 0;
      if (mode[0] && !mode[1]) core.expect_zero_credit = 0;
      apb_write(RegCtrl, mode);
      check(!last_pslverr, "PSLVERR on a write of CTRL");
      core.refetch_only = mode[1];
      core.expect_zero_credit = !mode[0] || mode[1];
      apb_read(RegCtrl, data);
      check(data[1:0] == mode[1:0], $sformatf("CTRL reads %h after writing %h", data, mode));
    end
    run_cycles(1000);
    check_replays();
    drain_and_check(500);
  endtask

  task automatic test_random_reset();
    logic [ApbDataBits-1:0] data;
    int unsigned replaying;
    core_on = 1;
    replaying = 0;
    for (int round = 0; round < 8; round++) begin
      int unsigned waited;
      run_cycles(300 + $urandom % 500);

      // Wait for a replay in flight, then reset the engine alone
      waited = 0;
      while (last_out.request == '0 && waited < 2000) begin
        run_cycles(1);
        waited++;
      end
      if (last_out.request != '0) replaying++;
      run_cycles($urandom % 3);
      $display("[%0d] engine reset, round %0d", cycle, round);
      reset_dut(1 + $urandom % 6);

      // Access in the first cycle after the reset ends
      apb_read(RegId, data);
      check(data == ReplayIdValue, $sformatf("ID reads %h after a reset", data));
    end
    run_cycles(1000);
    check(replaying >= 4, $sformatf("only %0d of 8 resets met a replay in flight", replaying));
    check(core.engine_resets >= 8, "fewer engine resets seen by the core than applied");
    check_replays();
    drain_and_check(500);
  endtask

  task automatic test_random_long_stall();
    int unsigned both_replaying;
    int unsigned held_rounds;
    core.stall_limit = 6000;
    held_rounds = 0;
    core_on = 1;
    both_replaying = 0;
    for (int round = 0; round < 4; round++) begin
      int unsigned waited;
      bit seen[NumThreads];
      longint unsigned flushes_before[NumThreads];
      int unsigned quiet[NumThreads];
      run_cycles(300 + $urandom % 300);

      // Hold every slot not ready from a cycle in which both threads show requests. The
      // requests are registered, so the ports show this cycle's requests before its inputs.
      waited = 0;
      while (waited < 3000) begin
        seen = '{0, 0};
        for (int s = 0; s < NumSlots; s++)
          if (request_o[s].valid) seen[request_o[s].thread] = 1;
        if (seen[0] && seen[1]) break;
        run_cycles(1);
        waited++;
      end
      if (seen[0] && seen[1]) both_replaying++;
      core.hold_not_ready = 600 + $urandom % 900;
      $display("[%0d] requests held not ready for %0d cycles", cycle, core.hold_not_ready);

      // Pending entries of a thread that is not flushed stay pending while nothing is accepted.
      // Count the flushes before the first held cycle, whose flush withdraws its requests.
      for (int t = 0; t < NumThreads; t++) flushes_before[t] = core.flushes[t];
      run_cycles(1);
      for (int t = 0; t < NumThreads; t++) begin
        seen[t] = 0;
        quiet[t] = 0;
        for (int s = 0; s < NumSlots; s++)
          if (last_out.request[s].valid && last_out.request[s].thread == t) seen[t] = 1;
      end
      if (seen[0] || seen[1]) held_rounds++;
      while (core.hold_not_ready > 0) begin
        run_cycles(1);
        for (int t = 0; t < NumThreads; t++) begin
          bit shown;
          if (!seen[t] || core.flushes[t] != flushes_before[t]) continue;
          shown = 0;
          for (int s = 0; s < NumSlots; s++)
            if (last_out.request[s].valid && last_out.request[s].thread == t) shown = 1;
          quiet[t] = shown ? 0 : quiet[t] + 1;
          check(last_out.barrier[t].valid && quiet[t] < 2, $sformatf(
                "thread %0d: barrier dropped or no request for two cycles while held not ready", t));
          if (!last_out.barrier[t].valid || quiet[t] >= 2) seen[t] = 0;
        end
      end
    end
    check(held_rounds >= 2, $sformatf("requests shown in the first held cycle of only %0d of 4 stalls",
                                      held_rounds));
    check(both_replaying >= 2, $sformatf("both threads replayed in only %0d of 4 stalls",
                                         both_replaying));
    check_replays();
    drain_and_check(300);
  endtask

  `include "hlv_replay_tests.svh"

  task automatic run_test(string name);
    case (name)
      "random_both": test_random_both();
      "random_thread0": test_random_thread0();
      "random_backpressure": test_random_backpressure();
      "random_flushes": test_random_flushes();
      "random_rob_wrap": test_random_rob_wrap();
      "random_modes": test_random_modes();
      "random_reset": test_random_reset();
      "random_long_stall": test_random_long_stall();
      default: begin
        bit found;
        run_directed(name, found);
        if (!found) begin
          check(0, $sformatf("unknown test %s", name));
          conclude(0);
        end
      end
    endcase
  endtask

  // Test selection
  initial begin
    longint unsigned budget_arg;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_both";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    budget = 200000;
    trace = $test$plusargs("trace");
    if ($value$plusargs("cycles=%d", budget_arg)) budget = budget_arg;
    void'($urandom(seed));
    model = new();
    core = new();
    core_on = 0;
    finished = 0;
    cycle = 0;
    // Enter reset with a falling edge ahead of the first clock edge. rst_ni starts
    // from a random bit, and the asynchronous resets act only on its edge.
    begin
      hlv_replay_tb_in_t in;
      in = idle_in();
      apply(in);
      #1ps;
      in.rst_n = 0;
      apply(in);
    end
    $display("test %s seed %0d, budget %0d cycles", test_name, seed, budget);
    @(posedge clk_i);
    #(DriveDelay);
    reset_dut(4);
    run_test(test_name);
    conclude(1);
  end

endmodule
