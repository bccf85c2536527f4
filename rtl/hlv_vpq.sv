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
  localparam int unsigned PickBits = $clog2(ThreadEntries);
  localparam int unsigned RankBits = $clog2(NumLookupPorts);

  typedef logic [ThreadEntries-1:0] thread_vec_t;
  typedef logic [NumEntries-1:0] entry_vec_t;
  typedef logic [PickBits-1:0] pick_t;
  typedef logic [RankBits-1:0] rank_t;

  // Fields written at admission. The thread is not stored, because the index range gives it.
  typedef struct packed {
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

  // Entry fields read by a commit
  typedef struct packed {
    logic live;
    logic written;
    vpq_request_t request;
    logic hit;
    logic [1:0] way;
    logic [GenBits-1:0] gen;
    logic predicted;
    vpq_outcome_t outcome;
  } vpq_commit_view_t;

  // Field widths
  localparam int unsigned RequestBits = $bits(vpq_request_t);
  localparam int unsigned ResultBits = $bits(hlv_lookup_result_t);
  localparam int unsigned OutcomeBits = $bits(vpq_outcome_t);
  localparam int unsigned CommitViewBits = $bits(vpq_commit_view_t);

  // Check the size against the index width
  if (NumEntries > (1 << VpqIdxBits) || ThreadEntries < 2) begin : g_size_check
    $error("VpqPerThread does not fit the VPQ index");
  end

  // Index helpers
  function automatic logic entry_thread(int unsigned entry);
    return entry >= ThreadEntries;
  endfunction

  function automatic entry_vec_t entry_onehot(logic [VpqIdxBits-1:0] idx);
    entry_vec_t onehot;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      onehot[entry] = 32'(idx) == entry;
    end
    return onehot;
  endfunction

  function automatic entry_vec_t thread_mask(logic thread);
    entry_vec_t mask;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      mask[entry] = entry_thread(entry) == thread;
    end
    return mask;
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
  logic [NumThreads-1:0][NumLookupPorts-1:0] available;
  thread_vec_t [NumThreads-1:0][NumLookupPorts-1:0] pick_onehot;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      thread_vec_t free;
      free = ~valid_q[thread*ThreadEntries+:ThreadEntries];
      pick_onehot[thread][0] = lowest_onehot(free);
      pick_onehot[thread][1] = highest_onehot(free);
      pick_onehot[thread][2] = lowest_onehot(free & ~pick_onehot[thread][0]);
      available[thread][0] = |free;
      available[thread][1] = |(free & ~pick_onehot[thread][0]);
      available[thread][2] = |(free & ~pick_onehot[thread][0] & ~pick_onehot[thread][1]);
    end
  end

  // Grant in port order within each thread
  logic [NumLookupPorts-1:0] alloc_write;
  entry_vec_t [NumLookupPorts-1:0] alloc_onehot;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      rank_t rank;
      logic thread;
      thread_vec_t pick;
      rank   = '0;
      thread = alloc_i[port].thread;
      for (int unsigned lower = 0; lower < port; lower++) begin
        rank += rank_t'(alloc_i[lower].valid && alloc_i[lower].thread == thread);
      end
      pick = pick_onehot[thread][rank];
      grant_o[port] = alloc_i[port].valid && available[thread][rank];
      idx_o[port] = '0;
      if (grant_o[port]) begin
        idx_o[port] = VpqIdxBits'(encode(pick)) +
            (thread ? VpqIdxBits'(ThreadEntries) : VpqIdxBits'(0));
      end
      // Drop an admission that a same-cycle flush squashes, so that a lookup killed late in
      // C0 cannot leave an entry that nothing ever frees.
      alloc_write[port] = grant_o[port] && !(flush_req_i[thread].valid && hlv_rob_squashed(
                                             alloc_i[port].rob_id, flush_req_i[thread].rob_id));
      alloc_onehot[port] = {NumThreads{pick}} & thread_mask(thread) &
          {NumEntries{alloc_write[port]}};
    end
  end

  // Let the higher port win when two results or writebacks name one entry
  logic [NumLookupPorts-1:0] result_take;
  logic [NumWbPorts-1:0] wb_take;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      result_take[port] = result_i[port].valid;
      for (int unsigned higher = port + 1; higher < NumLookupPorts; higher++) begin
        if (result_i[higher].valid && result_i[higher].idx == result_i[port].idx) begin
          result_take[port] = 1'b0;
        end
      end
    end
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      wb_take[port] = wb_i[port].valid;
      for (int unsigned higher = port + 1; higher < NumWbPorts; higher++) begin
        if (wb_i[higher].valid && wb_i[higher].idx == wb_i[port].idx) begin
          wb_take[port] = 1'b0;
        end
      end
    end
  end

  // Decode admissions, results and writebacks per entry
  entry_vec_t [NumLookupPorts-1:0] result_onehot;
  entry_vec_t [NumWbPorts-1:0] wb_onehot;
  logic [NumEntries-1:0] alloc_set;
  logic [NumEntries-1:0] result_set;
  logic [NumEntries-1:0] wb_set;
  vpq_request_t [NumEntries-1:0] alloc_data;
  hlv_lookup_result_t [NumEntries-1:0] result_data;
  vpq_outcome_t [NumEntries-1:0] outcome_data;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      result_onehot[port] = entry_onehot(result_i[port].idx) & valid_q &
          {NumEntries{result_take[port]}};
    end
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      wb_onehot[port] = entry_onehot(wb_i[port].idx) & valid_q & {NumEntries{wb_take[port]}};
    end

    alloc_set  = '0;
    result_set = '0;
    wb_set     = '0;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      alloc_data[entry]   = '0;
      result_data[entry]  = '0;
      outcome_data[entry] = '0;
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        vpq_request_t request;
        request = '{
            rob_id: alloc_i[port].rob_id,
            domain: alloc_i[port].domain,
            set: alloc_i[port].set,
            tag: alloc_i[port].tag
        };
        alloc_set[entry] |= alloc_onehot[port][entry];
        alloc_data[entry] |= {RequestBits{alloc_onehot[port][entry]}} & request;
      end
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        result_set[entry] |= result_onehot[port][entry];
        result_data[entry] |= {ResultBits{result_onehot[port][entry]}} & result_i[port].result;
      end
      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        vpq_outcome_t outcome;
        outcome = '{correct: wb_i[port].correct, value: wb_i[port].value};
        wb_set[entry] |= wb_onehot[port][entry];
        outcome_data[entry] |= {OutcomeBits{wb_onehot[port][entry]}} & outcome;
      end
    end
  end

  // Present entries to the writeback checks. Every entry read is an AND-OR over a one-hot
  // select, because ASAP7 has no mux cell and indexed selects map to much larger trees.
  always_comb begin
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      entry_vec_t select;
      select = entry_onehot(view_idx_i[port]);
      view_o[port] = '{
          valid: |(select & valid_q & resolved_q),
          thread: 32'(view_idx_i[port]) >= ThreadEntries,
          default: '0
      };
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        view_o[port].rob_id |= {RobIdBits{select[entry]}} & request_q[entry].rob_id;
        view_o[port].predicted |= select[entry] && result_q[entry].predicted;
        view_o[port].value |= {ValueBits{select[entry]}} & result_q[entry].value;
      end
    end
  end

  // Read the committing entries, each from its own thread's range
  vpq_commit_view_t [NumCommitPorts-1:0] commit_view;

  always_comb begin
    for (int unsigned port = 0; port < NumCommitPorts; port++) begin
      entry_vec_t select;
      select = entry_onehot(commit_req_i[port].vpq_idx) & thread_mask(commit_req_i[port].thread);
      commit_view[port] = '0;
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        vpq_commit_view_t fields;
        fields = '{
            live: valid_q[entry] && resolved_q[entry],
            written: written_q[entry],
            request: request_q[entry],
            hit: result_q[entry].hit,
            way: result_q[entry].way,
            gen: result_q[entry].gen,
            predicted: result_q[entry].predicted,
            outcome: outcome_q[entry]
        };
        commit_view[port] |= {CommitViewBits{select[entry]}} & fields;
      end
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
      vpq_commit_view_t fields;
      logic thread;
      logic squashed;
      logic match;
      logic trains;
      fields = commit_view[port];
      thread = commit_req_i[port].thread;
      squashed = flush_req_i[thread].valid &&
          hlv_rob_squashed(commit_req_i[port].rob_id, flush_req_i[thread].rob_id);
      commit_taken[port] = commit_req_i[port].valid && !squashed;
      match = fields.live && fields.request.rob_id == commit_req_i[port].rob_id;

      // Fail a second commit of an entry that a lower port frees
      for (int unsigned lower = 0; lower < port; lower++) begin
        if (passed[lower] && commit_req_i[lower].vpq_idx == commit_req_i[port].vpq_idx) begin
          match = 1'b0;
        end
      end

      passed[port] = commit_taken[port] && match;
      trains = passed[port] && fields.written;

      commit_free_port[port] = entry_onehot(commit_req_i[port].vpq_idx) & thread_mask(thread) &
          {NumEntries{passed[port]}};
      commit_free |= commit_free_port[port];

      train_push_o[port] = '{
          valid: trains,
          thread: thread,
          entry: '{
              domain: fields.request.domain,
              set: fields.request.set,
              tag: fields.request.tag,
              hit: fields.hit,
              way: fields.way,
              gen: fields.gen,
              value: fields.outcome.value
          }
      };

      commit_event_o[port] = '{
          valid: commit_taken[port],
          thread: thread,
          trained: trains,
          correct: trains && fields.predicted && fields.outcome.correct,
          incorrect: trains && fields.predicted && !fields.outcome.correct,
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

  // Hold each field or take the one write that names its entry. The hold term is part of
  // the AND-OR, because ASAP7 has no enable flop and would add a mux in front of each one.
  vpq_request_t [NumEntries-1:0] request_d;
  hlv_lookup_result_t [NumEntries-1:0] result_d;
  vpq_outcome_t [NumEntries-1:0] outcome_d;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      request_d[entry] = ({RequestBits{!alloc_set[entry]}} & request_q[entry]) | alloc_data[entry];
      result_d[entry]  = ({ResultBits{!result_set[entry]}} & result_q[entry]) | result_data[entry];
      outcome_d[entry] = ({OutcomeBits{!wb_set[entry]}} & outcome_q[entry]) | outcome_data[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    request_q <= request_d;
    result_q  <= result_d;
    outcome_q <= outcome_d;
  end

  // Assertions
`ifndef SYNTHESIS
  // Keep the admitting thread of every entry for the checks below
  logic [NumEntries-1:0] owner_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (alloc_onehot[port][entry]) begin
          owner_q[entry] <= alloc_i[port].thread;
        end
      end
    end
  end

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry_assert
    localparam logic Thread = entry_thread(entry);

    a_alloc_only_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_set[entry] && valid_q[entry]));

    a_free_only_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !((flush_free[entry] || commit_free[entry]) && !valid_q[entry]));

    logic [NumCommitPorts-1:0] commit_free_column;
    for (genvar port = 0; port < NumCommitPorts; port++) begin : g_column
      assign commit_free_column[port] = commit_free_port[port][entry];
    end

    a_free_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(flush_free[entry] && commit_free[entry]) && $onehot0(
        commit_free_column
    ));

    a_entry_thread_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(valid_q[entry] && owner_q[entry] != Thread));

    // An entry that neither a commit nor its own thread's flush frees keeps its request
    logic kept;
    logic kept_q;
    logic owner_past_q;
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
      owner_past_q   <= owner_q[entry];
    end

    a_flush_own_thread_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !kept_q || (valid_q[entry] && request_q[entry] == request_past_q &&
                    owner_q[entry] == owner_past_q));
  end

  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_grant_assert
    a_grant_in_thread_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_o[port] ||
        (32'(idx_o[port]) >= (alloc_i[port].thread ? ThreadEntries : 0) &&
         32'(idx_o[port]) < (alloc_i[port].thread ? NumEntries : ThreadEntries)));

    a_alloc_matches_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_onehot[port] == (alloc_write[port] ? entry_onehot(
        idx_o[port]
    ) : '0));

    for (genvar other = port + 1; other < NumLookupPorts; other++) begin : g_pair
      a_grant_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(grant_o[port] && grant_o[other] && idx_o[port] == idx_o[other]));
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    logic [NumEntries-1:0] held;
    always_comb begin
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        held[entry] = valid_q[entry] && owner_q[entry] == 1'(thread);
      end
    end

    a_thread_count_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(held) <= ThreadEntries);
  end
`endif

endmodule
