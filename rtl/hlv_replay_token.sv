// Replay token tables and credits

module hlv_replay_token
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  hlv_replay_mode_t                                       mode_i,
    // Only valid, thread, ROB id and predicted are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hlv_replay_dispatch_t [NumDispatch-1:0]                 dispatch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hlv_replay_grant_t    [NumDispatch-1:0]                 grant_o,
    // The mispredict bit belongs to the window
    /* verilator lint_off UNUSEDSIGNAL */
    input  hlv_replay_verdict_t  [ NumVerdict-1:0]                 verdict_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hlv_replay_lookup_t   [ NumVerdict-1:0]                 lookup_o,
    input  hlv_replay_free_t     [ NumVerdict-1:0]                 free_i,
    input  hlv_replay_rob_t      [ NumThreads-1:0]                 flush_i,
    output token_vector_t        [ NumThreads-1:0]                 live_o,
    output token_vector_t        [ NumThreads-1:0]                 clear_o,
    output logic                 [ NumThreads-1:0][CreditBits-1:0] free_count_o,
    output logic                 [ NumThreads-1:0][CreditBits-1:0] credit_o,
    output hlv_replay_events_t   [ NumThreads-1:0]                 events_o,
    output hlv_replay_errors_t   [ NumThreads-1:0]                 errors_o
);

  localparam int unsigned Tokens = Cfg.Tokens;
  localparam int unsigned TokenBits = hlv_replay_token_bits(Cfg);
  localparam int unsigned IndexBits = Cfg.RobIndexBits;
  localparam int unsigned TagBits = IndexBits + 1;
  localparam int unsigned RankBits = $clog2(NumDispatch);
  localparam int unsigned CountBits = $clog2(NumDispatch + 1);

  typedef logic [Tokens-1:0] live_t;
  typedef logic [TokenBits-1:0] token_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [RankBits-1:0] rank_t;
  typedef logic [CountBits-1:0] count_t;

  // Check the sizes against the port widths
  if ((Tokens < 2) || (Tokens > MaxTokens)) begin : g_tokens_error
    $error("hlv_replay_token: %0d tokens, 2 to %0d supported", Tokens, MaxTokens);
  end
  if ((IndexBits < 1) || (IndexBits > MaxRobIndexBits)) begin : g_index_error
    $error("hlv_replay_token: %0d ROB index bits, 1 to %0d supported", IndexBits, MaxRobIndexBits);
  end

  // Lowest set bit of a token set, as a one-hot set
  function automatic live_t lowest_one(live_t tokens);
    live_t lowest;
    for (int unsigned token = 0; token < Tokens; token++) begin
      lowest[token] = tokens[token] && ((tokens & live_t'((1 << token) - 1)) == '0);
    end
    return lowest;
  endfunction

  // Number of a one-hot token
  function automatic token_t encode(live_t onehot);
    token_t number;
    number = '0;
    for (int unsigned token = 0; token < Tokens; token++) begin
      number |= onehot[token] ? token_t'(token) : '0;
    end
    return number;
  endfunction

  logic   [ NumThreads-1:0][     Tokens-1:0] live_q;
  tag_t   [ NumThreads-1:0][     Tokens-1:0] tag_q;
  logic   [ NumThreads-1:0][ CreditBits-1:0] free_count_q;
  token_t [ NumThreads-1:0][NumDispatch-1:0] next_free_q;

  logic   [ NumThreads-1:0][     Tokens-1:0] live_d;
  logic   [ NumThreads-1:0][ CreditBits-1:0] free_count_d;
  token_t [ NumThreads-1:0][NumDispatch-1:0] next_free_d;

  logic   [NumDispatch-1:0]                  predicted;
  rank_t  [NumDispatch-1:0]                  rank;
  logic   [ NumThreads-1:0]                  credit_on;
  logic   [ NumThreads-1:0][     Tokens-1:0] granted;
  logic   [ NumThreads-1:0][     Tokens-1:0] verdict_free;
  logic   [ NumThreads-1:0][     Tokens-1:0] flush_free;
  logic   [ NumThreads-1:0][     Tokens-1:0] overwrite_free;
  logic   [ NumThreads-1:0][     Tokens-1:0] freed;
  logic   [ NumThreads-1:0][NumDispatch-1:0] overwrite;
  live_t  [ NumVerdict-1:0]                  verdict_match;
  tag_t   [ NumThreads-1:0][     Tokens-1:0] grant_tag;

  // Rank each predicted load among the older ones of its thread
  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      predicted[slot] = dispatch_i[slot].valid && dispatch_i[slot].predicted;
      rank[slot] = '0;
      for (int unsigned older = 0; older < slot; older++) begin
        rank[slot] += rank_t'(predicted[older] &&
                              (dispatch_i[older].thread == dispatch_i[slot].thread));
      end
    end
  end

  // Grant the registered lowest free tokens within the credit
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_credit
    assign credit_on[thread] = mode_i.enable && !mode_i.refetch_only;
    assign free_count_o[thread] = free_count_q[thread];
    assign credit_o[thread] = credit_on[thread] ? free_count_q[thread] : '0;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      grant_o[slot].valid = predicted[slot] &&
          (CreditBits'(rank[slot]) < credit_o[dispatch_i[slot].thread]);
      grant_o[slot].token = token_id_t'(next_free_q[dispatch_i[slot].thread][rank[slot]]);
    end
  end

  // Mark the granted tokens and their loads' ids
  always_comb begin
    granted   = '0;
    grant_tag = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned token = 0; token < Tokens; token++) begin
        for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
          if (grant_o[slot].valid && (dispatch_i[slot].thread == thread[0]) &&
              (grant_o[slot].token == token_id_t'(token))) begin
            granted[thread][token] = 1'b1;
            grant_tag[thread][token] |= dispatch_i[slot].rob_id[TagBits-1:0];
          end
        end
      end
    end
  end

  // Find each verdict's token among the live tokens of its thread
  always_comb begin
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      for (int unsigned token = 0; token < Tokens; token++) begin
        verdict_match[port][token] = verdict_i[port].valid &&
            live_q[verdict_i[port].thread][token] &&
            (tag_q[verdict_i[port].thread][token] == verdict_i[port].rob_id[TagBits-1:0]);
      end
      lookup_o[port].hit   = |verdict_match[port];
      lookup_o[port].token = token_id_t'(encode(verdict_match[port]));
    end
  end

  // Collect the frees of counted verdicts, flushes and overwritten entries
  always_comb begin
    verdict_free   = '0;
    flush_free     = '0;
    overwrite_free = '0;
    overwrite      = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned token = 0; token < Tokens; token++) begin
        for (int unsigned port = 0; port < NumVerdict; port++) begin
          if (free_i[port].valid && (free_i[port].thread == thread[0]) &&
              (free_i[port].token == token_id_t'(token))) begin
            verdict_free[thread][token] = 1'b1;
          end
        end

        flush_free[thread][token] = flush_i[thread].valid &&
            hlv_replay_squashed(rob_id_t'(tag_q[thread][token]), flush_i[thread].rob_id, IndexBits);

        // An index reused in the cycle that a counted verdict or the flush frees its token is
        // no error, because the core may commit the load and redispatch its index at once
        for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
          if (dispatch_i[slot].valid && (dispatch_i[slot].thread == thread[0]) &&
              live_q[thread][token] &&
              (tag_q[thread][token][IndexBits-1:0] == dispatch_i[slot].rob_id[IndexBits-1:0]))
          begin
            overwrite_free[thread][token] = 1'b1;
            overwrite[thread][slot] = !verdict_free[thread][token] && !flush_free[thread][token];
          end
        end
      end
      freed[thread] = live_q[thread] & (verdict_free[thread] | flush_free[thread] |
                                        overwrite_free[thread]);
    end
  end

  // Free through the live bit, then add the grants
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      live_d[thread] = (live_q[thread] & ~freed[thread]) | granted[thread];
    end
  end

  // Count and order the free tokens of the next cycle
  always_comb begin
    live_t remaining;
    live_t lowest;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      free_count_d[thread] = CreditBits'($countones(~live_d[thread]));
      remaining = ~live_d[thread];
      for (int unsigned pick = 0; pick < NumDispatch; pick++) begin
        lowest = lowest_one(remaining);
        next_free_d[thread][pick] = encode(lowest);
        remaining &= ~lowest;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      free_count_q <= {NumThreads{CreditBits'(Tokens)}};
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        for (int unsigned pick = 0; pick < NumDispatch; pick++) begin
          next_free_q[thread][pick] <= token_t'(pick % Tokens);
        end
      end
    end else begin
      live_q <= live_d;
      free_count_q <= free_count_d;
      next_free_q <= next_free_d;
    end
  end

  // Write the load's id into each granted token. A free token's id is never read, so the ids
  // need no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned token = 0; token < Tokens; token++) begin
        if (granted[thread][token]) begin
          tag_q[thread][token] <= grant_tag[thread][token];
        end
      end
    end
  end

  // Drive the live bits and the column clear
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_live
    assign live_o[thread]  = token_vector_t'(live_q[thread]);
    assign clear_o[thread] = token_vector_t'(freed[thread]);
  end

  // Count grants, loads without a token and overwrites
  always_comb begin
    events_o = '0;
    errors_o = '0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
        if (dispatch_i[slot].thread == thread[0]) begin
          events_o[thread].granted += 3'(grant_o[slot].valid);
          events_o[thread].no_token += 3'(predicted[slot] && !grant_o[slot].valid);
        end
      end
      errors_o[thread].overwrite = 3'(count_t'($countones(overwrite[thread])));
      if (!mode_i.refetch_only) begin
        errors_o[thread].no_credit = events_o[thread].no_token;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Keep each property on readable lines, because the formatter splits every $past call
  // verilog_format: off
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  localparam token_vector_t UsedTokens = token_vector_t'((1 << Tokens) - 1);

  for (genvar slot = 0; slot < NumDispatch; slot++) begin : g_slot_assert
    // A token is never granted while live
    a_grant_not_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o[slot].valid |->
        !live_q[dispatch_i[slot].thread][grant_o[slot].token[TokenBits-1:0]]);

    // A granted token is live in the next cycle
    a_grant_live_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o[slot].valid |=>
        live_q[$past(dispatch_i[slot].thread)][$past(grant_o[slot].token[TokenBits-1:0])]);

    // Only predicted loads get a token
    a_grant_predicted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_o[slot].valid |-> predicted[slot]);

    for (genvar other = slot + 1; other < NumDispatch; other++) begin : g_pair
      // Two loads of one thread never share a token
      a_grant_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          grant_o[slot].valid && grant_o[other].valid &&
          (dispatch_i[slot].thread == dispatch_i[other].thread) |->
          grant_o[slot].token != grant_o[other].token);

      // Dispatches of one thread in one cycle name distinct entries
      a_dispatch_distinct :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          dispatch_i[slot].valid && dispatch_i[other].valid &&
          (dispatch_i[slot].thread == dispatch_i[other].thread) |->
          dispatch_i[slot].rob_id[IndexBits-1:0] != dispatch_i[other].rob_id[IndexBits-1:0]);
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    logic [CountBits-1:0] grants;
    live_t reference;
    logic [NumDispatch-1:0] reference_ok;

    always_comb begin
      grants = '0;
      for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
        grants += CountBits'(grant_o[slot].valid && (dispatch_i[slot].thread == 1'(thread)));
      end
    end

    // Recompute the lowest free tokens from the live bits
    always_comb begin
      reference = ~live_q[thread];
      for (int unsigned pick = 0; pick < NumDispatch; pick++) begin
        reference_ok[pick] = (pick >= free_count_q[thread]) ||
            (next_free_q[thread][pick] == encode(lowest_one(reference)));
        reference = reference & ~lowest_one(reference);
      end
    end

    // Grants never exceed the credit
    a_grant_within_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CreditBits'(grants) <= credit_o[thread]);

    // The free count is that of the live bits, so the credit counts every grant and free of
    // the previous cycle
    a_free_count_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_count_o[thread] == CreditBits'($countones(~live_q[thread])));
    a_free_count_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        1'b1 |=> free_count_o[thread] == CreditBits'($countones(~$past(live_d[thread]))));

    // The credit is the free count while credits are on and zero otherwise
    a_credit_mode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_o[thread] == (credit_on[thread] ? free_count_o[thread] : '0));

    // The registered choice is the lowest free tokens of the live bits
    a_next_free_lowest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &reference_ok);

    // A counted verdict frees a live token
    for (genvar port = 0; port < NumVerdict; port++) begin : g_free_assert
      a_free_live :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          free_i[port].valid && (free_i[port].thread == 1'(thread)) |->
          live_q[thread][free_i[port].token[TokenBits-1:0]]);
    end

    // A freed token was live and is free in the next cycle
    a_clear_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (clear_o[thread] & ~live_o[thread]) == '0);
    a_freed_not_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        freed[thread] != '0 |=> (live_q[thread] & $past(freed[thread])) == '0);

    // A flush leaves no live token of a squashed load
    a_flush_frees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i[thread].valid |=> (live_q[thread] & $past(flush_free[thread]) &
        ~$past(granted[thread])) == '0);

    // Tokens above the configured count never show
    a_upper_tokens_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((live_o[thread] | clear_o[thread]) & ~UsedTokens) == '0);
  end

  for (genvar port = 0; port < NumVerdict; port++) begin : g_lookup_assert
    // A lookup finds at most one token, and that one is live with the verdict's id
    a_lookup_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(verdict_match[port]));
    a_lookup_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_o[port].hit |->
        live_q[verdict_i[port].thread][lookup_o[port].token[TokenBits-1:0]] &&
        (tag_q[verdict_i[port].thread][lookup_o[port].token[TokenBits-1:0]] ==
         verdict_i[port].rob_id[TagBits-1:0]));
  end
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
