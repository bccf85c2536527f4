// Gate-level testbench of hlv_top_layout

`timescale 1ns / 1ps

module tb_gls;

  // Flattened transaction widths
  localparam LOOKUP_REQ_BITS = 81;
  localparam LOOKUP_RSP_BITS = 85;
  localparam WB_REQ_BITS = 82;
  localparam MISPREDICT_BITS = 16;
  localparam COMMIT_BITS = 17;
  localparam FLUSH_BITS = 10;

  // Response reasons
  localparam [2:0] REASON_PREDICTED = 3'd0;
  localparam [2:0] REASON_OFF = 3'd1;
  localparam [2:0] REASON_INIT = 3'd2;
  localparam [2:0] REASON_TAG_MISS = 3'd6;
  localparam [2:0] REASON_LOW_CONF = 3'd7;

  // Registers
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CTRL = 12'h004;
  localparam [11:0] REG_STATUS = 12'h010;
  localparam [11:0] REG_CNT_BASE = 12'h100;
  localparam [31:0] CTRL_ENABLE_FIVE_BIT = 32'h0000_0005;
  localparam [31:0] CTRL_SHARED_FIVE_BIT = 32'h0000_000D;

  // Event counter indices
  localparam CNT_LOOKUPS = 0;
  localparam CNT_PREDICTIONS = 1;
  localparam CNT_CORRECT = 2;
  localparam CNT_INCORRECT = 3;
  localparam CNT_COMMITTED = 4;
  localparam CNT_RSN_OFF = 5;
  localparam CNT_RSN_INIT = 6;
  localparam CNT_RSN_TAG_MISS = 10;
  localparam CNT_RSN_LOW_CONF = 11;
  localparam CNT_DROP_STALE = 13;
  localparam CNT_DROP_PROTOCOL = 15;
  localparam CNT_ALLOCATIONS = 16;
  localparam CNT_TRAINED = 18;

  // Layout configuration sizes
  localparam VPQ_PER_THREAD = 4;
  localparam NUM_SETS = 16;

  // Initialization sweep, latest line write after a commit, watchdog
  localparam SWEEP_CYCLES = 128;
  localparam TRAIN_BOUND = 202;
  localparam CYCLE_LIMIT = 20000;

  reg                          clk;
  reg                          rst_n;
  wire                         ready;
  reg  [3*LOOKUP_REQ_BITS-1:0] lookup_req;
  wire [3*LOOKUP_RSP_BITS-1:0] lookup_rsp;
  reg  [    3*WB_REQ_BITS-1:0] wb_req;
  wire [2*MISPREDICT_BITS-1:0] mispredict;
  reg  [    2*COMMIT_BITS-1:0] commit_req;
  reg  [     2*FLUSH_BITS-1:0] flush_req;
  reg                          psel;
  reg                          penable;
  reg                          pwrite;
  reg  [                 11:0] paddr;
  reg  [                 31:0] pwdata;
  reg  [                  3:0] pstrb;
  reg  [                  2:0] pprot;
  wire                         pready;
  wire [                 31:0] prdata;
  wire                         pslverr;

  hlv_top_layout dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ready_o     (ready),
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

  // Test state
  integer            cycle;
  integer            failures;
  integer            x_failures;
  integer            checked_cycles;
  reg                released;
  reg     [     2:0] rsp_expected;
  reg     [     1:0] mispredict_expected;
  reg     [8*16-1:0] test_name;

  // Response fields of one port
  function [LOOKUP_RSP_BITS-1:0] rsp_of(input integer port);
    rsp_of = lookup_rsp[port*LOOKUP_RSP_BITS+:LOOKUP_RSP_BITS];
  endfunction

  function [MISPREDICT_BITS-1:0] mispredict_of(input integer thread);
    mispredict_of = mispredict[thread*MISPREDICT_BITS+:MISPREDICT_BITS];
  endfunction

  function rsp_valid(input integer port);
    rsp_valid = lookup_rsp[port*LOOKUP_RSP_BITS+LOOKUP_RSP_BITS-1];
  endfunction

  function mispredict_valid(input integer thread);
    mispredict_valid = mispredict[thread*MISPREDICT_BITS+MISPREDICT_BITS-1];
  endfunction

  task fail(input [8*96-1:0] text);
    begin
      failures = failures + 1;
      if (failures <= 20) $display("ERROR cycle %0d: %0s", cycle, text);
    end
  endtask

  task check_known(input value, input [8*24-1:0] name, input integer index);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        x_failures = x_failures + 1;
        if (x_failures <= 20) $display("ERROR cycle %0d: %0s %0d is %b", cycle, name, index, value);
      end
    end
  endtask

  // Count one cycle and check the control outputs before the next edge
  task tick;
    integer port;
    integer thread;
    begin
      @(negedge clk);
      cycle = cycle + 1;
      if (cycle > CYCLE_LIMIT) begin
        $display("ERROR cycle %0d: watchdog expired", cycle);
        $display("gls %0s: FAIL (watchdog)", test_name);
        $finish;
      end

      // Check that every control output is known
      if (released) begin
        checked_cycles = checked_cycles + 1;
        check_known(ready, "ready_o", 0);
        check_known(pready, "pready_o", 0);
        check_known(pslverr, "pslverr_o", 0);
        for (port = 0; port < 3; port = port + 1) begin
          check_known(rsp_valid(port), "lookup_rsp_o.valid", port);
        end
        for (thread = 0; thread < 2; thread = thread + 1) begin
          check_known(mispredict_valid(thread), "mispredict_o.valid", thread);
        end
      end

      // Check that nothing arrives unasked
      if (released) begin
        for (port = 0; port < 3; port = port + 1) begin
          if (rsp_valid(port) === 1'b1 && !rsp_expected[port]) begin
            fail("response without a request");
          end
        end
        for (thread = 0; thread < 2; thread = thread + 1) begin
          if (mispredict_valid(thread) === 1'b1 && !mispredict_expected[thread]) begin
            fail("mispredict report without a mispredicted writeback");
          end
        end
      end
    end
  endtask

  task wait_cycles(input integer count);
    integer step;
    begin
      for (step = 0; step < count; step = step + 1) tick;
    end
  endtask

  // Reset from an unknown state
  task reset_block;
    begin
      rst_n = 1'b0;
      wait_cycles(8);
      if (ready !== 1'b0) fail("ready_o not low in reset");
      rst_n = 1'b1;
      tick;
      released = 1'b1;
      if (ready !== 1'b1) fail("ready_o low after reset release");
    end
  endtask

  // APB transfers
  task apb_access(input write, input [11:0] addr, input [31:0] data, output [31:0] read_data,
                  output error);
    begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = addr;
      pwdata  = data;
      tick;
      penable = 1'b1;

      // Sample the access phase once the outputs have settled
      #1;
      while (pready !== 1'b1) begin
        tick;
        #1;
      end
      read_data = prdata;
      error = pslverr;
      tick;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task apb_write(input [11:0] addr, input [31:0] data);
    reg [31:0] read_data;
    reg        error;
    begin
      $display("cycle %0d: APB write 0x%03h = 0x%08h", cycle, addr, data);
      apb_access(1'b1, addr, data, read_data, error);
      if (error !== 1'b0) fail("APB write returned an error");
    end
  endtask

  task apb_read_check(input [11:0] addr, input [31:0] expected);
    reg [31:0] read_data;
    reg        error;
    begin
      apb_access(1'b0, addr, 32'h0, read_data, error);
      $display("cycle %0d: APB read 0x%03h = 0x%08h, expected 0x%08h", cycle, addr, read_data,
               expected);
      if (error !== 1'b0) fail("APB read returned an error");
      if (read_data !== expected) fail("APB read data differs");
    end
  endtask

  task counter_check(input thread, input integer index, input [47:0] expected);
    begin
      apb_read_check(REG_CNT_BASE + 12'h100 * thread + 8 * index, expected[31:0]);
      apb_read_check(REG_CNT_BASE + 12'h100 * thread + 8 * index + 4, {16'h0, expected[47:32]});
    end
  endtask

  // Present one lookup and take its response three cycles later
  task lookup(input integer port, input thread, input [5:0] domain, input [63:0] pc,
              input [8:0] rob_id, output [LOOKUP_RSP_BITS-1:0] response);
    begin
      lookup_req[port*LOOKUP_REQ_BITS+:LOOKUP_REQ_BITS] = {1'b1, thread, domain, pc, rob_id};
      tick;
      lookup_req[port*LOOKUP_REQ_BITS+:LOOKUP_REQ_BITS] = {LOOKUP_REQ_BITS{1'b0}};
      tick;
      rsp_expected[port] = 1'b1;
      tick;
      response = rsp_of(port);
      rsp_expected[port] = 1'b0;
    end
  endtask

  task check_response(input [LOOKUP_RSP_BITS-1:0] response, input [8:0] rob_id, input [2:0] reason,
                      input vpq_valid, input [63:0] value);
    reg predicted;
    begin
      predicted = (reason == REASON_PREDICTED);
      $display(
          "cycle %0d: response valid %b predicted %b reason %0d vpq %b/%0d rob %0d value 0x%016h",
          cycle, response[84], response[83], response[82:80], response[79], response[78:73],
          response[72:64], response[63:0]);
      if (response[84] !== 1'b1) fail("response missing");
      if (response[83] !== predicted) fail("predicted flag differs");
      if (response[82:80] !== reason) fail("reason differs");
      if (response[79] !== vpq_valid) fail("vpq_valid differs");
      if (!vpq_valid && response[78:73] !== 6'd0) fail("vpq_idx not zero without an entry");
      if (response[72:64] !== rob_id) fail("rob_id differs");
      if (response[63:0] !== (predicted ? value : 64'd0)) fail("value differs");
    end
  endtask

  // Writeback of one load, then its mispredict report slot
  task writeback(input integer port, input thread, input [5:0] vpq_idx, input [8:0] rob_id,
                 input consumed, input [63:0] value, input expect_mispredict);
    reg [MISPREDICT_BITS-1:0] report;
    begin
      wb_req[port*WB_REQ_BITS+:WB_REQ_BITS] = {1'b1, thread, vpq_idx, rob_id, consumed, value};
      mispredict_expected[thread] = expect_mispredict;
      tick;
      wb_req[port*WB_REQ_BITS+:WB_REQ_BITS] = {WB_REQ_BITS{1'b0}};
      report = mispredict_of(thread);
      mispredict_expected[thread] = 1'b0;
      if (expect_mispredict) begin
        $display("cycle %0d: mispredict valid %b rob %0d vpq %0d", cycle, report[15], report[14:6],
                 report[5:0]);
        if (report !== {1'b1, rob_id, vpq_idx}) fail("mispredict report differs");
      end
    end
  endtask

  task commit(input integer port, input thread, input [5:0] vpq_idx, input [8:0] rob_id);
    begin
      commit_req[port*COMMIT_BITS+:COMMIT_BITS] = {1'b1, thread, vpq_idx, rob_id};
      tick;
      commit_req[port*COMMIT_BITS+:COMMIT_BITS] = {COMMIT_BITS{1'b0}};
    end
  endtask

  // Control outputs known from an unknown start
  // Lookups, writebacks and commits of both threads in every set follow the
  // sweep in shared mode, so every cleared meta row of both read copies is read.
  task run_x_check;
    reg [LOOKUP_RSP_BITS-1:0] response;
    reg [5:0] vpq_idx;
    reg [8:0] rob_id;
    integer set;
    integer thread;
    integer port;
    begin
      reset_block;
      wait_cycles(SWEEP_CYCLES + 8);
      apb_write(REG_CTRL, CTRL_SHARED_FIVE_BIT);
      rob_id = 9'd0;
      for (set = 0; set < NUM_SETS; set = set + 1) begin
        for (thread = 0; thread < 2; thread = thread + 1) begin
          port = (set + thread) % 3;
          lookup(port, thread[0], 6'd9, 64'h0000_0002_4000_0100 + 2 * set, rob_id, response);
          if (^response[84:64] === 1'bx) fail("response control fields unknown");
          vpq_idx = response[78:73];
          if (response[79] === 1'b1) begin
            tick;
            writeback(port, thread[0], vpq_idx, rob_id, 1'b0, 64'h1111_0000_0000_0000 + set, 1'b0);
            commit(port % 2, thread[0], vpq_idx, rob_id);
          end
          rob_id = rob_id + 9'd1;
        end
      end

      // Read the trained lines back
      wait_cycles(TRAIN_BOUND + 8);
      for (set = 0; set < NUM_SETS; set = set + 1) begin
        for (thread = 0; thread < 2; thread = thread + 1) begin
          lookup(2 - (set % 3), thread[0], 6'd9, 64'h0000_0002_4000_0100 + 2 * set, rob_id,
                 response);
          if (^response[84:64] === 1'bx) fail("response control fields unknown");
          if (response[82:80] !== REASON_LOW_CONF) fail("trained line not found");
          if (response[79] === 1'b1) begin
            tick;
            writeback(0, thread[0], response[78:73], rob_id, 1'b0, 64'h0, 1'b0);
            commit(0, thread[0], response[78:73], rob_id);
          end
          rob_id = rob_id + 9'd1;
        end
      end
      wait_cycles(32);

      $display("gls x-check: %0d cycles checked after reset, %0d unknown control outputs",
               checked_cycles, x_failures);
      if (x_failures == 0 && failures == 0 && checked_cycles > SWEEP_CYCLES) begin
        $display("gls x-check: PASS");
      end else begin
        $display("gls x-check: FAIL (%0d errors)", failures + x_failures);
      end
    end
  endtask

  // One load trained to a prediction in the 5-bit profile (threshold 16)
  //
  // Lookup 0 misses, and its commit allocates the line (value in slot 0,
  // history 0). Commit j >= 1 matches slot 0, so it increments
  // table[0][old history] and shifts in a 1. The old history of commit j is
  // 2^(j-1) - 1 up to 1023, reached at commit 11, so commits 11 to 26 raise
  // table[0][1023] to 16. Lookups 1 to 26 are low confidence and lookup 27
  // predicts. Commit 27 makes 17, so lookup 28 predicts too, and its
  // writeback of another value is a mispredict. Commit 28 inserts that value
  // in slot 0 (history 0, table[0][0] = 1) and takes 16 from
  // table[0][1023], so lookup 29 is low confidence.
  task run_directed;
    reg [LOOKUP_RSP_BITS-1:0] response;
    reg [5:0] vpq_idx;
    reg [2:0] reason;
    reg consumed;
    reg [63:0] actual;
    integer load;
    localparam [63:0] PC = 64'h0000_0000_8000_1236;
    localparam [5:0] DOMAIN = 6'd5;
    localparam [63:0] VALUE = 64'h0123_4567_89AB_CDEF;
    localparam [63:0] OTHER_VALUE = 64'hFEDC_BA98_7654_3210;
    localparam LOADS = 30;
    begin
      reset_block;

      // Check the registers and a lookup during the sweep
      apb_read_check(REG_ID, 32'h484C_5650);
      apb_read_check(REG_STATUS, 32'h0000_0001);
      apb_read_check(REG_CTRL, 32'h0000_0004);
      lookup(1, 1'b0, DOMAIN, PC, 9'd300, response);
      check_response(response, 9'd300, REASON_OFF, 1'b0, 64'd0);
      apb_write(REG_CTRL, CTRL_ENABLE_FIVE_BIT);
      lookup(2, 1'b0, DOMAIN, PC, 9'd301, response);
      check_response(response, 9'd301, REASON_INIT, 1'b0, 64'd0);
      wait_cycles(SWEEP_CYCLES);
      apb_read_check(REG_STATUS, 32'h0000_0000);

      // Train one load and check every response
      for (load = 0; load < LOADS; load = load + 1) begin
        if (load == 0) reason = REASON_TAG_MISS;
        else if (load < 27) reason = REASON_LOW_CONF;
        else if (load < 29) reason = REASON_PREDICTED;
        else reason = REASON_LOW_CONF;
        $display("cycle %0d: load %0d, expecting reason %0d", cycle, load, reason);
        lookup(0, 1'b0, DOMAIN, PC, load[8:0], response);
        check_response(response, load[8:0], reason, 1'b1, VALUE);
        vpq_idx = response[78:73];
        if (vpq_idx >= VPQ_PER_THREAD) fail("VPQ index outside the range of thread 0");
        consumed = (reason == REASON_PREDICTED);
        actual   = (load >= 28) ? OTHER_VALUE : VALUE;
        tick;
        writeback(1, 1'b0, vpq_idx, load[8:0], consumed, actual, load == 28);
        commit(0, 1'b0, vpq_idx, load[8:0]);
        wait_cycles(TRAIN_BOUND + 8);
      end

      // Check the event counters of both threads
      counter_check(1'b0, CNT_LOOKUPS, LOADS + 2);
      counter_check(1'b0, CNT_PREDICTIONS, 2);
      counter_check(1'b0, CNT_CORRECT, 1);
      counter_check(1'b0, CNT_INCORRECT, 1);
      counter_check(1'b0, CNT_COMMITTED, LOADS);
      counter_check(1'b0, CNT_RSN_OFF, 1);
      counter_check(1'b0, CNT_RSN_INIT, 1);
      counter_check(1'b0, CNT_RSN_TAG_MISS, 1);
      counter_check(1'b0, CNT_RSN_LOW_CONF, 27);
      counter_check(1'b0, CNT_DROP_STALE, 0);
      counter_check(1'b0, CNT_DROP_PROTOCOL, 0);
      counter_check(1'b0, CNT_ALLOCATIONS, 1);
      counter_check(1'b0, CNT_TRAINED, LOADS);
      counter_check(1'b1, CNT_LOOKUPS, 0);
      counter_check(1'b1, CNT_COMMITTED, 0);

      $display("gls directed: %0d loads, %0d errors, %0d unknown control outputs", LOADS, failures,
               x_failures);
      if (failures == 0 && x_failures == 0) begin
        $display("gls directed: PASS");
      end else begin
        $display("gls directed: FAIL (%0d errors)", failures + x_failures);
      end
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    failures = 0;
    x_failures = 0;
    checked_cycles = 0;
    released = 1'b0;
    rsp_expected = 3'b0;
    mispredict_expected = 2'b0;
    rst_n = 1'b0;
    lookup_req = {3 * LOOKUP_REQ_BITS{1'b0}};
    wb_req = {3 * WB_REQ_BITS{1'b0}};
    commit_req = {2 * COMMIT_BITS{1'b0}};
    flush_req = {2 * FLUSH_BITS{1'b0}};
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h0;
    pwdata = 32'h0;
    pstrb = 4'hF;
    pprot = 3'b001;

    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    $display("gls: test %0s", test_name);
    if (test_name == "x-check") run_x_check;
    else if (test_name == "directed") run_directed;
    else $display("gls %0s: FAIL (unknown test)", test_name);
    $finish;
  end

endmodule
