// Replay verdict pipeline

module hlv_replay_verdict
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned Entries = hlv_replay_entries(Cfg)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  hlv_replay_verdict_t [NumVerdict-1:0]              verdict_i,
    input  hlv_replay_lookup_t  [NumVerdict-1:0]              lookup_i,
    input  token_vector_t       [NumThreads-1:0]              live_i,
    input  hlv_replay_rob_t     [NumThreads-1:0]              flush_i,
    input  logic                [NumThreads-1:0][Entries-1:0] valid_i,
    input  logic                [NumThreads-1:0][Entries-1:0] wrap_i,
    input  logic                [NumThreads-1:0][Entries-1:0] predicted_i,
    input  logic                [NumThreads-1:0][Entries-1:0] had_token_i,
    input  logic                [NumThreads-1:0][Entries-1:0] pending_i,
    output hlv_replay_free_t    [NumVerdict-1:0]              free_o,
    output token_vector_t       [NumThreads-1:0]              match_o,
    output hlv_replay_rob_t     [NumThreads-1:0]              barrier_o,
    output hlv_replay_rob_t     [NumThreads-1:0]              refetch_o,
    output hlv_replay_events_t  [NumThreads-1:0]              events_o,
    output hlv_replay_errors_t  [NumThreads-1:0]              errors_o
);

  localparam int unsigned IndexBits = Cfg.RobIndexBits;
  localparam int unsigned TokenBits = hlv_replay_token_bits(Cfg);
  localparam int unsigned NumCandidates = NumVerdict + 1;
  localparam rob_id_t IndexMask = rob_id_t'((1 << IndexBits) - 1);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [TokenBits-1:0] token_t;

  // Entry fields that a verdict reads in its first cycle
  typedef struct packed {
    logic valid;
    logic wrap;
    logic predicted;
    logic had_token;
    logic pending;
  } entry_view_t;

  // Verdict in its match cycle
  typedef struct packed {
    logic valid;
    logic thread;
    rob_id_t rob_id;
    logic mispredict;
    logic hit;
    token_t token;
    logic pending;
    logic freed;
    logic error;
  } stage_t;

  // Index helpers, each reading only its own bits of the id
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of(rob_id_t rob_id);
    return rob_id[IndexBits-1:0];
  endfunction

  function automatic logic wrap_of(rob_id_t rob_id);
    return rob_id[IndexBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode an index from two predecoded halves, one AND per entry
  localparam int unsigned LowBits = IndexBits / 2;
  localparam int unsigned HighBits = IndexBits - LowBits;

  function automatic entry_vec_t entry_onehot(index_t index);
    logic [(1 << LowBits)-1:0] low;
    logic [(1 << HighBits)-1:0] high;
    entry_vec_t onehot;
    low = '0;
    high = '0;
    low[index[LowBits-1:0]] = 1'b1;
    high[index[IndexBits-1:LowBits]] = 1'b1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      onehot[entry] = low[entry&((1<<LowBits)-1)] && high[entry>>LowBits];
    end
    return onehot;
  endfunction

  // Id of the instruction after a load, the barrier that the load's mispredict raises.
  // Only the index and wrap bits are read, so the upper bits are unused at reduced sizes.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rob_id_t next_id(rob_id_t rob_id);
    logic [IndexBits:0] id;
    id = rob_id[IndexBits:0] + 1'b1;
    return rob_id_t'(id);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic squashed_by(hlv_replay_rob_t flush, rob_id_t rob_id);
    return flush.valid && hlv_replay_squashed(rob_id, flush.rob_id, IndexBits);
  endfunction

  // Find the candidates that no other candidate is older than
  function automatic logic [NumCandidates-1:0] oldest_qualify(logic [NumCandidates-1:0] candidate,
                                                              rob_id_t [NumCandidates-1:0] rob_id);
    logic [NumCandidates-1:0] qualify;
    for (int unsigned i = 0; i < NumCandidates; i++) begin
      qualify[i] = candidate[i];
      for (int unsigned other = 0; other < NumCandidates; other++) begin
        if (other != i) begin
          qualify[i] &= !candidate[other] || !hlv_replay_older(rob_id[other], rob_id[i], IndexBits);
        end
      end
    end
    return qualify;
  endfunction

  // Pick the lowest qualifying candidate. ROB age orders only ids within 256 of each other,
  // so the ids of verdicts outside the window can each have an older one. The lowest
  // candidate is picked then, because a pick must never be empty.
  function automatic logic [NumCandidates-1:0] lowest_onehot(logic [NumCandidates-1:0] candidate,
                                                             logic [NumCandidates-1:0] qualify);
    logic [NumCandidates-1:0] eligible;
    logic [NumCandidates-1:0] pick;
    logic taken;
    eligible = |qualify ? qualify : candidate;
    taken = 1'b0;
    for (int unsigned i = 0; i < NumCandidates; i++) begin
      pick[i] = eligible[i] && !taken;
      taken |= eligible[i];
    end
    return pick;
  endfunction

  function automatic rob_id_t select_id(logic [NumCandidates-1:0] pick,
                                        rob_id_t [NumCandidates-1:0] rob_id);
    rob_id_t selected;
    selected = '0;
    for (int unsigned i = 0; i < NumCandidates; i++) begin
      selected |= {RobIdBits{pick[i]}} & rob_id[i];
    end
    return selected;
  endfunction

  // Read each verdict's entry. The read is an AND-OR over a one-hot select, because ASAP7
  // has no mux cell and an indexed select maps to a much larger tree.
  entry_view_t [NumVerdict-1:0] verdict_view;

  always_comb begin
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      entry_vec_t select;
      logic thread;
      select = entry_onehot(index_of(verdict_i[port].rob_id));
      thread = verdict_i[port].thread;
      verdict_view[port] = '{
          valid: |(select & valid_i[thread]),
          wrap: |(select & wrap_i[thread]),
          predicted: |(select & predicted_i[thread]),
          had_token: |(select & had_token_i[thread]),
          pending: |(select & pending_i[thread])
      };
    end
  end

  // Classify each verdict in its first cycle
  logic   [NumVerdict-1:0] verdict_take;
  logic   [NumVerdict-1:0] verdict_in_window;
  logic   [NumVerdict-1:0] refetch_candidate;
  stage_t [NumVerdict-1:0] stage_d;

  always_comb begin
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      hlv_replay_verdict_t verdict;
      entry_view_t view;
      logic entry_match;
      logic had_token;
      logic predicted;
      verdict = verdict_i[port];
      view = verdict_view[port];
      entry_match = view.valid && view.wrap == wrap_of(verdict.rob_id);
      had_token = entry_match && view.had_token;
      predicted = entry_match && view.predicted;

      verdict_take[port] = verdict.valid && !squashed_by(flush_i[verdict.thread], verdict.rob_id);
      verdict_in_window[port] = entry_match;
      refetch_candidate[port] = verdict_take[port] && verdict.mispredict &&
          !lookup_i[port].hit && !had_token;

      stage_d[port] = '{
          valid: verdict_take[port],
          thread: verdict.thread,
          rob_id: verdict.rob_id,
          mispredict: verdict.mispredict,
          hit: lookup_i[port].hit,
          token: lookup_i[port].token[TokenBits-1:0],
          pending: view.pending,
          freed: !lookup_i[port].hit && had_token,
          error: !lookup_i[port].hit && !had_token && !predicted
      };
    end
  end

  stage_t [NumVerdict-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // Decide each verdict in its match cycle
  logic [NumVerdict-1:0] stage_alive;
  logic [NumVerdict-1:0] counted;
  logic [NumVerdict-1:0] counted_mispredict;
  logic [NumVerdict-1:0] dropped_pending;
  logic [NumVerdict-1:0] dropped_freed;
  logic [NumVerdict-1:0] verdict_error;

  always_comb begin
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      stage_t stage;
      logic   pending;
      logic   token_live;
      stage = stage_q[port];
      pending = stage.pending || |(entry_onehot(index_of(stage.rob_id)) & pending_i[stage.thread]);
      token_live = live_i[stage.thread][token_id_t'(stage.token)];

      stage_alive[port] = stage.valid && !squashed_by(flush_i[stage.thread], stage.rob_id);
      dropped_pending[port] = stage_alive[port] && stage.hit && pending;
      counted[port] = stage_alive[port] && stage.hit && !pending && token_live;
      counted_mispredict[port] = counted[port] && stage.mispredict;
      dropped_freed[port] = stage_alive[port] &&
          (stage.hit ? !pending && !token_live : stage.freed);
      verdict_error[port] = stage_alive[port] && !stage.hit && !stage.freed && stage.error;

      free_o[port] = '{
          valid: counted[port],
          thread: stage.thread,
          token: token_id_t'(stage.token)
      };
    end
  end

  // Combine the matches of the counted mispredicts
  always_comb begin
    match_o = '0;
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      if (counted_mispredict[port]) begin
        match_o[stage_q[port].thread][token_id_t'(stage_q[port].token)] = 1'b1;
      end
    end
  end

  // Count outcomes per thread
  hlv_replay_rob_t [NumThreads-1:0] barrier_q;
  hlv_replay_rob_t [NumThreads-1:0] refetch_q;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      events_o[thread] = '0;
      errors_o[thread] = '0;
      for (int unsigned port = 0; port < NumVerdict; port++) begin
        if (stage_q[port].thread == 1'(thread)) begin
          events_o[thread].correct += 2'(counted[port] && !counted_mispredict[port]);
          events_o[thread].mispredicted += 2'(counted_mispredict[port]);
          events_o[thread].dropped_pending += 2'(dropped_pending[port]);
          events_o[thread].dropped_freed += 2'(dropped_freed[port]);
          errors_o[thread].verdict += 2'(verdict_error[port]);
        end
      end
      events_o[thread].refetch = refetch_q[thread].valid;
      events_o[thread].barrier = barrier_q[thread].valid;
    end
  end

  // Keep, raise or drop each barrier, and pick the oldest refetch report
  logic [NumThreads-1:0] any_pending;
  logic [NumThreads-1:0] mispredict_in_match;
  logic [NumThreads-1:0] barrier_keep;
  hlv_replay_rob_t [NumThreads-1:0] barrier_d;
  hlv_replay_rob_t [NumThreads-1:0] refetch_d;
  logic [NumThreads-1:0][NumCandidates-1:0] barrier_candidate;
  logic [NumThreads-1:0][NumCandidates-1:0] barrier_qualify;
  logic [NumThreads-1:0][NumCandidates-1:0] barrier_pick;
  logic [NumThreads-1:0][NumCandidates-1:0] report_candidate;
  logic [NumThreads-1:0][NumCandidates-1:0] report_qualify;
  logic [NumThreads-1:0][NumCandidates-1:0] report_pick;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      logic [NumCandidates-1:0] raise;
      logic [NumCandidates-1:0] behind;
      logic [NumCandidates-1:0] refetch;
      logic [NumCandidates-1:0] refetch_inside;
      rob_id_t [NumCandidates-1:0] rob_id;
      rob_id_t [NumCandidates-1:0] raise_id;

      any_pending[thread] = |pending_i[thread];
      mispredict_in_match[thread] = 1'b0;
      for (int unsigned port = 0; port < NumVerdict; port++) begin
        mispredict_in_match[thread] |= stage_alive[port] && stage_q[port].hit &&
            stage_q[port].mispredict && stage_q[port].thread == 1'(thread);
      end
      barrier_keep[thread] = barrier_q[thread].valid &&
          !squashed_by(flush_i[thread], barrier_q[thread].rob_id) &&
          (any_pending[thread] || mispredict_in_match[thread]);

      // Raise only for loads with a live token, which are in flight. The id after a load
      // outside the window or already committed can lie past a pending entry, and the select
      // gives a pending entry the wrap bit of its place behind the barrier.
      for (int unsigned port = 0; port < NumVerdict; port++) begin
        rob_id[port] = verdict_i[port].rob_id;
        raise_id[port] = next_id(verdict_i[port].rob_id);
        raise[port] = verdict_take[port] && lookup_i[port].hit && verdict_i[port].mispredict &&
            verdict_i[port].thread == 1'(thread);
        refetch[port] = refetch_candidate[port] && verdict_i[port].thread == 1'(thread);
      end
      rob_id[NumVerdict] = '0;
      raise_id[NumVerdict] = barrier_q[thread].rob_id;
      raise[NumVerdict] = barrier_keep[thread];
      refetch[NumVerdict] = 1'b0;

      // Report loads held in the window first, so that a verdict outside it never hides one
      refetch_inside = refetch & {1'b0, verdict_in_window};
      if (refetch_inside != '0) begin
        refetch = refetch_inside;
      end

      // Let the kept barrier win a tie of index. With a full window the barrier can stand at
      // the oldest entry while the youngest load mispredicts, and that load's next id then has
      // the barrier's index with the other wrap bit, which the age compare orders neither way.
      // The kept id is the older one, because a new id lies one past a load in flight. The
      // tied id stays a candidate, because with a faulty core it can be older than a third id.
      behind = '0;
      for (int unsigned port = 0; port < NumVerdict; port++) begin
        behind[port] = barrier_keep[thread] &&
            (raise_id[port] & IndexMask) == (barrier_q[thread].rob_id & IndexMask);
      end

      barrier_candidate[thread] = raise;
      barrier_qualify[thread] = oldest_qualify(raise, raise_id) & ~behind;
      barrier_pick[thread] = lowest_onehot(raise, barrier_qualify[thread]);
      barrier_d[thread] = '{valid: |raise, rob_id: select_id(barrier_pick[thread], raise_id)};

      report_candidate[thread] = refetch;
      report_qualify[thread] = oldest_qualify(refetch, rob_id);
      report_pick[thread] = lowest_onehot(refetch, report_qualify[thread]);
      refetch_d[thread] = '{valid: |refetch, rob_id: select_id(report_pick[thread], rob_id)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_q <= '0;
      refetch_q <= '0;
    end else begin
      barrier_q <= barrier_d;
      refetch_q <= refetch_d;
    end
  end

  assign barrier_o = barrier_q;
  assign refetch_o = refetch_q;

  // Token id bits above the configured width are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unused_fields = 1'b0;
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      unused_fields ^= ^lookup_i[port].token;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  for (genvar port = 0; port < NumVerdict; port++) begin : g_port_assert
    // A surviving verdict has exactly one outcome in its match cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $onehot0({counted[port], dropped_pending[port], dropped_freed[port]}));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_alive[port] && stage_q[port].hit |->
        $onehot({counted[port], dropped_pending[port], dropped_freed[port]}));

    // A free names a live token
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_o[port].valid |-> live_i[free_o[port].thread][free_o[port].token]);

    // Two verdicts of one cycle never free one token
    for (genvar other = port + 1; other < NumVerdict; other++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(free_o[port].valid && free_o[other].valid &&
            free_o[port].thread == free_o[other].thread &&
            free_o[port].token == free_o[other].token));
    end

    // A mispredict of a load with a live token raises its thread's barrier in the next cycle,
    // to the next id or older unless every raising id had an older one
    for (genvar thread = 0; thread < NumThreads; thread++) begin : g_raise
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          verdict_take[port] && lookup_i[port].hit && verdict_i[port].mispredict &&
          verdict_i[port].thread == 1'(thread) |=>
          barrier_q[thread].valid);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          verdict_take[port] && lookup_i[port].hit && verdict_i[port].mispredict &&
          verdict_i[port].thread == 1'(thread) && |barrier_qualify[thread] |=>
          !hlv_replay_older(next_id($past(verdict_i[port].rob_id)), barrier_q[thread].rob_id,
                            IndexBits));

      // No candidate of the report is older than the report, unless every one had an older one
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          report_candidate[thread][port] && |report_qualify[thread] |=>
          refetch_q[thread].valid &&
          !hlv_replay_older($past(verdict_i[port].rob_id), refetch_q[thread].rob_id, IndexBits));
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    // A match names live tokens only
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (match_o[thread] & ~live_i[thread]) == '0);

    // Each pick takes exactly one candidate when there is one
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $onehot0(barrier_pick[thread]) &&
        (barrier_pick[thread] & ~barrier_candidate[thread]) == '0 &&
        |barrier_pick[thread] == |barrier_candidate[thread]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $onehot0(report_pick[thread]) &&
        (report_pick[thread] & ~report_candidate[thread]) == '0 &&
        |report_pick[thread] == |report_candidate[thread]);

    // The lowest qualifying candidate is picked, or the lowest candidate if none qualifies
    for (genvar i = 0; i < NumCandidates; i++) begin : g_candidate
      localparam logic [NumCandidates-1:0] Lower = NumCandidates'((1 << i) - 1);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          barrier_qualify[thread][i] && !(|(barrier_qualify[thread] & Lower)) |->
          barrier_pick[thread][i]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(|barrier_qualify[thread]) && barrier_candidate[thread][i] &&
          !(|(barrier_candidate[thread] & Lower)) |->
          barrier_pick[thread][i]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          report_qualify[thread][i] && !(|(report_qualify[thread] & Lower)) |->
          report_pick[thread][i]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(|report_qualify[thread]) && report_candidate[thread][i] &&
          !(|(report_candidate[thread] & Lower)) |->
          report_pick[thread][i]);
    end

    // The barrier stays while anything of its thread is pending
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        any_pending[thread] |-> barrier_q[thread].valid);

    // The barrier only moves to an older id, unless a flush squashes it or every raising id
    // had an older one
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        barrier_keep[thread] && |barrier_qualify[thread] |=>
        !hlv_replay_older($past(barrier_q[thread].rob_id), barrier_q[thread].rob_id, IndexBits));

    // Outputs idle at zero
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !barrier_q[thread].valid |-> barrier_q[thread].rob_id == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !refetch_q[thread].valid |-> refetch_q[thread].rob_id == '0);
  end
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
