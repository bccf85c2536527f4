// Replay request order proof

module hlv_formal_replay_select
  import hlv_replay_pkg::*;
#(
    parameter int unsigned PresentBound = 12,
    parameter int unsigned AcceptWait = 2
) (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input logic            [NumThreads-1:0][(1<<HlvReplayCfgFormal.RobIndexBits)-1:0] pending_i,
    input hlv_replay_rob_t [NumThreads-1:0]                            barrier_i,
    input logic            [  NumSlots-1:0]                            ready_i
);

  localparam hlv_replay_cfg_t Cfg = HlvReplayCfgFormal;
  localparam int unsigned IndexBits = Cfg.RobIndexBits;
  localparam int unsigned Entries = hlv_replay_entries(Cfg);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_vec_t;

  // Unit under proof
  hlv_replay_request_t [NumSlots-1:0] request;
  hlv_replay_accept_t [NumSlots-1:0] accept;
  hlv_replay_events_t [NumThreads-1:0] events;

  hlv_replay_select #(
      .Cfg(Cfg)
  ) u_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pending_i(pending_i),
      .barrier_i(barrier_i),
      .request_o(request),
      .ready_i  (ready_i),
      .accept_o (accept),
      .events_o (events)
  );

  // Start from reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Keep the window's rules. Nothing is pending in reset. While a thread has pending
  // entries, its barrier is valid, was valid in the previous cycle and has only moved to an
  // older id, and every pending entry is at or younger than both barriers.
  typedef logic [IndexBits:0] id_t;

  hlv_replay_rob_t [NumThreads-1:0] barrier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_q <= '0;
    end else begin
      barrier_q <= barrier_i;
    end
  end

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      id_t barrier_id;
      id_t moved;
      barrier_id = barrier_i[thread].rob_id[IndexBits:0];
      moved = barrier_q[thread].rob_id[IndexBits:0] - barrier_id;
      assume ((barrier_i[thread].rob_id >> (IndexBits + 1)) == '0);
      if (!rst_ni) begin
        assume (pending_i[thread] == '0 && !barrier_i[thread].valid);
      end
      if (pending_i[thread] != '0) begin
        assume (barrier_i[thread].valid && barrier_q[thread].valid && moved < id_t'(Entries));
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          if (pending_i[thread][entry]) begin
            assume (id_t'(index_t'(index_t'(entry) - barrier_id[IndexBits-1:0])) >= moved);
          end
        end
      end
    end
  end

  // Mark the entries shown in this cycle
  entry_vec_t [NumThreads-1:0] shown;

  always_comb begin
    shown = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (request[slot].valid) begin
        shown[request[slot].thread][request[slot].rob_id[IndexBits-1:0]] = 1'b1;
      end
    end
  end

  // Find the oldest pending entry of each thread, counting from the barrier
  logic [NumThreads-1:0] oldest_valid;
  index_t [NumThreads-1:0] oldest_index;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      index_t start;
      start = barrier_i[thread].valid ? barrier_i[thread].rob_id[IndexBits-1:0] : '0;
      oldest_valid[thread] = 1'b0;
      oldest_index[thread] = '0;
      for (int step = Entries - 1; step >= 0; step--) begin
        if (pending_i[thread][index_t'(start + index_t'(step))]) begin
          oldest_valid[thread] = 1'b1;
          oldest_index[thread] = index_t'(start + index_t'(step));
        end
      end
    end
  end

  // Count the cycles in which the same entry stays the oldest and is not shown
  logic [NumThreads-1:0] oldest_valid_q;
  index_t [NumThreads-1:0] oldest_index_q;
  logic [NumThreads-1:0][1:0] unshown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q <= '0;
      oldest_index_q <= '0;
      unshown_q <= '0;
    end else begin
      oldest_valid_q <= oldest_valid;
      oldest_index_q <= oldest_index;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        if (!oldest_valid[thread] || shown[thread][oldest_index[thread]]) begin
          unshown_q[thread] <= '0;
        end else if (oldest_valid_q[thread] && oldest_index[thread] == oldest_index_q[thread]) begin
          unshown_q[thread] <= (unshown_q[thread] == 2'd3) ? 2'd3 : unshown_q[thread] + 1'b1;
        end else begin
          unshown_q[thread] <= 2'd1;
        end
      end
    end
  end

  // The oldest pending entry is shown in at least one of every two cycles
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    a_oldest_shown :
    assert property (@(posedge clk_i) !rst_ni || unshown_q[thread] <= 2'd1);

    c_oldest_waits :
    cover property (@(posedge clk_i) rst_ni && unshown_q[thread] == 2'd1 &&
        oldest_valid[thread] && shown[thread][oldest_index[thread]] &&
        pending_i[1 - thread] != '0);
  end


  // Accept a request once it has been shown in at least one of every two cycles for
  // AcceptWait cycles, and clear the accepted entry's pending bit
  localparam int unsigned RunBits = $clog2(AcceptWait + 1);
  localparam int unsigned WaitBits = $clog2(PresentBound + 2);

  entry_vec_t [NumThreads-1:0] shown_q;
  entry_vec_t [NumThreads-1:0] accepted;
  entry_vec_t [NumThreads-1:0] accepted_q;
  logic [NumThreads-1:0][Entries-1:0][RunBits-1:0] run_q;

  always_comb begin
    accepted = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (accept[slot].valid) begin
        accepted[accept[slot].thread][accept[slot].rob_id[IndexBits-1:0]] = 1'b1;
      end
      if (request[slot].valid &&
          run_q[request[slot].thread][request[slot].rob_id[IndexBits-1:0]] == RunBits'(AcceptWait))
      begin
        assume (ready_i[slot]);
      end
    end
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      assume ((pending_i[thread] & accepted_q[thread]) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= '0;
      accepted_q <= '0;
      run_q <= '0;
    end else begin
      shown_q <= shown;
      accepted_q <= accepted;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          if (!shown[thread][entry] && !shown_q[thread][entry]) begin
            run_q[thread][entry] <= '0;
          end else if (run_q[thread][entry] != RunBits'(AcceptWait)) begin
            run_q[thread][entry] <= run_q[thread][entry] + 1'b1;
          end
        end
      end
    end
  end

  // Count the cycles in which one chosen entry is pending and not shown, since an older
  // entry last became pending
  logic watch_thread_q;
  index_t watch_index_q;
  entry_vec_t [NumThreads-1:0] pending_q;
  logic [WaitBits-1:0] wait_q;
  logic older_arrived;

  always_ff @(posedge clk_i) begin
    watch_thread_q <= watch_thread_q;
    watch_index_q  <= watch_index_q;
  end

  always_comb begin
    index_t start;
    start = barrier_i[watch_thread_q].rob_id[IndexBits-1:0];
    older_arrived = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (pending_i[watch_thread_q][entry] && !pending_q[watch_thread_q][entry] &&
          index_t'(index_t'(entry) - start) < index_t'(watch_index_q - start)) begin
        older_arrived = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      wait_q <= '0;
    end else begin
      pending_q <= pending_i;
      if (!pending_i[watch_thread_q][watch_index_q] || shown[watch_thread_q][watch_index_q] ||
          older_arrived) begin
        wait_q <= '0;
      end else if (wait_q <= WaitBits'(PresentBound)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  a_present_bound :
  assert property (@(posedge clk_i) !rst_ni || wait_q <= WaitBits'(PresentBound));

  c_present_late :
  cover property (@(posedge clk_i) rst_ni && wait_q >= WaitBits'(3) &&
      shown[watch_thread_q][watch_index_q]);

  // Model the range registers: the first two parts, in age order from the barrier of the
  // previous cycle, that hold an entry pending and not shown in that cycle. The helpers
  // below keep k-induction of the bound to states that the select can reach.
  localparam int unsigned GroupBits = Cfg.GroupBits;
  localparam int unsigned GroupSize = 1 << GroupBits;
  localparam int unsigned GroupIndexBits = IndexBits - GroupBits;
  localparam int unsigned NumGroups = 1 << GroupIndexBits;
  localparam int unsigned NumRanges = 2;

  // Encode range kinds as hlv_replay_select does
  localparam logic [1:0] RangeFull = 2'd1;
  localparam logic [1:0] RangeUpper = 2'd2;
  localparam logic [1:0] RangeLower = 2'd3;

  typedef logic [GroupIndexBits-1:0] group_index_t;
  typedef logic [GroupSize-1:0] group_mask_t;
  typedef logic [NumGroups-1:0] group_flags_t;

  group_flags_t [NumThreads-1:0][NumRanges-1:0] model_select;
  logic [NumThreads-1:0][NumRanges-1:0][1:0] model_kind;
  logic [NumThreads-1:0][NumRanges-1:0] model_wrap;
  logic [NumThreads-1:0][GroupBits-1:0] model_split;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      index_t start;
      group_index_t start_group;
      logic start_wrap;
      entry_vec_t waiting;
      int unsigned found;
      start = barrier_q[thread].valid ? barrier_q[thread].rob_id[IndexBits-1:0] : '0;
      start_group = start[IndexBits-1:GroupBits];
      start_wrap = barrier_q[thread].valid && barrier_q[thread].rob_id[IndexBits];
      waiting = pending_q[thread] & ~shown_q[thread];
      model_split[thread] = start[GroupBits-1:0];
      model_select[thread] = '0;
      model_kind[thread] = '0;
      model_wrap[thread] = '0;
      found = 0;

      // Walk the upper part of the barrier's group, the other groups, then its lower part
      for (int unsigned part = 0; part <= NumGroups; part++) begin
        group_index_t group;
        group_mask_t mask;
        logic [1:0] kind;
        group = group_index_t'(start_group + group_index_t'(part % NumGroups));
        if (part == 0) begin
          mask = group_mask_t'('1) << start[GroupBits-1:0];
          kind = RangeUpper;
        end else if (part == NumGroups) begin
          mask = ~(group_mask_t'('1) << start[GroupBits-1:0]);
          kind = RangeLower;
        end else begin
          mask = '1;
          kind = RangeFull;
        end
        if (found < NumRanges && (waiting[int'(group)*GroupSize+:GroupSize] & mask) != '0) begin
          model_select[thread][found] = group_flags_t'(1) << group;
          model_kind[thread][found] = kind;
          model_wrap[thread][found] = start_wrap ^ (part != 0 && group <= start_group);
          found++;
        end
      end
    end
  end

  // Keep the select's registers, the acceptance counts and the wait count consistent
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_help
    for (genvar range = 0; range < NumRanges; range++) begin : g_range
      a_help_range :
      assert property (@(posedge clk_i) !rst_ni ||
          (u_select.range_q[thread][range].select == model_select[thread][range] &&
           u_select.range_q[thread][range].kind == model_kind[thread][range] &&
           u_select.range_q[thread][range].wrap == model_wrap[thread][range]));
    end

    a_help_split :
    assert property (@(posedge clk_i) !rst_ni || u_select.split_q[thread] == model_split[thread]);

    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      a_help_run :
      assert property (@(posedge clk_i) !rst_ni ||
          (run_q[thread][entry] <= RunBits'(AcceptWait) &&
           (!shown_q[thread][entry] || run_q[thread][entry] != '0) &&
           (!accepted_q[thread][entry] || shown_q[thread][entry]) &&
           (!shown_q[thread][entry] || pending_q[thread][entry])));
    end
  end

  a_help_wait :
  assert property (@(posedge clk_i) !rst_ni || wait_q == '0 ||
      (pending_q[watch_thread_q][watch_index_q] && !shown_q[watch_thread_q][watch_index_q]));

  // Show only pending entries, each once
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    a_shown_pending :
    assert property (@(posedge clk_i) !rst_ni || !request[slot].valid ||
        pending_i[request[slot].thread][request[slot].rob_id[IndexBits-1:0]]);
  end

endmodule
