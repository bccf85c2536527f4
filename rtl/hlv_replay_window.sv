// Replay window of ROB entries

module hlv_replay_window
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned Entries = hlv_replay_entries(Cfg)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  hlv_replay_dispatch_t [NumDispatch-1:0]              dispatch_i,
    input  hlv_replay_grant_t    [NumDispatch-1:0]              grant_i,
    input  token_vector_t        [NumDispatch-1:0]              vector_i,
    input  hlv_replay_issue_t    [   NumIssue-1:0]              issue_i,
    input  logic                 [   NumIssue-1:0]              issue_stale_i,
    output logic                 [   NumIssue-1:0]              issue_take_o,
    input  hlv_replay_verdict_t  [ NumVerdict-1:0]              verdict_i,
    input  hlv_replay_lookup_t   [ NumVerdict-1:0]              lookup_i,
    input  token_vector_t        [ NumThreads-1:0]              live_i,
    output hlv_replay_free_t     [ NumVerdict-1:0]              free_o,
    input  token_vector_t        [ NumThreads-1:0]              clear_i,
    output token_vector_t        [ NumThreads-1:0]              match_o,
    input  hlv_replay_rob_t      [ NumThreads-1:0]              flush_i,
    input  hlv_replay_accept_t   [   NumSlots-1:0]              accept_i,
    output hlv_replay_reg_t      [   NumSlots-1:0]              accept_dst_o,
    output logic                 [ NumThreads-1:0][Entries-1:0] pending_o,
    output hlv_replay_rob_t      [ NumThreads-1:0]              barrier_o,
    output hlv_replay_rob_t      [ NumThreads-1:0]              refetch_o,
    output hlv_replay_events_t   [ NumThreads-1:0]              events_o,
    output hlv_replay_errors_t   [ NumThreads-1:0]              errors_o
);

  localparam int unsigned IndexBits = Cfg.RobIndexBits;
  localparam int unsigned Tokens = Cfg.Tokens;
  localparam int unsigned PregBits = Cfg.PregBits;

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [Tokens-1:0] vector_t;
  typedef logic [PregBits-1:0] dst_t;

  // Entry fields that change only at dispatch
  typedef struct packed {
    logic wrap;
    logic predicted;
    logic had_token;
  } entry_flags_t;

  typedef struct packed {
    logic valid;
    dst_t dst;
  } entry_dst_t;

  localparam int unsigned FlagBits = $bits(entry_flags_t);
  localparam int unsigned DstBits = $bits(entry_dst_t);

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

  function automatic entry_vec_t wrap_match(entry_vec_t wrap, logic rob_wrap);
    return ~(wrap ^{Entries{rob_wrap}});
  endfunction

  function automatic logic squashed_by(hlv_replay_rob_t flush, rob_id_t rob_id);
    return flush.valid && hlv_replay_squashed(rob_id, flush.rob_id, IndexBits);
  endfunction

  // Entry state
  entry_vec_t [NumThreads-1:0] valid_q;
  entry_vec_t [NumThreads-1:0] issued_q;
  entry_vec_t [NumThreads-1:0] pending_q;
  entry_flags_t [NumThreads-1:0][Entries-1:0] flags_q;
  vector_t [NumThreads-1:0][Entries-1:0] vector_q;
  entry_dst_t [NumThreads-1:0][Entries-1:0] dst_q;

  // Flag columns for the entry reads
  entry_vec_t [NumThreads-1:0] wrap_q;
  entry_vec_t [NumThreads-1:0] predicted_q;
  entry_vec_t [NumThreads-1:0] had_token_q;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        wrap_q[thread][entry] = flags_q[thread][entry].wrap;
        predicted_q[thread][entry] = flags_q[thread][entry].predicted;
        had_token_q[thread][entry] = flags_q[thread][entry].had_token;
      end
    end
  end

  // Squash compare of every entry against its own thread's flush
  entry_vec_t [NumThreads-1:0] squash;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        squash[thread][entry] =
            squashed_by(flush_i[thread], rob_id_t'({wrap_q[thread][entry], index_t'(entry)}));
      end
    end
  end

  // Decode dispatch writes. A dispatch that the flush of its own cycle squashes writes
  // nothing, so that the entry never holds an instruction the core has already dropped.
  logic [NumDispatch-1:0] dispatch_write;
  entry_vec_t [NumThreads-1:0] write_set;
  entry_flags_t [NumThreads-1:0][Entries-1:0] write_flags;
  vector_t [NumThreads-1:0][Entries-1:0] write_vector;
  entry_dst_t [NumThreads-1:0][Entries-1:0] write_dst;
  entry_vec_t [NumThreads-1:0][NumDispatch-1:0] write_onehot;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      dispatch_write[slot] = dispatch_i[slot].valid &&
          !squashed_by(flush_i[dispatch_i[slot].thread], dispatch_i[slot].rob_id);
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        write_onehot[thread][slot] = entry_onehot(index_of(dispatch_i[slot].rob_id)) &
            {Entries{dispatch_write[slot] && dispatch_i[slot].thread == 1'(thread)}};
      end
    end

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      write_set[thread] = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        write_flags[thread][entry]  = '0;
        write_vector[thread][entry] = '0;
        write_dst[thread][entry]    = '0;
        for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
          logic write;
          entry_flags_t flags;
          entry_dst_t dst;
          write = write_onehot[thread][slot][entry];
          flags = '{
              wrap: wrap_of(dispatch_i[slot].rob_id),
              predicted: dispatch_i[slot].predicted,
              had_token: grant_i[slot].valid
          };
          dst = '{valid: dispatch_i[slot].dst_valid, dst: dispatch_i[slot].dst[PregBits-1:0]};
          write_set[thread][entry] |= write;
          write_flags[thread][entry] |= {FlagBits{write}} & flags;
          write_vector[thread][entry] |= {Tokens{write}} & vector_i[slot][Tokens-1:0];
          write_dst[thread][entry] |= {DstBits{write}} & dst;
        end
      end
    end
  end

  // Decode acceptances per entry
  entry_vec_t [NumThreads-1:0] accept_set;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      accept_set[thread] = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        accept_set[thread] |= entry_onehot(index_of(accept_i[slot].rob_id)) &
            wrap_match(wrap_q[thread], wrap_of(accept_i[slot].rob_id)) &
            {Entries{accept_i[slot].valid && accept_i[slot].thread == 1'(thread)}};
      end
      accept_set[thread] &= valid_q[thread];
    end
  end

  // Give the destination of each acceptance that takes effect
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      hlv_replay_accept_t accept;
      entry_vec_t select;
      entry_dst_t dst;
      logic entry_match;
      logic squashed;
      accept = accept_i[slot];
      squashed = squashed_by(flush_i[accept.thread], accept.rob_id);
      select = entry_onehot(index_of(accept.rob_id)) & valid_q[accept.thread] &
          wrap_match(wrap_q[accept.thread], wrap_of(accept.rob_id));
      dst = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        dst |= {DstBits{select[entry]}} & dst_q[accept.thread][entry];
      end
      entry_match = |select;
      accept_dst_o[slot] = '{
          valid: accept.valid && entry_match && dst.valid && !squashed,
          dst: preg_id_t'(dst.dst)
      };
    end
  end

  // Look up the entry of each issue report
  logic [NumIssue-1:0] issue_entry_match;
  logic [NumIssue-1:0] issue_squashed;
  logic [NumIssue-1:0] issue_accepted;
  logic [NumIssue-1:0] issue_error;

  always_comb begin
    for (int unsigned port = 0; port < NumIssue; port++) begin
      logic thread;
      rob_id_t rob_id;
      entry_vec_t select;
      thread = issue_i[port].thread;
      rob_id = issue_i[port].rob_id;
      select = entry_onehot(index_of(rob_id));
      issue_entry_match[port] = |(select & valid_q[thread]) &&
          |(select & wrap_q[thread]) == wrap_of(rob_id);
      issue_squashed[port] = squashed_by(flush_i[thread], rob_id);
      issue_accepted[port] = 1'b0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        issue_accepted[port] |= accept_i[slot].valid && accept_i[slot].thread == thread &&
            accept_i[slot].rob_id == rob_id;
      end
      issue_take_o[port] = issue_i[port].valid && issue_entry_match[port] &&
          !issue_squashed[port] && !issue_accepted[port];
      issue_error[port] = issue_i[port].valid && !issue_squashed[port] && !issue_entry_match[port];
    end
  end

  // Decode issue reports per entry. The stale result comes late from the register table,
  // so it gates each report's decode only at the last level.
  entry_vec_t [NumThreads-1:0] issue_set;
  entry_vec_t [NumThreads-1:0] stale_set;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      issue_set[thread] = '0;
      stale_set[thread] = '0;
      for (int unsigned port = 0; port < NumIssue; port++) begin
        entry_vec_t hit;
        hit = entry_onehot(index_of(issue_i[port].rob_id)) &
            wrap_match(wrap_q[thread], wrap_of(issue_i[port].rob_id)) &
            {Entries{issue_i[port].valid && issue_i[port].thread == 1'(thread)}};
        issue_set[thread] |= hit;
        stale_set[thread] |= hit & {Entries{issue_stale_i[port]}};
      end
      issue_set[thread] &= valid_q[thread];
      stale_set[thread] &= valid_q[thread];
    end
  end

  // Verdict pipeline, barrier and refetch report
  hlv_replay_errors_t [NumThreads-1:0] verdict_errors;

  hlv_replay_verdict #(
      .Cfg(Cfg)
  ) u_verdict (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .verdict_i  (verdict_i),
      .lookup_i   (lookup_i),
      .live_i     (live_i),
      .flush_i    (flush_i),
      .valid_i    (valid_q),
      .wrap_i     (wrap_q),
      .predicted_i(predicted_q),
      .had_token_i(had_token_q),
      .pending_i  (pending_q),
      .free_o     (free_o),
      .match_o    (match_o),
      .barrier_o  (barrier_o),
      .refetch_o  (refetch_o),
      .events_o   (events_o),
      .errors_o   (verdict_errors)
  );

  // Count issue errors per thread
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      errors_o[thread] = verdict_errors[thread];
      for (int unsigned port = 0; port < NumIssue; port++) begin
        errors_o[thread].issue += 3'(issue_error[port] && issue_i[port].thread == 1'(thread));
      end
    end
  end

  // Mark issued entries that hold a mispredicted token
  entry_vec_t [NumThreads-1:0] match_set;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        match_set[thread][entry] = valid_q[thread][entry] &&
            (issued_q[thread][entry] || issue_set[thread][entry]) &&
            |(vector_q[thread][entry] & match_o[thread][Tokens-1:0]);
      end
    end
  end

  // Update entry status. A dispatch wins over everything, then a flush or an acceptance.
  entry_vec_t [NumThreads-1:0] valid_d;
  entry_vec_t [NumThreads-1:0] issued_d;
  entry_vec_t [NumThreads-1:0] pending_d;
  entry_flags_t [NumThreads-1:0][Entries-1:0] flags_d;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      entry_vec_t keep;
      keep = ~write_set[thread] & ~squash[thread] & ~accept_set[thread];
      valid_d[thread] = (valid_q[thread] & ~squash[thread]) | write_set[thread];
      issued_d[thread] = (issued_q[thread] | issue_set[thread]) & ~write_set[thread] &
          ~accept_set[thread];
      pending_d[thread] = (pending_q[thread] | stale_set[thread] | match_set[thread]) & keep;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        flags_d[thread][entry] = ({FlagBits{!write_set[thread][entry]}} & flags_q[thread][entry]) |
            write_flags[thread][entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      issued_q  <= '0;
      pending_q <= '0;
      flags_q   <= '0;
    end else begin
      valid_q   <= valid_d;
      issued_q  <= issued_d;
      pending_q <= pending_d;
      flags_q   <= flags_d;
    end
  end

  // Clear freed columns, including vectors written in this cycle
  vector_t [NumThreads-1:0][Entries-1:0] vector_d;
  entry_dst_t [NumThreads-1:0][Entries-1:0] dst_d;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        logic write;
        write = write_set[thread][entry];
        vector_d[thread][entry] = (({Tokens{!write}} & vector_q[thread][entry]) |
                                   write_vector[thread][entry]) & ~clear_i[thread][Tokens-1:0];
        dst_d[thread][entry] = ({DstBits{!write}} & dst_q[thread][entry]) |
            write_dst[thread][entry];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    vector_q <= vector_d;
    dst_q    <= dst_d;
  end

  assign pending_o = pending_q;

  // Sources and upper id bits have no use here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unused_fields = 1'b0;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      unused_fields ^= ^{dispatch_i[slot], grant_i[slot].token, vector_i[slot]};
    end
    for (int unsigned port = 0; port < NumIssue; port++) begin
      unused_fields ^= ^issue_i[port];
    end
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      unused_fields ^= ^clear_i[thread];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  for (genvar slot = 0; slot < NumDispatch; slot++) begin : g_dispatch_assert
    // Two dispatches of one cycle never write one entry
    for (genvar other = slot + 1; other < NumDispatch; other++) begin : g_pair
      for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (write_onehot[thread][slot] & write_onehot[thread][other]) == '0);
      end
    end

    // A grant goes to a load dispatched as consuming a prediction
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_i[slot].valid |-> dispatch_i[slot].valid && dispatch_i[slot].predicted);
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_accept_assert
    // Only pending entries are accepted
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept_i[slot].valid |->
        pending_q[accept_i[slot].thread][index_of(accept_i[slot].rob_id)] &&
        wrap_q[accept_i[slot].thread][index_of(accept_i[slot].rob_id)] ==
        wrap_of(accept_i[slot].rob_id));
  end

  for (genvar port = 0; port < NumIssue; port++) begin : g_issue_assert
    // A taken report names a valid entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_take_o[port] |->
        valid_q[issue_i[port].thread][index_of(issue_i[port].rob_id)]);
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      // A pending entry is valid and issued
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pending_q[thread][entry] |-> valid_q[thread][entry] && issued_q[thread][entry]);

      // Every pending entry is at or younger than its thread's barrier
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pending_q[thread][entry] |-> barrier_o[thread].valid &&
          !hlv_replay_older(rob_id_t'({wrap_q[thread][entry], index_t'(entry)}),
                            barrier_o[thread].rob_id, IndexBits));

      // No entry that a flush squashes stays valid
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          $past(flush_i[thread].valid) && valid_q[thread][entry] |->
          !hlv_replay_squashed(rob_id_t'({wrap_q[thread][entry], index_t'(entry)}),
                               $past(flush_i[thread].rob_id), IndexBits));

      // An acceptance leaves its entry neither pending nor issued
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          accept_set[thread][entry] && !write_set[thread][entry] |=>
          !pending_q[thread][entry] && !issued_q[thread][entry]);
    end
  end

  // A destination is given only for an acceptance
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_accept_dst_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept_dst_o[slot].valid |-> accept_i[slot].valid);
  end
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
