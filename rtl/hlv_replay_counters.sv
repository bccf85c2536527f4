// Replay event counters

module hlv_replay_counters
  import hlv_replay_pkg::*;
#(
    localparam int unsigned IndexBits = 5
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  hlv_replay_events_t [      NumThreads-1:0] events_i,
    input  hlv_replay_errors_t [      NumThreads-1:0] errors_i,
    input  logic                                      rd_thread_i,
    input  logic               [       IndexBits-1:0] rd_index_i,
    output logic                                      rd_known_o,
    output logic               [EventCounterBits-1:0] rd_value_o
);

  // Counter indices
  localparam int unsigned CntGranted = 0;
  localparam int unsigned CntCorrect = 1;
  localparam int unsigned CntMispredicted = 2;
  localparam int unsigned CntDroppedPending = 3;
  localparam int unsigned CntDroppedFreed = 4;
  localparam int unsigned CntRequested = 5;
  localparam int unsigned CntAccepted = 6;
  localparam int unsigned CntRefetch = 7;
  localparam int unsigned CntBarrier = 8;
  localparam int unsigned CntNoToken = 9;
  localparam int unsigned CntErrors = 10;
  localparam int unsigned NumCounters = 11;

  // Largest per-cycle increment is the error sum, 4 + 3 + 4 + 6
  localparam int unsigned IncrementBits = 5;

  // Check that the index field addresses every counter
  if (NumCounters > (1 << IndexBits)) begin : g_index_error
    $error(
        "hlv_replay_counters: %0d counters need more than %0d index bits", NumCounters, IndexBits
    );
  end

  typedef logic [IncrementBits-1:0] increment_t;
  typedef logic [EventCounterBits-1:0] counter_t;

  increment_t [NumThreads-1:0][NumCounters-1:0] increment;
  increment_t [NumThreads-1:0][NumCounters-1:0] increment_q;
  counter_t   [NumThreads-1:0][NumCounters-1:0] counter_q;

  // Take the events of this cycle per thread and counter
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      increment[thread][CntGranted] = increment_t'(events_i[thread].granted);
      increment[thread][CntCorrect] = increment_t'(events_i[thread].correct);
      increment[thread][CntMispredicted] = increment_t'(events_i[thread].mispredicted);
      increment[thread][CntDroppedPending] = increment_t'(events_i[thread].dropped_pending);
      increment[thread][CntDroppedFreed] = increment_t'(events_i[thread].dropped_freed);
      increment[thread][CntRequested] = increment_t'(events_i[thread].requested);
      increment[thread][CntAccepted] = increment_t'(events_i[thread].accepted);
      increment[thread][CntRefetch] = increment_t'(events_i[thread].refetch);
      increment[thread][CntBarrier] = increment_t'(events_i[thread].barrier);
      increment[thread][CntNoToken] = increment_t'(events_i[thread].no_token);
      increment[thread][CntErrors] = increment_t'(errors_i[thread].no_credit) +
          increment_t'(errors_i[thread].verdict) + increment_t'(errors_i[thread].overwrite) +
          increment_t'(errors_i[thread].issue);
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

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    for (genvar index = 0; index < NumCounters; index++) begin : g_counter_assert
      // A counter holds without events and is zero after a clear
      a_counter_holds :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !clear_i && (increment_q[thread][index] == '0) |=> $stable(counter_q[thread][index]));
      a_counter_cleared :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          clear_i |=> (counter_q[thread][index] == '0) && (increment_q[thread][index] == '0));

      // A counter adds exactly the events registered two cycles before
      a_counter_adds :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !clear_i |=> counter_q[thread][index] ==
          $past(counter_q[thread][index]) + counter_t'($past(increment_q[thread][index])));
    end
  end
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
