// Replay engine properties

module hlv_replay_props
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned Entries = hlv_replay_entries(Cfg),
    localparam int unsigned Tokens = Cfg.Tokens,
    localparam int unsigned IndexBits = Cfg.RobIndexBits
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input hlv_replay_dispatch_t [NumDispatch-1:0]                  dispatch_i,
    input logic                 [ NumThreads-1:0][ CreditBits-1:0] credit_i,
    input hlv_replay_grant_t    [NumDispatch-1:0]                  grant_i,
    input hlv_replay_verdict_t  [ NumVerdict-1:0]                  verdict_i,
    input hlv_replay_free_t     [ NumVerdict-1:0]                  free_i,
    input token_vector_t        [ NumThreads-1:0]                  live_i,
    input token_vector_t        [ NumThreads-1:0]                  clear_i,
    input logic                 [ NumThreads-1:0][     Tokens-1:0][IndexBits:0] tag_i,
    input hlv_replay_rob_t      [ NumThreads-1:0]                  flush_i,
    input logic                 [ NumThreads-1:0][    Entries-1:0] valid_i,
    input logic                 [ NumThreads-1:0][    Entries-1:0] wrap_i,
    input logic                 [ NumThreads-1:0][    Entries-1:0] pending_i,
    input hlv_replay_rob_t      [ NumThreads-1:0]                  barrier_i,
    input hlv_replay_request_t  [   NumSlots-1:0]                  request_i
);

  localparam int unsigned TokenBits = hlv_replay_token_bits(Cfg);
  localparam int unsigned RankBits = $clog2(NumDispatch);

  typedef logic [IndexBits:0] id_t;
  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_vec_t;

  function automatic logic squashed_by(hlv_replay_rob_t flush, id_t id);
    return flush.valid && hlv_replay_squashed(rob_id_t'(id), flush.rob_id, IndexBits);
  endfunction

  function automatic id_t entry_id(logic wrap, int unsigned entry);
    return {wrap, index_t'(entry)};
  endfunction

  // Grant loads within the credit, in slot order per thread
  logic [NumDispatch-1:0] granted;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      logic [RankBits-1:0] rank;
      rank = '0;
      for (int unsigned older = 0; older < slot; older++) begin
        rank += RankBits'(dispatch_i[older].valid && dispatch_i[older].predicted &&
                          dispatch_i[older].thread == dispatch_i[slot].thread);
      end
      granted[slot] = dispatch_i[slot].valid && dispatch_i[slot].predicted &&
          CreditBits'(rank) < credit_i[dispatch_i[slot].thread];
    end
  end

  // Track which entries hold a token by the specification's verdict outcomes
  typedef struct packed {
    logic valid;
    logic thread;
    id_t  id;
    logic hit;
    logic pending;
  } stage_t;

  entry_vec_t [NumThreads-1:0] held_q;
  stage_t [NumVerdict-1:0] stage_q;
  stage_t [NumVerdict-1:0] stage_d;
  entry_vec_t [NumThreads-1:0] release_token;
  entry_vec_t [NumThreads-1:0] written;
  entry_vec_t [NumThreads-1:0] written_grant;

  always_comb begin
    release_token = '0;
    written = '0;
    written_grant = '0;

    // Verdicts counted in their match cycle
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      stage_t stage;
      index_t index;
      index = verdict_i[port].rob_id[IndexBits-1:0];
      stage_d[port] = '{
          valid: verdict_i[port].valid &&
              !squashed_by(flush_i[verdict_i[port].thread], verdict_i[port].rob_id[IndexBits:0]),
          thread: verdict_i[port].thread,
          id: verdict_i[port].rob_id[IndexBits:0],
          hit: held_q[verdict_i[port].thread][index] &&
              wrap_i[verdict_i[port].thread][index] == verdict_i[port].rob_id[IndexBits],
          pending: pending_i[verdict_i[port].thread][index]
      };
      stage = stage_q[port];
      index = stage.id[IndexBits-1:0];
      if (stage.valid && !squashed_by(flush_i[stage.thread], stage.id) && stage.hit &&
          !stage.pending && !pending_i[stage.thread][index] && held_q[stage.thread][index]) begin
        release_token[stage.thread][index] = 1'b1;
      end
    end

    // Flushes and overwrites
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (held_q[thread][entry] &&
            squashed_by(flush_i[thread], entry_id(wrap_i[thread][entry], entry))) begin
          release_token[thread][entry] = 1'b1;
        end
      end
    end
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      if (dispatch_i[slot].valid) begin
        index_t index;
        index = dispatch_i[slot].rob_id[IndexBits-1:0];
        written[dispatch_i[slot].thread][index] = 1'b1;
        written_grant[dispatch_i[slot].thread][index] = granted[slot];
        if (held_q[dispatch_i[slot].thread][index]) begin
          release_token[dispatch_i[slot].thread][index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      stage_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        held_q[thread] <= (held_q[thread] & ~release_token[thread] & ~written[thread]) |
            written_grant[thread];
      end
      stage_q <= stage_d;
    end
  end

  // Remember the entries shown in the cycle a flush squashes them
  typedef struct packed {
    logic valid;
    logic thread;
    index_t index;
  } shown_t;

  shown_t [NumSlots-1:0] squashed_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squashed_shown_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        logic thread;
        index_t index;
        thread = request_i[slot].thread;
        index = request_i[slot].rob_id[IndexBits-1:0];
        squashed_shown_q[slot] <= '{
            valid: request_i[slot].valid && valid_i[thread][index] &&
                squashed_by(flush_i[thread], {wrap_i[thread][index], index}),
            thread: thread,
            index: index
        };
      end
    end
  end

  // Find the oldest pending entry of each thread, in age order from the barrier
  entry_vec_t [NumThreads-1:0] shown;
  logic [NumThreads-1:0] oldest_valid;
  index_t [NumThreads-1:0] oldest_index;
  logic [NumThreads-1:0] oldest_valid_q;
  index_t [NumThreads-1:0] oldest_index_q;
  logic [NumThreads-1:0] oldest_shown_q;

  always_comb begin
    shown = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (request_i[slot].valid) begin
        shown[request_i[slot].thread][request_i[slot].rob_id[IndexBits-1:0]] = 1'b1;
      end
    end
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      index_t start;
      start = barrier_i[thread].valid ? barrier_i[thread].rob_id[IndexBits-1:0] : '0;
      oldest_valid[thread] = 1'b0;
      oldest_index[thread] = '0;
      for (int unsigned step = 0; step < Entries; step++) begin
        index_t index;
        index = start + index_t'(step);
        if (pending_i[thread][index] && !oldest_valid[thread]) begin
          oldest_valid[thread] = 1'b1;
          oldest_index[thread] = index;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q <= '0;
      oldest_index_q <= '0;
      oldest_shown_q <= '0;
    end else begin
      oldest_valid_q <= oldest_valid;
      oldest_index_q <= oldest_index;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        oldest_shown_q[thread] <= shown[thread][oldest_index[thread]];
      end
    end
  end

  // verilog_format: off
  /* verilator lint_off SYNCASYNCNET */

  // A token is freed exactly when its load's hold ends, and never granted while live
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_token
    for (genvar token = 0; token < Tokens; token++) begin : g_each
      a_token_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          live_i[thread][token] |->
          held_q[thread][tag_i[thread][token][IndexBits-1:0]] &&
          valid_i[thread][tag_i[thread][token][IndexBits-1:0]] &&
          wrap_i[thread][tag_i[thread][token][IndexBits-1:0]] == tag_i[thread][token][IndexBits]);

      a_token_freed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          clear_i[thread][token] ==
          (live_i[thread][token] && release_token[thread][tag_i[thread][token][IndexBits-1:0]]));

      for (genvar other = token + 1; other < Tokens; other++) begin : g_pair
        a_token_distinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            live_i[thread][token] && live_i[thread][other] |->
            tag_i[thread][token] != tag_i[thread][other]);
      end
    end

    a_token_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $countones(live_i[thread]) == $countones(held_q[thread]));
  end

  for (genvar slot = 0; slot < NumDispatch; slot++) begin : g_grant
    a_grant_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i[slot].valid == granted[slot]);

    a_grant_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_i[slot].valid |->
        !live_i[dispatch_i[slot].thread][grant_i[slot].token[TokenBits-1:0]]);

    for (genvar other = slot + 1; other < NumDispatch; other++) begin : g_pair
      a_grant_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          grant_i[slot].valid && grant_i[other].valid &&
          dispatch_i[slot].thread == dispatch_i[other].thread |->
          grant_i[slot].token != grant_i[other].token);
    end
  end

  for (genvar port = 0; port < NumVerdict; port++) begin : g_free
    a_free_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_i[port].valid |-> live_i[free_i[port].thread][free_i[port].token[TokenBits-1:0]]);

    for (genvar other = port + 1; other < NumVerdict; other++) begin : g_pair
      a_free_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          free_i[port].valid && free_i[other].valid && free_i[port].thread == free_i[other].thread
          |-> free_i[port].token != free_i[other].token);
    end
  end

  // Every pending entry is valid and at or younger than a valid barrier of its thread
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_barrier
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      a_pending_barrier :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pending_i[thread][entry] |->
          valid_i[thread][entry] && barrier_i[thread].valid &&
          !hlv_replay_older(rob_id_t'(entry_id(wrap_i[thread][entry], entry)),
                            barrier_i[thread].rob_id, IndexBits));
    end
  end

  // A request names a pending entry by its own id, and is withdrawn the cycle after a flush
  // squashes it
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_request
    a_request_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_i[slot].valid |->
        pending_i[request_i[slot].thread][request_i[slot].rob_id[IndexBits-1:0]] &&
        wrap_i[request_i[slot].thread][request_i[slot].rob_id[IndexBits-1:0]] ==
        request_i[slot].rob_id[IndexBits] &&
        (request_i[slot].rob_id >> (IndexBits + 1)) == '0);

    for (genvar earlier = 0; earlier < NumSlots; earlier++) begin : g_earlier
      a_request_withdrawn :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          squashed_shown_q[earlier].valid |->
          !(request_i[slot].valid && request_i[slot].thread == squashed_shown_q[earlier].thread &&
            request_i[slot].rob_id[IndexBits-1:0] == squashed_shown_q[earlier].index));
    end
  end

  // The oldest pending entry of a thread is shown in at least one of every two cycles
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_present
    a_present_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        oldest_valid[thread] && oldest_valid_q[thread] &&
        oldest_index[thread] == oldest_index_q[thread] && !oldest_shown_q[thread] |->
        shown[thread][oldest_index[thread]]);
  end

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on

endmodule

// Check every engine instance
bind hlv_replay_top hlv_replay_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .dispatch_i(dispatch),
    .credit_i  (credit_o),
    .grant_i   (grant),
    .verdict_i (verdict),
    .free_i    (verdict_free),
    .live_i    (live),
    .clear_i   (clear),
    .tag_i     (u_token.tag_q),
    .flush_i   (flush),
    .valid_i   (u_window.valid_q),
    .wrap_i    (u_window.wrap_q),
    .pending_i (pending),
    .barrier_i (barrier),
    .request_i (request_o)
);
