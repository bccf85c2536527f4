// Gate-level testbench of hlv_replay_top

`timescale 1ns / 1ps

// The netlist is hlv_replay_top synthesized at the layout configuration, so
// the netlist run compiles this file with -DREPLAY_DUT=hlv_replay_top.
`ifndef REPLAY_DUT
`define REPLAY_DUT hlv_replay_top_layout
`endif

module tb_gls_replay;

  // Flattened transaction widths
  localparam DISPATCH_BITS = 52;
  localparam ISSUE_BITS = 51;
  localparam VERDICT_BITS = 12;
  localparam REQUEST_BITS = 11;
  localparam ROB_BITS = 10;
  localparam CREDIT_BITS = 5;

  // Port counts
  localparam DISPATCH_SLOTS = 4;
  localparam ISSUE_PORTS = 6;
  localparam VERDICT_PORTS = 3;
  localparam REQUEST_SLOTS = 4;
  localparam THREADS = 2;

  // Layout configuration sizes
  localparam TOKENS = 8;
  localparam ROB_INDEX_BITS = 5;
  localparam ENTRIES = 32;
  localparam REGISTERS = 64;

  // Registers
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CTRL = 12'h004;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_ERRORS = 12'h00C;
  localparam [11:0] REG_CNT_BASE = 12'h100;
  localparam [31:0] ID_VALUE = 32'h484C_5652;
  localparam [31:0] CTRL_RESET = 32'h0000_0001;
  localparam [31:0] STATUS_IDLE = {15'h0, 5'd8, 3'h0, 5'd8, 4'h0};

  // Event counter indices
  localparam CNT_GRANTED = 0;
  localparam CNT_CORRECT = 1;
  localparam CNT_MISPREDICTED = 2;
  localparam CNT_DROPPED_PENDING = 3;
  localparam CNT_DROPPED_FREED = 4;
  localparam CNT_REQUESTED = 5;
  localparam CNT_ACCEPTED = 6;
  localparam CNT_REFETCH = 7;
  localparam CNT_BARRIER = 8;
  localparam CNT_NO_TOKEN = 9;
  localparam CNT_ERRORS = 10;

  localparam RESET_CYCLES = 8;
  localparam CYCLE_LIMIT = 5000;

  reg                                     clk;
  reg                                     rst_n;
  wire                                    ready;
  reg  [DISPATCH_SLOTS*DISPATCH_BITS-1:0] dispatch;
  wire [         THREADS*CREDIT_BITS-1:0] credit;
  reg  [      ISSUE_PORTS*ISSUE_BITS-1:0] issue;
  reg  [  VERDICT_PORTS*VERDICT_BITS-1:0] verdict;
  wire [  REQUEST_SLOTS*REQUEST_BITS-1:0] request;
  reg  [               REQUEST_SLOTS-1:0] request_ready;
  wire [            THREADS*ROB_BITS-1:0] barrier;
  wire [            THREADS*ROB_BITS-1:0] refetch;
  reg  [            THREADS*ROB_BITS-1:0] flush;
  reg                                     psel;
  reg                                     penable;
  reg                                     pwrite;
  reg  [                            11:0] paddr;
  reg  [                            31:0] pwdata;
  reg  [                             3:0] pstrb;
  reg  [                             2:0] pprot;
  wire                                    pready;
  wire [                            31:0] prdata;
  wire                                    pslverr;

  `REPLAY_DUT dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ready_o        (ready),
      .dispatch_i     (dispatch),
      .credit_o       (credit),
      .issue_i        (issue),
      .verdict_i      (verdict),
      .request_o      (request),
      .request_ready_i(request_ready),
      .barrier_o      (barrier),
      .refetch_o      (refetch),
      .flush_i        (flush),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr)
  );

  // Test state
  integer            cycle;
  integer            failures;
  integer            x_failures;
  integer            checked_cycles;
  reg                released;
  reg                expecting;
  reg     [8*16-1:0] test_name;

  // Expected outputs of the directed test
  reg     [     4:0] credit_expected     [      0:THREADS-1];
  reg                barrier_expected    [      0:THREADS-1];
  reg     [     8:0] barrier_rob_expected[      0:THREADS-1];
  integer            requests_expected;
  reg     [     8:0] request_rob_expected[0:REQUEST_SLOTS-1];

  // Transaction words
  function [DISPATCH_BITS-1:0] dispatch_word(
      input thread, input [8:0] rob_id, input dst_valid, input [8:0] dst, input [2:0] src_valid,
      input [8:0] src2, input [8:0] src1, input [8:0] src0, input predicted);
    dispatch_word = {1'b1, thread, rob_id, dst_valid, dst, src_valid, src2, src1, src0, predicted};
  endfunction

  function [ISSUE_BITS-1:0] issue_word(input thread, input [8:0] rob_id, input dst_valid,
                                       input [8:0] dst, input [2:0] src_valid, input [8:0] src2,
                                       input [8:0] src1, input [8:0] src0);
    issue_word = {1'b1, thread, rob_id, dst_valid, dst, src_valid, src2, src1, src0};
  endfunction

  function [VERDICT_BITS-1:0] verdict_word(input thread, input [8:0] rob_id, input mispredict);
    verdict_word = {1'b1, thread, rob_id, mispredict};
  endfunction

  // Output fields
  function [REQUEST_BITS-1:0] request_of(input integer slot);
    request_of = request[slot*REQUEST_BITS+:REQUEST_BITS];
  endfunction

  function [ROB_BITS-1:0] barrier_of(input integer thread);
    barrier_of = barrier[thread*ROB_BITS+:ROB_BITS];
  endfunction

  function [ROB_BITS-1:0] refetch_of(input integer thread);
    refetch_of = refetch[thread*ROB_BITS+:ROB_BITS];
  endfunction

  function [CREDIT_BITS-1:0] credit_of(input integer thread);
    credit_of = credit[thread*CREDIT_BITS+:CREDIT_BITS];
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

  // Compare the outputs of one cycle with the directed test's expectations
  task check_expected;
    integer thread;
    integer slot;
    integer index;
    integer matched;
    integer shown;
    reg [REQUEST_SLOTS-1:0] seen;
    reg [REQUEST_BITS-1:0] slot_request;
    reg [ROB_BITS-1:0] rob;
    reg [CREDIT_BITS-1:0] value;
    begin
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        value = credit_of(thread);
        if (value !== credit_expected[thread]) begin
          $display("cycle %0d: credit_o[%0d] = %0d, expected %0d", cycle, thread, value,
                   credit_expected[thread]);
          fail("credit differs");
        end
        rob = barrier_of(thread);
        if (rob[9] !== barrier_expected[thread] ||
            (barrier_expected[thread] && rob[8:0] !== barrier_rob_expected[thread])) begin
          $display("cycle %0d: barrier_o[%0d] = %b/%0d, expected %b/%0d", cycle, thread, rob[9],
                   rob[8:0], barrier_expected[thread], barrier_rob_expected[thread]);
          fail("barrier differs");
        end
        rob = refetch_of(thread);
        if (rob[9] !== 1'b0) fail("refetch report without a load lacking a token");
      end

      // Match each valid slot to an expected ROB id not yet shown in this cycle
      // An entry is shown in at most one slot, so a repeat fails like a stray.
      shown = 0;
      seen  = {REQUEST_SLOTS{1'b0}};
      for (slot = 0; slot < REQUEST_SLOTS; slot = slot + 1) begin
        slot_request = request_of(slot);
        if (slot_request[10] === 1'b1) begin
          shown = shown + 1;
          $display("cycle %0d: request slot %0d thread %0d rob %0d", cycle, slot, slot_request[9],
                   slot_request[8:0]);
          matched = 0;
          for (index = 0; index < requests_expected; index = index + 1) begin
            if (!matched && !seen[index] && slot_request[9] === 1'b0 &&
                slot_request[8:0] === request_rob_expected[index]) begin
              seen[index] = 1'b1;
              matched = 1;
            end
          end
          if (!matched) fail("unexpected or repeated replay request");
        end
      end
      if (shown != requests_expected) begin
        $display("cycle %0d: %0d requests shown, expected %0d", cycle, shown, requests_expected);
        fail("request count differs");
      end
    end
  endtask

  // Count one cycle and check the outputs before the next edge
  task tick;
    integer index;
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
        for (index = 0; index < THREADS * CREDIT_BITS; index = index + 1) begin
          check_known(credit[index], "credit_o bit", index);
        end
        for (index = 0; index < REQUEST_SLOTS; index = index + 1) begin
          check_known(request[index*REQUEST_BITS+REQUEST_BITS-1], "request_o.valid", index);
        end
        for (index = 0; index < THREADS; index = index + 1) begin
          check_known(barrier[index*ROB_BITS+ROB_BITS-1], "barrier_o.valid", index);
          check_known(refetch[index*ROB_BITS+ROB_BITS-1], "refetch_o.valid", index);
        end

        // Check that a valid transfer carries a known ROB id
        for (index = 0; index < REQUEST_SLOTS; index = index + 1) begin
          if (request[index*REQUEST_BITS+REQUEST_BITS-1] === 1'b1) begin
            check_known(^request[index*REQUEST_BITS+:REQUEST_BITS], "request_o payload", index);
          end
        end
        for (index = 0; index < THREADS; index = index + 1) begin
          if (barrier[index*ROB_BITS+ROB_BITS-1] === 1'b1) begin
            check_known(^barrier[index*ROB_BITS+:ROB_BITS], "barrier_o payload", index);
          end
          if (refetch[index*ROB_BITS+ROB_BITS-1] === 1'b1) begin
            check_known(^refetch[index*ROB_BITS+:ROB_BITS], "refetch_o payload", index);
          end
        end
      end

      if (expecting) check_expected;
    end
  endtask

  task wait_cycles(input integer count);
    integer step;
    begin
      for (step = 0; step < count; step = step + 1) tick;
    end
  endtask

  // Clear every core input
  task idle_inputs;
    begin
      dispatch = {DISPATCH_SLOTS * DISPATCH_BITS{1'b0}};
      issue = {ISSUE_PORTS * ISSUE_BITS{1'b0}};
      verdict = {VERDICT_PORTS * VERDICT_BITS{1'b0}};
      request_ready = {REQUEST_SLOTS{1'b0}};
      flush = {THREADS * ROB_BITS{1'b0}};
    end
  endtask

  // Reset from an unknown state
  // In Icarus the netlist runs two cycles with its flops unknown before the
  // reset is asserted. Some of credit_o, barrier_o and request_o must still be
  // X then, or the x-check would not start from X (ready_o is not, because its
  // flop loads 1 at the first edge). Verilator skips these cycles, because it
  // has no X and the RTL assertions would check its arbitrary start values.
  task reset_block;
    begin
`ifndef VERILATOR
      rst_n = 1'b1;
      wait_cycles(2);
      if (^{credit, barrier, request} !== 1'bx) fail("outputs known before the first reset");
`endif
      rst_n = 1'b0;
      wait_cycles(RESET_CYCLES);
      if (ready !== 1'b0) fail("ready_o not low in reset");
      if (pready !== 1'b0) fail("pready_o not low in reset");
      if (credit !== {THREADS * CREDIT_BITS{1'b0}}) fail("credit not zero in reset");
      if (request !== {REQUEST_SLOTS * REQUEST_BITS{1'b0}}) fail("request not zero in reset");
      if (barrier !== {THREADS * ROB_BITS{1'b0}}) fail("barrier not zero in reset");
      if (refetch !== {THREADS * ROB_BITS{1'b0}}) fail("refetch not zero in reset");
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

  // Set the idle expectations: full credit, no barrier and no request
  task expect_idle;
    integer thread;
    begin
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        credit_expected[thread] = TOKENS;
        barrier_expected[thread] = 1'b0;
        barrier_rob_expected[thread] = 9'd0;
      end
      requests_expected = 0;
    end
  endtask

  task expect_requests(input integer count, input [8:0] first_rob, input [8:0] second_rob);
    begin
      requests_expected = count;
      request_rob_expected[0] = first_rob;
      request_rob_expected[1] = second_rob;
    end
  endtask

  // Raise request_ready_i for the slot that shows this thread 0 entry
  task accept_request(input [8:0] rob_id);
    reg [REQUEST_BITS-1:0] slot_request;
    integer slot;
    integer found;
    begin
      found = 0;
      for (slot = 0; slot < REQUEST_SLOTS; slot = slot + 1) begin
        slot_request = request_of(slot);
        if (slot_request === {1'b1, 1'b0, rob_id}) begin
          request_ready[slot] = 1'b1;
          found = found + 1;
        end
      end
      $display("cycle %0d: accepting rob %0d", cycle, rob_id);
      if (found != 1) fail("request to accept not shown in exactly one slot");
    end
  endtask

  // Control outputs known from an unknown start
  // Both threads run loads with one dependent each, every third verdict a
  // mispredict, over three wraps of the ROB ids and every register. The core
  // accepts every request at once.
  task run_x_check;
    integer round;
    integer thread;
    integer slot;
    reg [8:0] rob_id[0:THREADS-1];
    reg [8:0] load_dst[0:THREADS-1];
    reg [8:0] use_dst[0:THREADS-1];
    reg [8:0] last_dst[0:THREADS-1];
    reg [2:0] sources;
    localparam ROUNDS = 48;
    begin
      reset_block;
      request_ready = {REQUEST_SLOTS{1'b1}};
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        rob_id[thread]   = 9'd0;
        last_dst[thread] = 9'd0;
      end

      for (round = 0; round < ROUNDS; round = round + 1) begin
        // Read the previous consumer's register from the second round on
        sources = (round == 0) ? 3'b001 : 3'b011;

        // Dispatch a predicted load and its consumer in each thread
        for (thread = 0; thread < THREADS; thread = thread + 1) begin
          load_dst[thread] = (thread * REGISTERS / 2) + ((2 * round) % (REGISTERS / 2));
          use_dst[thread] = load_dst[thread] + 9'd1;
          slot = 2 * thread;
          dispatch[slot*DISPATCH_BITS+:DISPATCH_BITS] = dispatch_word(
              thread[0], rob_id[thread], 1'b1, load_dst[thread], 3'b000, 9'd0, 9'd0, 9'd0, 1'b1);
          dispatch[(slot+1)*DISPATCH_BITS+:DISPATCH_BITS] = dispatch_word(
              thread[0],
              rob_id[thread] + 9'd1,
              1'b1,
              use_dst[thread],
              sources,
              9'd0,
              last_dst[thread],
              load_dst[thread],
              1'b0
          );
        end
        tick;
        dispatch = {DISPATCH_SLOTS * DISPATCH_BITS{1'b0}};

        // Issue both instructions of each thread
        for (thread = 0; thread < THREADS; thread = thread + 1) begin
          slot = 2 * thread;
          issue[slot*ISSUE_BITS+:ISSUE_BITS] = issue_word(
              thread[0], rob_id[thread], 1'b1, load_dst[thread], 3'b000, 9'd0, 9'd0, 9'd0);
          issue[(slot+1)*ISSUE_BITS+:ISSUE_BITS] = issue_word(
              thread[0],
              rob_id[thread] + 9'd1,
              1'b1,
              use_dst[thread],
              sources,
              9'd0,
              last_dst[thread],
              load_dst[thread]
          );
        end
        tick;
        issue = {ISSUE_PORTS * ISSUE_BITS{1'b0}};

        // Judge both loads
        for (thread = 0; thread < THREADS; thread = thread + 1) begin
          verdict[thread*VERDICT_BITS+:VERDICT_BITS] =
              verdict_word(thread[0], rob_id[thread], ((round + thread) % 3) == 0);
        end
        tick;
        verdict = {VERDICT_PORTS * VERDICT_BITS{1'b0}};

        // Step the ROB ids through the index and wrap bits
        for (thread = 0; thread < THREADS; thread = thread + 1) begin
          last_dst[thread] = use_dst[thread];
          rob_id[thread]   = (rob_id[thread] + 9'd2) & ((1 << (ROB_INDEX_BITS + 1)) - 1);
        end
      end

      // Check that both threads drain, on the valid bits only
      wait_cycles(16);
      for (thread = 0; thread < THREADS; thread = thread + 1) begin
        if (credit_of(thread) !== TOKENS) fail("tokens not all free after the traffic");
        if (barrier[thread*ROB_BITS+ROB_BITS-1] !== 1'b0) fail("barrier up after the traffic");
      end
      for (slot = 0; slot < REQUEST_SLOTS; slot = slot + 1) begin
        if (request[slot*REQUEST_BITS+REQUEST_BITS-1] !== 1'b0) fail("request after the traffic");
      end
      apb_read_check(REG_ID, ID_VALUE);

      $display("gls x-check: %0d cycles checked after reset, %0d unknown control outputs",
               checked_cycles, x_failures);
      if (x_failures == 0 && failures == 0 && checked_cycles > 3 * ROUNDS) begin
        $display("gls x-check: PASS");
      end else begin
        $display("gls x-check: FAIL (%0d errors)", failures + x_failures);
      end
    end
  endtask

  // One mispredicted load of thread 0 with a chain of two dependents
  //
  // Cycle D dispatches, in thread 0, the predicted load L (ROB id 1, register
  // 10), A (2, reads 10, writes 11), B (3, reads 11, writes 12) and the
  // independent C (4, reads 20, writes 13). Thread 1 dispatches the predicted
  // load M (ROB id 1) in D + 1. The mispredict of L and the correct verdict of
  // M come in V. The barrier of thread 0 (ROB id 2) is up from V + 1, the
  // match in V + 1 makes A and B pending and frees both tokens, and A and B
  // are shown in V + 3. Only A is accepted there. B, shown in V + 3, is not
  // picked in V + 3 for V + 4, so it returns in V + 5 and is accepted. The
  // barrier is kept while an entry was pending at the start of the cycle, so
  // it is up until V + 6.
  task run_directed;
    integer verdict_cycle;
    integer thread;
    begin
      idle_inputs;
      reset_block;
      expect_idle;
      expecting = 1'b1;

      // Check the registers after reset
      apb_read_check(REG_ID, ID_VALUE);
      apb_read_check(REG_CTRL, CTRL_RESET);
      apb_read_check(REG_STATUS, STATUS_IDLE);
      apb_read_check(REG_ERRORS, 32'h0);

      // Dispatch L, A, B and C in cycle D
      $display("cycle %0d: dispatch of L, A, B and C in thread 0", cycle);
      dispatch[0*DISPATCH_BITS+:DISPATCH_BITS] =
          dispatch_word(1'b0, 9'd1, 1'b1, 9'd10, 3'b000, 9'd0, 9'd0, 9'd0, 1'b1);
      dispatch[1*DISPATCH_BITS+:DISPATCH_BITS] =
          dispatch_word(1'b0, 9'd2, 1'b1, 9'd11, 3'b001, 9'd0, 9'd0, 9'd10, 1'b0);
      dispatch[2*DISPATCH_BITS+:DISPATCH_BITS] =
          dispatch_word(1'b0, 9'd3, 1'b1, 9'd12, 3'b001, 9'd0, 9'd0, 9'd11, 1'b0);
      dispatch[3*DISPATCH_BITS+:DISPATCH_BITS] =
          dispatch_word(1'b0, 9'd4, 1'b1, 9'd13, 3'b001, 9'd0, 9'd0, 9'd20, 1'b0);
      credit_expected[0] = TOKENS - 1;
      tick;
      idle_inputs;

      // Issue the chain in D + 1 and dispatch M
      $display("cycle %0d: issue of L, A, B and C, dispatch of M in thread 1", cycle);
      issue[0*ISSUE_BITS+:ISSUE_BITS] =
          issue_word(1'b0, 9'd1, 1'b1, 9'd10, 3'b000, 9'd0, 9'd0, 9'd0);
      issue[1*ISSUE_BITS+:ISSUE_BITS] =
          issue_word(1'b0, 9'd2, 1'b1, 9'd11, 3'b001, 9'd0, 9'd0, 9'd10);
      issue[2*ISSUE_BITS+:ISSUE_BITS] =
          issue_word(1'b0, 9'd3, 1'b1, 9'd12, 3'b001, 9'd0, 9'd0, 9'd11);
      issue[3*ISSUE_BITS+:ISSUE_BITS] =
          issue_word(1'b0, 9'd4, 1'b1, 9'd13, 3'b001, 9'd0, 9'd0, 9'd20);
      dispatch[0*DISPATCH_BITS+:DISPATCH_BITS] =
          dispatch_word(1'b1, 9'd1, 1'b1, 9'd30, 3'b000, 9'd0, 9'd0, 9'd0, 1'b1);
      credit_expected[1] = TOKENS - 1;
      tick;
      idle_inputs;

      // Issue M in D + 2
      issue[0*ISSUE_BITS+:ISSUE_BITS] =
          issue_word(1'b1, 9'd1, 1'b1, 9'd30, 3'b000, 9'd0, 9'd0, 9'd0);
      tick;
      idle_inputs;

      // Present both verdicts in V
      verdict_cycle = cycle;
      $display("cycle %0d: mispredict of L, correct verdict of M", cycle);
      verdict[0*VERDICT_BITS+:VERDICT_BITS] = verdict_word(1'b0, 9'd1, 1'b1);
      verdict[1*VERDICT_BITS+:VERDICT_BITS] = verdict_word(1'b1, 9'd1, 1'b0);
      barrier_expected[0] = 1'b1;
      barrier_rob_expected[0] = 9'd2;
      tick;
      idle_inputs;

      // Match in V + 1, tokens free from V + 2
      credit_expected[0] = TOKENS;
      credit_expected[1] = TOKENS;
      tick;

      // First requests in V + 3
      expect_requests(2, 9'd2, 9'd3);
      tick;
      if (cycle != verdict_cycle + 3) fail("directed test lost its cycle count");
      accept_request(9'd2);

      // Nothing shown in V + 4, A executes again
      expect_requests(0, 9'd0, 9'd0);
      tick;
      request_ready = {REQUEST_SLOTS{1'b0}};
      issue[0*ISSUE_BITS+:ISSUE_BITS] =
          issue_word(1'b0, 9'd2, 1'b1, 9'd11, 3'b001, 9'd0, 9'd0, 9'd10);

      // B again in V + 5
      expect_requests(1, 9'd3, 9'd0);
      tick;
      idle_inputs;
      accept_request(9'd3);

      // B executes again in V + 6, the last cycle of the barrier
      expect_requests(0, 9'd0, 9'd0);
      tick;
      request_ready = {REQUEST_SLOTS{1'b0}};
      issue[0*ISSUE_BITS+:ISSUE_BITS] =
          issue_word(1'b0, 9'd3, 1'b1, 9'd12, 3'b001, 9'd0, 9'd0, 9'd11);

      // Barrier down from V + 7
      barrier_expected[0] = 1'b0;
      tick;
      idle_inputs;
      wait_cycles(8);

      // Check the event counters of both threads
      // REQUESTED counts the two slots of V + 3 and the one of V + 5, BARRIER
      // the cycles V + 1 to V + 6.
      counter_check(1'b0, CNT_GRANTED, 1);
      counter_check(1'b0, CNT_CORRECT, 0);
      counter_check(1'b0, CNT_MISPREDICTED, 1);
      counter_check(1'b0, CNT_DROPPED_PENDING, 0);
      counter_check(1'b0, CNT_DROPPED_FREED, 0);
      counter_check(1'b0, CNT_REQUESTED, 3);
      counter_check(1'b0, CNT_ACCEPTED, 2);
      counter_check(1'b0, CNT_REFETCH, 0);
      counter_check(1'b0, CNT_BARRIER, 6);
      counter_check(1'b0, CNT_NO_TOKEN, 0);
      counter_check(1'b0, CNT_ERRORS, 0);
      counter_check(1'b1, CNT_GRANTED, 1);
      counter_check(1'b1, CNT_CORRECT, 1);
      counter_check(1'b1, CNT_MISPREDICTED, 0);
      counter_check(1'b1, CNT_REQUESTED, 0);
      counter_check(1'b1, CNT_BARRIER, 0);
      apb_read_check(REG_ERRORS, 32'h0);
      apb_read_check(REG_STATUS, STATUS_IDLE);

      $display("gls directed: %0d cycles, %0d errors, %0d unknown control outputs", cycle,
               failures, x_failures);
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
    expecting = 1'b0;
`ifdef VERILATOR
    rst_n = 1'b0;
`else
    rst_n = 1'b1;
`endif
    idle_inputs;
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
