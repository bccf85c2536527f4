// Event counters

module hlv_ctx_counters
  import hlv_pkg::*;
#(
    localparam int unsigned IndexBits = 5
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  hlv_lookup_event_t   [  NumLookupPorts-1:0] lookup_event_i,
    input  hlv_commit_event_t   [  NumCommitPorts-1:0] commit_event_i,
    input  hlv_wb_error_event_t [      NumWbPorts-1:0] wb_error_event_i,
    input  hlv_train_event_t    [      NumThreads-1:0] train_event_i,
    input  logic                                       rd_thread_i,
    input  logic                [       IndexBits-1:0] rd_index_i,
    output logic                                       rd_known_o,
    output logic                [EventCounterBits-1:0] rd_value_o
);

  // Counter indices
  localparam int unsigned CntLookups = 0;
  localparam int unsigned CntPredictions = 1;
  localparam int unsigned CntCorrect = 2;
  localparam int unsigned CntIncorrect = 3;
  localparam int unsigned CntCommitted = 4;
  localparam int unsigned CntReasonBase = 4;
  localparam int unsigned CntDropQueueFull = 12;
  localparam int unsigned CntDropStale = 13;
  localparam int unsigned CntDropSuppressed = 14;
  localparam int unsigned CntDropProtocol = 15;
  localparam int unsigned CntAllocations = 16;
  localparam int unsigned CntRefusals = 17;
  localparam int unsigned CntTrained = 18;
  localparam int unsigned NumCounters = 19;

  // Largest per-cycle increment is five protocol errors
  localparam int unsigned IncrementBits = 3;

  // Check that the index field addresses every counter
  if (NumCounters > (1 << IndexBits)) begin : g_index_error
    $error("hlv_ctx_counters: %0d counters need more than %0d index bits", NumCounters, IndexBits);
  end

  typedef logic [IncrementBits-1:0] increment_t;
  typedef logic [EventCounterBits-1:0] counter_t;

  increment_t [NumThreads-1:0][NumCounters-1:0] increment;
  increment_t [NumThreads-1:0][NumCounters-1:0] increment_q;
  counter_t   [NumThreads-1:0][NumCounters-1:0] counter_q;

  // Sum the events of this cycle per thread and counter
  always_comb begin
    increment = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (lookup_event_i[port].valid && (lookup_event_i[port].thread == thread[0])) begin
          increment[thread][CntLookups] += increment_t'(1);
          for (int unsigned reason = 0; reason < NumReasons; reason++) begin
            if (lookup_event_i[port].reason == hlv_reason_e'(3'(reason))) begin
              if (reason == int'(ReasonPredicted)) begin
                increment[thread][CntPredictions] += increment_t'(1);
              end else begin
                increment[thread][CntReasonBase+reason] += increment_t'(1);
              end
            end
          end
        end
      end

      for (int unsigned port = 0; port < NumCommitPorts; port++) begin
        if (commit_event_i[port].valid && (commit_event_i[port].thread == thread[0])) begin
          increment[thread][CntCommitted] += increment_t'(commit_event_i[port].trained);
          increment[thread][CntCorrect] += increment_t'(commit_event_i[port].correct);
          increment[thread][CntIncorrect] += increment_t'(commit_event_i[port].incorrect);
          increment[thread][CntDropProtocol] += increment_t'(commit_event_i[port].protocol_error);
        end
      end

      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        if (wb_error_event_i[port].valid && (wb_error_event_i[port].thread == thread[0])) begin
          increment[thread][CntDropProtocol] += increment_t'(1);
        end
      end

      increment[thread][CntDropQueueFull] = increment_t'(train_event_i[thread].queue_full);
      increment[thread][CntDropStale] = increment_t'(train_event_i[thread].stale);
      increment[thread][CntDropSuppressed] = increment_t'(train_event_i[thread].suppressed);
      increment[thread][CntAllocations] = increment_t'(train_event_i[thread].allocation);
      increment[thread][CntRefusals] = increment_t'(train_event_i[thread].refusal);
      increment[thread][CntTrained] = increment_t'(train_event_i[thread].written);
    end
  end

  // Register the sums, then add them to the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
      counter_q   <= '0;
    end else if (clear_i) begin
      increment_q <= '0;
      counter_q   <= '0;
    end else begin
      increment_q <= increment;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        for (int unsigned index = 0; index < NumCounters; index++) begin
          counter_q[thread][index] <= counter_q[thread][index] +
              counter_t'(increment_q[thread][index]);
        end
      end
    end
  end

  // Select the counter read
  always_comb begin
    rd_known_o = 1'b0;
    rd_value_o = '0;
    for (int unsigned index = 0; index < NumCounters; index++) begin
      if (rd_index_i == IndexBits'(index)) begin
        rd_known_o = 1'b1;
        rd_value_o = counter_q[rd_thread_i][index];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Keep each property on readable lines, because the formatter splits every $past call
  // verilog_format: off
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // A commit is either correct or incorrect, never both
  for (genvar port = 0; port < NumCommitPorts; port++) begin : g_commit_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_event_i[port].valid |->
        !(commit_event_i[port].correct && commit_event_i[port].incorrect));
  end

  // A counter holds without events and is zero after a clear
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    for (genvar index = 0; index < NumCounters; index++) begin : g_counter_assert
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !clear_i && (increment_q[thread][index] == '0) |=> $stable(counter_q[thread][index]));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          clear_i |=> (counter_q[thread][index] == '0) && (increment_q[thread][index] == '0));
    end
  end
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
