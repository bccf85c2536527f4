// Houilles-LVP top-level testbench

module tb_top;
  import hlv_pkg::*;
  import hlv_tb_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;
  localparam realtime SampleDelay = 0.75ns;

  logic clk_i;
  logic rst_ni;
  logic ready_o;
  hlv_lookup_req_t [NumLookupPorts-1:0] lookup_req;
  hlv_lookup_rsp_t [NumLookupPorts-1:0] lookup_rsp;
  hlv_wb_req_t [NumWbPorts-1:0] wb_req;
  hlv_mispredict_t [NumThreads-1:0] mispredict;
  hlv_commit_req_t [NumCommitPorts-1:0] commit_req;
  hlv_flush_req_t [NumThreads-1:0] flush_req;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrBits-1:0] paddr;
  logic [ApbDataBits-1:0] pwdata;
  logic [ApbDataBits/8-1:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [ApbDataBits-1:0] prdata;
  logic pslverr;

  // Clock
  initial begin
    clk_i = 0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  hlv_top dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ready_o     (ready_o),
      .lookup_req_i(lookup_req),
      .lookup_rsp_o(lookup_rsp),
      .wb_req_i    (wb_req),
      .mispredict_o(mispredict),
      .commit_req_i(commit_req),
      .flush_req_i (flush_req),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .pready_o    (pready),
      .prdata_o    (prdata),
      .pslverr_o   (pslverr)
  );

  // Environment
  hlv_scoreboard sb;
  hlv_model_set models;
  hlv_model model;
  hlv_core_bfm core;
  hlv_apb_master apb;
  string test_name;
  int unsigned seed;
  longint cycle;
  longint budget;
  int reset_cycles_left;
  int since_release;
  tb_inputs_t last_in;
  tb_outputs_t last_out;
  event cycle_end;
  bit test_done;
  int test_failures;

  // Drive the ports of one cycle
  task automatic drive(tb_inputs_t in);
    rst_ni <= in.rst_n;
    lookup_req <= in.lookup;
    wb_req <= in.wb;
    commit_req <= in.commit;
    flush_req <= in.flush;
    psel <= in.psel;
    penable <= in.penable;
    pwrite <= in.pwrite;
    paddr <= in.paddr;
    pwdata <= in.pwdata;
    pstrb <= in.pstrb;
    pprot <= in.pprot;
  endtask

  function automatic tb_outputs_t sample ();
    tb_outputs_t out;
    out.ready = ready_o;
    out.rsp = lookup_rsp;
    out.mispredict = mispredict;
    out.pready = pready;
    out.prdata = prdata;
    out.pslverr = pslverr;
    return out;
  endfunction

  // Cycle loop: responses are registered, so the core reads them before driving
  task automatic cycle_loop();
    tb_inputs_t in;
    tb_outputs_t out;
    hlv_lookup_rsp_t rsp_early[NumLookupPorts];
    hlv_mispredict_t mispredict_early[NumThreads];
    forever begin
      @(negedge clk_i);
      for (int p = 0; p < NumLookupPorts; p++) rsp_early[p] = lookup_rsp[p];
      for (int t = 0; t < NumThreads; t++) mispredict_early[t] = mispredict[t];
      core.cycle = cycle;
      core.observe_responses(rsp_early, mispredict_early);
      in = '0;
      in.rst_n = reset_cycles_left == 0;
      if (reset_cycles_left > 0) reset_cycles_left--;
      since_release = in.rst_n ? since_release + 1 : 0;
      core.generate_inputs(in);
      if (in.rst_n) apb.generate_inputs(in);
      else apb.abort();
      drive(in);
      #(SampleDelay);
      out = sample ();
      models.step(in, out);
      model = models.primary();
      if (in.rst_n) apb.observe(in, out, cycle);
      last_in  = in;
      last_out = out;
      cycle++;
      if (cycle % 2000 == 0)
        $display("[%0d] progress: %0d checks, %0d errors", cycle, sb.checks, sb.errors);
      if (cycle >= budget && !test_done) begin
        sb.error($sformatf("watchdog: test %s did not finish within %0d cycles", test_name, budget
                 ));
        finish_test();
      end
      ->cycle_end;
    end
  endtask

  function automatic void assertion_failed(string text, int index = -1);
    test_failures++;
    $display("ERROR cycle %0d: assertion: %s%s", cycle, text, index >= 0 ? $sformatf
             (" (%0d)", index) : "");
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(cycle_end);
  endtask

  // Register access through the software header's offsets
  task automatic apb_read(int address, output bit [31:0] data, output bit error,
                          input bit [2:0] prot = 3'b001);
    int id;
    tb_apb_result_t result;
    id = apb.push(0, address[ApbAddrBits-1:0], 0, 0, prot);
    while (!apb.take_result(id, result)) @(cycle_end);
    data  = result.data;
    error = result.error;
  endtask

  task automatic apb_write(int address, bit [31:0] data, output bit error,
                           input bit [3:0] strobe = 4'hF, input bit [2:0] prot = 3'b001);
    int id;
    tb_apb_result_t result;
    id = apb.push(1, address[ApbAddrBits-1:0], data, strobe, prot);
    while (!apb.take_result(id, result)) @(cycle_end);
    error = result.error;
  endtask

  task automatic reg_write(hlv_reg_key_e key, bit [31:0] data);
    bit error;
    apb_write(reg_key(key), data, error);
    sb.check(!error, $sformatf("PSLVERR on write of register key %0d", key));
  endtask

  task automatic reg_read(hlv_reg_key_e key, output bit [31:0] data);
    bit error;
    apb_read(reg_key(key), data, error);
    sb.check(!error, $sformatf("PSLVERR on read of register key %0d", key));
  endtask

  task automatic counter_read(int thread, int index, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    bit error;
    apb_read(hlv_regs_counter_offset(thread, counter_key_index(index), 0), low, error);
    sb.check(!error, $sformatf("PSLVERR on counter %0d LO", index));
    apb_read(hlv_regs_counter_offset(thread, counter_key_index(index), 1), high, error);
    sb.check(!error, $sformatf("PSLVERR on counter %0d HI", index));
    value = {high[15:0], low};
  endtask

  // Block setup
  task automatic set_mode(bit enable, bit last_value, bit profile, bit sharing);
    bit [31:0] value;
    value = 0;
    if (enable) value |= reg_key(KeyCtrlEnable);
    if (last_value) value |= reg_key(KeyCtrlLastValue);
    if (profile) value |= reg_key(KeyCtrlProfile);
    if (sharing) value |= reg_key(KeyCtrlSharing);
    reg_write(KeyRegCtrl, value);
  endtask

  task automatic wait_sweep();
    while (model.ready_cycles <= InitCycles + 1) @(cycle_end);
  endtask

  task automatic wait_sharing_effective(bit sharing);
    bit [31:0] status;
    int tries;
    tries = 0;
    do begin
      reg_read(KeyRegStatus, status);
      tries++;
    end while (((status & reg_key(
        KeyStatusSharingEffective
    )) != 0) != sharing && tries < 400);
    sb.check(tries < 400, "STATUS.SHARING_EFFECTIVE never reached the requested mode");
  endtask

  task automatic reset_block(int cycles);
    reset_cycles_left = cycles;
    while (reset_cycles_left > 0 || since_release < 1) @(cycle_end);
  endtask

  // Stop rename, let every load write back and commit, then let training drain
  task automatic drain();
    int waited;
    core.lookups_on = 0;
    core.early_commit_percent = 0;
    core.bad_wb_percent = 0;
    core.bad_commit_percent = 0;
    core.flush_percent = 0;
    core.wb_percent = 100;
    core.commit_percent = 100;
    waited = 0;
    while ((core.rob[0].size() > 0 || core.rob[1].size() > 0) && waited < 3000) begin
      @(cycle_end);
      waited++;
    end
    sb.check(waited < 3000, "drain: loads still in the ROB model after 3000 cycles");
    wait_cycles(WriteMax + 20);
  endtask

  // Every event counter, which the model checks on each read, and the fate of every update
  task automatic check_counters();
    longint value;
    longint outcomes;
    sb.check(model.training_idle(), "training still in flight when the counters are read");
    for (int t = 0; t < NumThreads; t++) begin
      outcomes = 0;
      for (int i = 0; i < NumCounters; i++) begin
        counter_read(t, i, value);
        if (i inside {CntDropQueueFull, CntDropStale, CntDropSuppressed, CntRefusals, CntTrained})
          outcomes += value;
      end
      if (!model.counters_cleared)
        sb.check(outcomes == model.updates_pushed[t], $sformatf(
                 "thread %0d: queue-full, stale, suppressed, refused and trained updates add up to %0d, %0d updates were committed",
                 t,
                 outcomes,
                 model.updates_pushed[t]
                 ));
    end
  endtask

  task automatic check_occupancy();
    bit [31:0] data;
    reg_read(KeyRegOcc0, data);
    reg_read(KeyRegOcc1, data);
  endtask

  function automatic string percent(longint part, longint whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.1f%%", 100.0 * real'(part) / real'(whole));
  endfunction

  task automatic finish_test();
    test_done = 1;
    $display(
        "SUMMARY test %s seed %0d: %0d cycles, %0d checks, %0d errors (%0d isolation), responses %0d, predictions t0 %0d t1 %0d",
        test_name, seed, cycle, sb.checks, sb.errors + test_failures, sb.isolation_errors,
        model.stat_responses, model.stat_predictions[0], model.stat_predictions[1]);
    $display("SUMMARY exact checks: %s", model.summary());
    if (models.stat_forks > 0)
      $display("SUMMARY same-cycle writebacks left %0d stored values open, %0d worlds remain",
               models.stat_forks, models.worlds.size());
    if (sb.errors + test_failures == 0) $display("RESULT PASS %s %0d", test_name, seed);
    else $display("RESULT FAIL %s %0d: %s", test_name, seed, sb.first_error);
    $finish;
  endtask

  task automatic end_test();
    drain();
    check_counters();
    check_occupancy();
    finish_test();
  endtask

  `include "hlv_tests.svh"
  `include "hlv_tests_ctx.svh"
  `include "hlv_tests_train.svh"
  `include "hlv_tests_lookup.svh"
  `include "hlv_tests_order.svh"
  `include "hlv_tests_reads.svh"
  `include "hlv_tests_nru.svh"
  `include "hlv_tests_visible.svh"
  `include "hlv_tests_reset.svh"
  `include "hlv_tests_wb_tie.svh"

  // Test selection
  initial begin
    longint budget_arg;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    budget = 200000;
    if ($value$plusargs("cycles=%d", budget_arg)) budget = budget_arg;
    sb = new();
    models = new(sb);
    model = models.primary();
    core = new(seed);
    apb = new();
    cycle = 0;
    reset_cycles_left = 4;
    since_release = 0;
    rst_ni = 1;
    lookup_req = '0;
    wb_req = '0;
    commit_req = '0;
    flush_req = '0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    $display("test %s seed %0d, budget %0d cycles", test_name, seed, budget);

    // Enter reset with a falling edge ahead of the first clock edge. rst_ni starts
    // from a random bit, and the asynchronous resets act only on its edge.
    #1ps rst_ni = 0;

    fork
      cycle_loop();
    join_none
    run_test(test_name);
    end_test();
  end

`ifndef SYNTHESIS
  // Port invariants
  for (genvar p = 0; p < NumLookupPorts; p++) begin : gen_rsp_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lookup_rsp[p].valid |-> (lookup_rsp[p].predicted == (lookup_rsp[p].reason == ReasonPredicted)))
    else assertion_failed("predicted flag and reason disagree on port", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lookup_rsp[p].valid && !lookup_rsp[p].vpq_valid |-> lookup_rsp[p].vpq_idx == 0)
    else assertion_failed("vpq_idx without entry on port", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lookup_rsp[p].valid && !lookup_rsp[p].predicted |-> lookup_rsp[p].value == 0)
    else assertion_failed("value without prediction on port", p);
  end
  assert property (@(posedge clk_i) !rst_ni |-> !ready_o)
  else assertion_failed("ready_o high during reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && penable |-> pready == ready_o)
  else assertion_failed("PREADY does not follow ready_o");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ready_o))
  else assertion_failed("ready_o unknown out of reset");
  for (genvar t = 0; t < NumThreads; t++) begin : gen_mispredict_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(mispredict[t].valid))
    else assertion_failed("mispredict valid unknown");
  end
  for (genvar p = 0; p < NumLookupPorts; p++) begin : gen_valid_known
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(lookup_rsp[p].valid))
    else assertion_failed("response valid unknown");
  end
`endif

endmodule
