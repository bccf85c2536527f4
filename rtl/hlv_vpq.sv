// Value prediction queue

module hlv_vpq
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    parameter type commit_req_t = hlv_commit_req_t,
    parameter type flush_req_t = hlv_flush_req_t
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  hlv_vpq_alloc_t    [NumLookupPorts-1:0]                 alloc_i,
    output logic              [NumLookupPorts-1:0]                 grant_o,
    output logic              [NumLookupPorts-1:0][VpqIdxBits-1:0] idx_o,
    input  hlv_vpq_result_t   [NumLookupPorts-1:0]                 result_i,
    input  flush_req_t        [    NumThreads-1:0]                 flush_req_i,
    input  logic              [    NumWbPorts-1:0][VpqIdxBits-1:0] view_idx_i,
    output hlv_vpq_view_t     [    NumWbPorts-1:0]                 view_o,
    input  hlv_vpq_wb_t       [    NumWbPorts-1:0]                 wb_i,
    input  commit_req_t       [NumCommitPorts-1:0]                 commit_req_i,
    output hlv_train_push_t   [NumCommitPorts-1:0]                 train_push_o,
    output hlv_commit_event_t [NumCommitPorts-1:0]                 commit_event_o
);

  localparam int unsigned ThreadEntries = Cfg.VpqPerThread;
  localparam int unsigned NumEntries = hlv_vpq_entries(Cfg);
  localparam int unsigned EntryBits = $clog2(NumEntries);
  localparam int unsigned PickBits = $clog2(ThreadEntries);
  localparam int unsigned RankBits = $clog2(NumLookupPorts);

  typedef logic [ThreadEntries-1:0] thread_vec_t;
  typedef logic [PickBits-1:0] pick_t;
  typedef logic [RankBits-1:0] rank_t;

  // Fields written at admission
  typedef struct packed {
    logic thread;
    logic [RobIdBits-1:0] rob_id;
    logic [DomainBits-1:0] domain;
    logic [MaxSetBits-1:0] set;
    logic [TagBits-1:0] tag;
  } vpq_request_t;

  // Fields written at writeback
  typedef struct packed {
    logic correct;
    logic [ValueBits-1:0] value;
  } vpq_outcome_t;

  // Check the size against the index width
  if (NumEntries > (1 << VpqIdxBits) || ThreadEntries < 2) begin : g_size_check
    $error("VpqPerThread does not fit the VPQ index");
  end

  // Index helpers
  function automatic logic idx_in_range(logic [VpqIdxBits-1:0] idx);
    return 32'(idx) < NumEntries;
  endfunction

  // The upper bits of an index are checked by idx_in_range in smaller configurations
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EntryBits-1:0] idx_entry(logic [VpqIdxBits-1:0] idx);
    return idx[EntryBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic entry_thread(int unsigned entry);
    return entry >= ThreadEntries;
  endfunction

  function automatic thread_vec_t lowest_onehot(thread_vec_t vec);
    thread_vec_t onehot;
    logic found;
    onehot = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < ThreadEntries; i++) begin
      onehot[i] = vec[i] && !found;
      found |= vec[i];
    end
    return onehot;
  endfunction

  function automatic thread_vec_t highest_onehot(thread_vec_t vec);
    thread_vec_t onehot;
    logic found;
    onehot = '0;
    found  = 1'b0;
    for (int i = int'(ThreadEntries) - 1; i >= 0; i--) begin
      onehot[i] = vec[i] && !found;
      found |= vec[i];
    end
    return onehot;
  endfunction

  function automatic pick_t encode(thread_vec_t onehot);
    pick_t pick;
    pick = '0;
    for (int unsigned i = 0; i < ThreadEntries; i++) begin
      pick |= onehot[i] ? pick_t'(i) : '0;
    end
    return pick;
  endfunction

  // Entry state
  logic [NumEntries-1:0] valid_q;
  logic [NumEntries-1:0] resolved_q;
  logic [NumEntries-1:0] written_q;
  vpq_request_t [NumEntries-1:0] request_q;
  hlv_lookup_result_t [NumEntries-1:0] result_q;
  vpq_outcome_t [NumEntries-1:0] outcome_q;

  // Squash compare of every entry against its own thread's flush
  logic [NumEntries-1:0] flush_free;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      flush_free[entry] = valid_q[entry] && flush_req_i[entry_thread(entry)].valid &&
          hlv_rob_squashed(request_q[entry].rob_id, flush_req_i[entry_thread(entry)].rob_id);
    end
  end

  // Pick three free entries per thread: lowest, highest, second lowest
  logic  [NumThreads-1:0][NumLookupPorts-1:0] available;
  pick_t [NumThreads-1:0][NumLookupPorts-1:0] pick;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      thread_vec_t free;
      thread_vec_t lowest;
      thread_vec_t highest;
      thread_vec_t second;
      free = ~valid_q[thread*ThreadEntries+:ThreadEntries];
      lowest = lowest_onehot(free);
      highest = highest_onehot(free);
      second = lowest_onehot(free & ~lowest);
      available[thread][0] = |free;
      available[thread][1] = |(free & ~lowest);
      available[thread][2] = |(free & ~lowest & ~highest);
      pick[thread][0] = encode(lowest);
      pick[thread][1] = encode(highest);
      pick[thread][2] = encode(second);
    end
  end

  // Grant in port order within each thread
  logic [NumLookupPorts-1:0] alloc_write;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      rank_t rank;
      logic  thread;
      rank   = '0;
      thread = alloc_i[port].thread;
      for (int unsigned lower = 0; lower < port; lower++) begin
        rank += rank_t'(alloc_i[lower].valid && alloc_i[lower].thread == thread);
      end
      grant_o[port] = alloc_i[port].valid && available[thread][rank];
      idx_o[port]   = '0;
      if (grant_o[port]) begin
        idx_o[port] = VpqIdxBits'(pick[thread][rank]) +
            (thread ? VpqIdxBits'(ThreadEntries) : VpqIdxBits'(0));
      end
      // Drop an admission that a same-cycle flush squashes, so that a lookup killed late in
      // C0 cannot leave an entry that nothing ever frees.
      alloc_write[port] = grant_o[port] && !(flush_req_i[thread].valid && hlv_rob_squashed(
                                             alloc_i[port].rob_id, flush_req_i[thread].rob_id));
    end
  end

  // Decode admissions, results and writebacks per entry
  logic [NumEntries-1:0] alloc_set;
  logic [NumEntries-1:0] result_set;
  logic [NumEntries-1:0] wb_set;
  vpq_request_t [NumEntries-1:0] alloc_data;
  hlv_lookup_result_t [NumEntries-1:0] result_data;
  vpq_outcome_t [NumEntries-1:0] outcome_data;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      alloc_set[entry]    = 1'b0;
      result_set[entry]   = 1'b0;
      wb_set[entry]       = 1'b0;
      alloc_data[entry]   = '0;
      result_data[entry]  = '0;
      outcome_data[entry] = '0;

      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (alloc_write[port] && 32'(idx_o[port]) == entry) begin
          alloc_set[entry] = 1'b1;
          alloc_data[entry] = '{
              thread: alloc_i[port].thread,
              rob_id: alloc_i[port].rob_id,
              domain: alloc_i[port].domain,
              set: alloc_i[port].set,
              tag: alloc_i[port].tag
          };
        end
      end

      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (result_i[port].valid && 32'(result_i[port].idx) == entry && valid_q[entry]) begin
          result_set[entry]  = 1'b1;
          result_data[entry] = result_i[port].result;
        end
      end

      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        if (wb_i[port].valid && 32'(wb_i[port].idx) == entry && valid_q[entry]) begin
          wb_set[entry] = 1'b1;
          outcome_data[entry] = '{correct: wb_i[port].correct, value: wb_i[port].value};
        end
      end
    end
  end

  // Present entries to the writeback checks
  always_comb begin
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      logic [EntryBits-1:0] entry;
      entry = idx_entry(view_idx_i[port]);
      view_o[port] = '{
          valid: idx_in_range(view_idx_i[port]) && valid_q[entry] && resolved_q[entry],
          thread: request_q[entry].thread,
          rob_id: request_q[entry].rob_id,
          predicted: result_q[entry].predicted,
          value: result_q[entry].value
      };
    end
  end

  // Check commits in port order
  logic [NumCommitPorts-1:0] commit_taken;
  logic [NumEntries-1:0] commit_free;
  logic [NumCommitPorts-1:0][NumEntries-1:0] commit_free_port;

  always_comb begin
    logic [NumCommitPorts-1:0] passed;
    passed = '0;
    commit_free = '0;
    for (int unsigned port = 0; port < NumCommitPorts; port++) begin
      logic [EntryBits-1:0] entry;
      logic thread;
      logic squashed;
      logic match;
      logic trains;
      logic predicted;
      entry = idx_entry(commit_req_i[port].vpq_idx);
      thread = commit_req_i[port].thread;
      squashed = flush_req_i[thread].valid &&
          hlv_rob_squashed(commit_req_i[port].rob_id, flush_req_i[thread].rob_id);
      commit_taken[port] = commit_req_i[port].valid && !squashed;
      match = idx_in_range(commit_req_i[port].vpq_idx) && valid_q[entry] && resolved_q[entry] &&
          request_q[entry].thread == thread && request_q[entry].rob_id == commit_req_i[port].rob_id;

      // Fail a second commit of an entry that a lower port frees
      for (int unsigned lower = 0; lower < port; lower++) begin
        if (passed[lower] && commit_req_i[lower].vpq_idx == commit_req_i[port].vpq_idx) begin
          match = 1'b0;
        end
      end

      passed[port] = commit_taken[port] && match;
      trains = passed[port] && written_q[entry];
      predicted = result_q[entry].predicted;

      commit_free_port[port] = '0;
      commit_free_port[port][entry] = passed[port];
      commit_free |= commit_free_port[port];

      train_push_o[port] = '{
          valid: trains,
          thread: thread,
          entry: '{
              domain: request_q[entry].domain,
              set: request_q[entry].set,
              tag: request_q[entry].tag,
              hit: result_q[entry].hit,
              way: result_q[entry].way,
              gen: result_q[entry].gen,
              value: outcome_q[entry].value
          }
      };

      commit_event_o[port] = '{
          valid: commit_taken[port],
          thread: thread,
          trained: trains,
          correct: trains && predicted && outcome_q[entry].correct,
          incorrect: trains && predicted && !outcome_q[entry].correct,
          protocol_error: commit_taken[port] && !trains
      };
    end
  end

  // Update entry status
  logic [NumEntries-1:0] valid_d;
  logic [NumEntries-1:0] resolved_d;
  logic [NumEntries-1:0] written_d;

  always_comb begin
    valid_d    = (valid_q & ~flush_free & ~commit_free) | alloc_set;
    resolved_d = (resolved_q | result_set) & ~alloc_set;
    written_d  = (written_q | wb_set) & ~alloc_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      resolved_q <= '0;
      written_q  <= '0;
    end else begin
      valid_q    <= valid_d;
      resolved_q <= resolved_d;
      written_q  <= written_d;
    end
  end

  // Write entry fields
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (alloc_set[entry]) begin
        request_q[entry] <= alloc_data[entry];
      end
      if (result_set[entry]) begin
        result_q[entry] <= result_data[entry];
      end
      if (wb_set[entry]) begin
        outcome_q[entry] <= outcome_data[entry];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry_assert
    localparam logic Thread = entry_thread(entry);

    AllocOnlyFree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_set[entry] && valid_q[entry]));

    FreeOnlyHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !((flush_free[entry] || commit_free[entry]) && !valid_q[entry]));

    logic [NumCommitPorts-1:0] commit_free_column;
    for (genvar port = 0; port < NumCommitPorts; port++) begin : g_column
      assign commit_free_column[port] = commit_free_port[port][entry];
    end

    FreeOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(flush_free[entry] && commit_free[entry]) && $onehot0(
        commit_free_column
    ));

    EntryThreadInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(valid_q[entry] && request_q[entry].thread != Thread));

    // An entry that neither a commit nor its own thread's flush frees keeps its request
    logic kept;
    logic kept_q;
    vpq_request_t request_past_q;
    assign kept = valid_q[entry] && !commit_free[entry] &&
        !(flush_req_i[Thread].valid &&
          hlv_rob_squashed(
        request_q[entry].rob_id, flush_req_i[Thread].rob_id
    ));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kept_q <= 1'b0;
      end else begin
        kept_q <= kept;
      end
    end

    always_ff @(posedge clk_i) begin
      request_past_q <= request_q[entry];
    end

    FlushOwnThreadOnly :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !kept_q || (valid_q[entry] && request_q[entry] == request_past_q));
  end

  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_grant_assert
    GrantInThreadRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_o[port] ||
        (32'(idx_o[port]) >= (alloc_i[port].thread ? ThreadEntries : 0) &&
         32'(idx_o[port]) < (alloc_i[port].thread ? NumEntries : ThreadEntries)));

    for (genvar other = port + 1; other < NumLookupPorts; other++) begin : g_pair
      GrantDistinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(grant_o[port] && grant_o[other] && idx_o[port] == idx_o[other]));
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    logic [NumEntries-1:0] held;
    always_comb begin
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        held[entry] = valid_q[entry] && request_q[entry].thread == 1'(thread);
      end
    end

    ThreadCountLimit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(held) <= ThreadEntries);
  end
`endif

endmodule
