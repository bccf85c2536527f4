// Replay engine proofs

module hlv_formal_replay_top
  import hlv_replay_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_i,
    input hlv_replay_issue_t    [   NumIssue-1:0] issue_i,
    input hlv_replay_verdict_t  [ NumVerdict-1:0] verdict_i,
    input logic                 [   NumSlots-1:0] request_ready_i,
    input hlv_replay_rob_t      [ NumThreads-1:0] flush_i,
    input logic                 [ NumThreads-1:0] commit_i,
    input logic                 [(1<<HlvReplayCfgFormal.PregBits)-1:0] release_i,
    input logic                                  psel_i,
    input logic                                  penable_i,
    input logic                                  pwrite_i,
    input logic                 [ApbAddrBits-1:0] paddr_i,
    input logic                 [ApbDataBits-1:0] pwdata_i,
    input logic                 [ApbDataBits/8-1:0] pstrb_i,
    input logic                 [            2:0] pprot_i
);

  localparam hlv_replay_cfg_t Cfg = HlvReplayCfgFormal;
  localparam int unsigned IndexBits = Cfg.RobIndexBits;
  localparam int unsigned Entries = hlv_replay_entries(Cfg);
  localparam int unsigned Registers = hlv_replay_registers(Cfg);
  localparam int unsigned RegisterBits = Cfg.PregBits;
  localparam int unsigned Tokens = Cfg.Tokens;
  localparam int unsigned TokenBits = hlv_replay_token_bits(Cfg);

  typedef logic [IndexBits:0] id_t;
  typedef logic [IndexBits-1:0] index_t;
  typedef logic [RegisterBits-1:0] reg_t;
  typedef logic [Entries-1:0] entry_vec_t;

  // Register states of the core's renaming
  typedef enum logic [1:0] {
    RegFree,
    RegInFlight,
    RegCommitted,
    RegShared
  } reg_state_t;

  // Engine
  logic ready;
  logic [NumThreads-1:0][CreditBits-1:0] credit;
  hlv_replay_request_t [NumSlots-1:0] request;
  hlv_replay_rob_t [NumThreads-1:0] barrier;
  hlv_replay_rob_t [NumThreads-1:0] refetch;
  logic pready;
  logic [ApbDataBits-1:0] prdata;
  logic pslverr;

  hlv_replay_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (ready),
      .dispatch_i     (dispatch_i),
      .credit_o       (credit),
      .issue_i        (issue_i),
      .verdict_i      (verdict_i),
      .request_o      (request),
      .request_ready_i(request_ready_i),
      .barrier_o      (barrier),
      .refetch_o      (refetch),
      .flush_i        (flush_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr)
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

  // Id helpers
  function automatic id_t id_of(rob_id_t rob_id);
    return rob_id[IndexBits:0];
  endfunction

  function automatic index_t index_of(rob_id_t rob_id);
    return rob_id[IndexBits-1:0];
  endfunction

  function automatic logic upper_zero(rob_id_t rob_id);
    return rob_id[RobIdBits-1:IndexBits+1] == '0;
  endfunction

  function automatic logic squashed_by(hlv_replay_rob_t flush, id_t id);
    return flush.valid && hlv_replay_squashed(rob_id_t'(id), flush.rob_id, IndexBits);
  endfunction

  // Core's ROB of each thread, from its oldest uncommitted id to its next id
  id_t [NumThreads-1:0] head_q;
  id_t [NumThreads-1:0] tail_q;
  id_t [NumThreads-1:0] count;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      count[thread] = tail_q[thread] - head_q[thread];
    end
  end

  function automatic id_t offset_of(logic thread, id_t id);
    return id - head_q[thread];
  endfunction

  function automatic logic in_flight(logic thread, id_t id);
    return offset_of(thread, id) < count[thread];
  endfunction

  // Id of the instruction that an entry index holds while it is in flight
  function automatic id_t entry_id(logic thread, index_t index);
    return head_q[thread] + id_t'(index_t'(index - head_q[thread][IndexBits-1:0]));
  endfunction

  function automatic logic entry_in_flight(logic thread, index_t index);
    return in_flight(thread, entry_id(thread, index));
  endfunction

  // Core's state of every entry and register
  entry_vec_t [NumThreads-1:0] predicted_q;
  entry_vec_t [NumThreads-1:0] executed_q;
  entry_vec_t [NumThreads-1:0] awaiting_q;
  reg_state_t [Registers-1:0] reg_state_q;
  logic [Registers-1:0] reg_thread_q;
  id_t [Registers-1:0] reg_id_q;

  function automatic logic readable(logic thread, reg_t register, id_t reader);
    return reg_state_q[register] == RegShared ||
        (reg_state_q[register] == RegCommitted && reg_thread_q[register] == thread) ||
        (reg_state_q[register] == RegInFlight && reg_thread_q[register] == thread &&
         offset_of(thread, reg_id_q[register]) < offset_of(thread, reader));
  endfunction

  // Acceptances of the cycle
  logic [NumSlots-1:0] accept;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      accept[slot] = request[slot].valid && request_ready_i[slot];
    end
  end

  function automatic logic accepted(logic thread, id_t id);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      hit |= accept[slot] && request[slot].thread == thread && id_of(request[slot].rob_id) == id;
    end
    return hit;
  endfunction

  // Commit the oldest instruction when it has executed, has its verdict and is older than
  // the barrier
  logic [NumThreads-1:0] commit;
  index_t [NumThreads-1:0] head_index;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      head_index[thread] = head_q[thread][IndexBits-1:0];
      commit[thread] = commit_i[thread] && rst_ni && ready && count[thread] != '0 &&
          executed_q[thread][head_index[thread]] && !awaiting_q[thread][head_index[thread]] &&
          !(barrier[thread].valid &&
            !hlv_replay_older(rob_id_t'(head_q[thread]), barrier[thread].rob_id, IndexBits)) &&
          !squashed_by(flush_i[thread], head_q[thread]) &&
          !accepted(thread, head_q[thread]);
    end
  end

  // Rank the dispatches of each thread
  id_t [NumDispatch-1:0] dispatch_rank;
  id_t [NumDispatch-1:0] predicted_rank;
  id_t [NumThreads-1:0] dispatch_count;
  logic [NumDispatch-1:0] granted;

  always_comb begin
    dispatch_count = '0;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      dispatch_rank[slot] = '0;
      predicted_rank[slot] = '0;
      for (int unsigned older = 0; older < slot; older++) begin
        if (dispatch_i[older].valid && dispatch_i[older].thread == dispatch_i[slot].thread) begin
          dispatch_rank[slot] += id_t'(1);
          predicted_rank[slot] += id_t'(dispatch_i[older].predicted);
        end
      end
      granted[slot] = dispatch_i[slot].valid && dispatch_i[slot].predicted &&
          CreditBits'(predicted_rank[slot]) < credit[dispatch_i[slot].thread];
      if (dispatch_i[slot].valid) begin
        dispatch_count[dispatch_i[slot].thread] += id_t'(1);
      end
    end
  end

  // Hold the dispatches to the core rules
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      assume (5'(count[thread]) + 5'(dispatch_count[thread]) <= 5'(Entries) + 5'(commit[thread]));
    end
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      hlv_replay_dispatch_t dispatch;
      dispatch = dispatch_i[slot];
      if (dispatch.valid) begin
        assume (ready && rst_ni);
        assume (!flush_i[dispatch.thread].valid);
        assume (upper_zero(dispatch.rob_id));
        assume (id_of(dispatch.rob_id) == tail_q[dispatch.thread] + dispatch_rank[slot]);
`ifndef HLV_FORMAL_CUT
        if (dispatch.dst_valid) begin
          assume (dispatch.dst[PregIdBits-1:RegisterBits] == '0);
          assume (reg_state_q[reg_t'(dispatch.dst)] == RegFree);
        end
        for (int unsigned source = 0; source < NumSources; source++) begin
          if (dispatch.src_valid[source]) begin
            logic bypass;
            bypass = 1'b0;
            for (int unsigned older = 0; older < slot; older++) begin
              bypass |= dispatch_i[older].valid && dispatch_i[older].thread == dispatch.thread &&
                  dispatch_i[older].dst_valid && dispatch_i[older].dst == dispatch.src[source];
            end
            assume (dispatch.src[source][PregIdBits-1:RegisterBits] == '0);
            assume (bypass || readable(dispatch.thread, reg_t'(dispatch.src[source]),
                                       tail_q[dispatch.thread] + dispatch_rank[slot]));
          end
        end
        for (int unsigned other = 0; other < slot; other++) begin
          assume (!(dispatch.dst_valid && dispatch_i[other].valid && dispatch_i[other].dst_valid &&
                    dispatch_i[other].dst == dispatch.dst));
        end
`endif
      end
    end
  end

  // Hold issue reports to the instructions in flight, with their own registers
  always_comb begin
    for (int unsigned port = 0; port < NumIssue; port++) begin
      hlv_replay_issue_t issue;
      logic has_dst;
      issue = issue_i[port];
      if (issue.valid) begin
        assume (ready && rst_ni);
        assume (upper_zero(issue.rob_id));
        assume (in_flight(issue.thread, id_of(issue.rob_id)));
`ifndef HLV_FORMAL_CUT
        has_dst = 1'b0;
        for (int unsigned register = 0; register < Registers; register++) begin
          has_dst |= reg_state_q[register] == RegInFlight &&
              reg_thread_q[register] == issue.thread && reg_id_q[register] == id_of(issue.rob_id);
        end
        assume (issue.dst_valid == has_dst);
        if (issue.dst_valid) begin
          assume (issue.dst[PregIdBits-1:RegisterBits] == '0);
          assume (reg_state_q[reg_t'(issue.dst)] == RegInFlight &&
                  reg_thread_q[reg_t'(issue.dst)] == issue.thread &&
                  reg_id_q[reg_t'(issue.dst)] == id_of(issue.rob_id));
        end
        for (int unsigned source = 0; source < NumSources; source++) begin
          if (issue.src_valid[source]) begin
            assume (issue.src[source][PregIdBits-1:RegisterBits] == '0);
            assume (readable(issue.thread, reg_t'(issue.src[source]), id_of(issue.rob_id)));
          end
        end
`endif
        for (int unsigned other = 0; other < port; other++) begin
          assume (!(issue_i[other].valid && issue_i[other].thread == issue.thread &&
                    issue_i[other].rob_id == issue.rob_id));
        end
      end
    end
  end

  // Give verdicts for executions of predicted loads that still await one, and stray verdicts.
  // A stray verdict names no instruction in flight, and its entry is not valid with the
  // verdict's wrap bit, so it is the protocol error of a load outside the window.
  logic [NumVerdict-1:0] verdict_stray;

  always_comb begin
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      hlv_replay_verdict_t verdict;
      index_t index;
      verdict = verdict_i[port];
      index = index_of(verdict.rob_id);
      verdict_stray[port] = verdict.valid && !in_flight(verdict.thread, id_of(verdict.rob_id));
      if (verdict.valid) begin
        assume (ready && rst_ni);
        assume (upper_zero(verdict.rob_id));
        if (verdict_stray[port]) begin
          assume (!(u_top.u_window.valid_q[verdict.thread][index] &&
                    u_top.u_window.wrap_q[verdict.thread][index] == verdict.rob_id[IndexBits]));
        end else begin
          assume (predicted_q[verdict.thread][index]);
          assume (awaiting_q[verdict.thread][index]);
        end
        for (int unsigned other = 0; other < port; other++) begin
          assume (!(verdict_i[other].valid && verdict_i[other].thread == verdict.thread &&
                    verdict_i[other].rob_id == verdict.rob_id));
        end
      end
    end
  end

  // Flush only instructions in flight
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (flush_i[thread].valid) begin
        assume (ready && rst_ni);
        assume (upper_zero(flush_i[thread].rob_id));
        assume (in_flight(thread[0], id_of(flush_i[thread].rob_id)));
      end
    end
  end

  // Next state of the core
  id_t [NumThreads-1:0] head_d;
  id_t [NumThreads-1:0] tail_d;
  entry_vec_t [NumThreads-1:0] predicted_d;
  entry_vec_t [NumThreads-1:0] executed_d;
  entry_vec_t [NumThreads-1:0] awaiting_d;
  reg_state_t [Registers-1:0] reg_state_d;
  logic [Registers-1:0] reg_thread_d;
  id_t [Registers-1:0] reg_id_d;

  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    predicted_d = predicted_q;
    executed_d = executed_q;
    awaiting_d = awaiting_q;
    reg_state_d = reg_state_q;
    reg_thread_d = reg_thread_q;
    reg_id_d = reg_id_q;

    // Flush, dispatch and commit
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (flush_i[thread].valid) begin
        tail_d[thread] = id_of(flush_i[thread].rob_id);
      end else begin
        tail_d[thread] = tail_q[thread] + dispatch_count[thread];
      end
      if (commit[thread]) begin
        head_d[thread] = head_q[thread] + id_t'(1);
      end
    end

    // Free squashed registers, and committed ones once the core lets them go
    for (int unsigned register = 0; register < Registers; register++) begin
      if (reg_state_q[register] == RegInFlight) begin
        if (squashed_by(flush_i[reg_thread_q[register]], reg_id_q[register])) begin
          reg_state_d[register] = RegFree;
        end else if (commit[reg_thread_q[register]] &&
                     head_q[reg_thread_q[register]] == reg_id_q[register]) begin
          reg_state_d[register] = RegCommitted;
        end
      end else if (release_i[register]) begin
        reg_state_d[register] = RegFree;
      end
    end

    // Clear the awaited verdicts, then mark new executions
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      if (verdict_i[port].valid && !verdict_stray[port]) begin
        awaiting_d[verdict_i[port].thread][index_of(verdict_i[port].rob_id)] = 1'b0;
      end
    end
    for (int unsigned port = 0; port < NumIssue; port++) begin
      if (issue_i[port].valid &&
          !squashed_by(flush_i[issue_i[port].thread], id_of(issue_i[port].rob_id)) &&
          !accepted(issue_i[port].thread, id_of(issue_i[port].rob_id))) begin
        executed_d[issue_i[port].thread][index_of(issue_i[port].rob_id)] = 1'b1;
        awaiting_d[issue_i[port].thread][index_of(issue_i[port].rob_id)] =
            predicted_q[issue_i[port].thread][index_of(issue_i[port].rob_id)];
      end
    end

    // Void the executions of accepted entries
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (accept[slot]) begin
        executed_d[request[slot].thread][index_of(request[slot].rob_id)] = 1'b0;
        awaiting_d[request[slot].thread][index_of(request[slot].rob_id)] = 1'b0;
      end
    end

    // Write the dispatched entries and destinations
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      if (dispatch_i[slot].valid) begin
        predicted_d[dispatch_i[slot].thread][index_of(dispatch_i[slot].rob_id)] =
            dispatch_i[slot].predicted;
        executed_d[dispatch_i[slot].thread][index_of(dispatch_i[slot].rob_id)] = 1'b0;
        awaiting_d[dispatch_i[slot].thread][index_of(dispatch_i[slot].rob_id)] = 1'b0;
        if (dispatch_i[slot].dst_valid) begin
          reg_state_d[reg_t'(dispatch_i[slot].dst)] = RegInFlight;
          reg_thread_d[reg_t'(dispatch_i[slot].dst)] = dispatch_i[slot].thread;
          reg_id_d[reg_t'(dispatch_i[slot].dst)] = id_of(dispatch_i[slot].rob_id);
        end
      end
    end
  end

  // The reset squashes everything in flight and leaves every register clean
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      predicted_q <= '0;
      executed_q <= '0;
      awaiting_q <= '0;
      reg_state_q <= {Registers{RegShared}};
      reg_thread_q <= '0;
      reg_id_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      predicted_q <= predicted_d;
      executed_q <= executed_d;
      awaiting_q <= awaiting_d;
      reg_state_q <= reg_state_d;
      reg_thread_q <= reg_thread_d;
      reg_id_q <= reg_id_d;
    end
  end

  // Token of every entry by the specification's rules, kept from the ports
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
  logic [NumVerdict-1:0] counted;
  entry_vec_t [NumThreads-1:0] free_verdict;
  entry_vec_t [NumThreads-1:0] free_flush;
  entry_vec_t [NumThreads-1:0] free_overwrite;
  entry_vec_t [NumThreads-1:0] release_token;
  entry_vec_t [NumThreads-1:0] written;
  entry_vec_t [NumThreads-1:0] written_grant;

  // Decide each verdict in its match cycle
  always_comb begin
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      hlv_replay_verdict_t verdict;
      stage_t stage;
      index_t index;
      verdict = verdict_i[port];
      index = index_of(verdict.rob_id);
      stage_d[port] = '{
          valid: verdict.valid && !squashed_by(flush_i[verdict.thread], id_of(verdict.rob_id)),
          thread: verdict.thread,
          id: id_of(verdict.rob_id),
          hit: held_q[verdict.thread][index] &&
              u_top.u_window.wrap_q[verdict.thread][index] == verdict.rob_id[IndexBits],
          pending: u_top.pending[verdict.thread][index]
      };
      stage = stage_q[port];
      index = stage.id[IndexBits-1:0];
      counted[port] = stage.valid && !squashed_by(flush_i[stage.thread], stage.id) && stage.hit &&
          !stage.pending && !u_top.pending[stage.thread][index] && held_q[stage.thread][index];
    end
  end

  // Free a token by verdict, flush or overwrite, and grant within the credit
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        free_verdict[thread][entry] = 1'b0;
        for (int unsigned port = 0; port < NumVerdict; port++) begin
          free_verdict[thread][entry] |= counted[port] && stage_q[port].thread == thread[0] &&
              stage_q[port].id[IndexBits-1:0] == index_t'(entry);
        end
        free_flush[thread][entry] = held_q[thread][entry] &&
            squashed_by(flush_i[thread], {u_top.u_window.wrap_q[thread][entry], index_t'(entry)});
        written[thread][entry] = 1'b0;
        written_grant[thread][entry] = 1'b0;
        for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
          if (dispatch_i[slot].valid && dispatch_i[slot].thread == thread[0] &&
              index_of(dispatch_i[slot].rob_id) == index_t'(entry)) begin
            written[thread][entry] = 1'b1;
            written_grant[thread][entry] = granted[slot];
          end
        end
        free_overwrite[thread][entry] = held_q[thread][entry] && written[thread][entry];
      end
      release_token[thread] = free_verdict[thread] | free_flush[thread] | free_overwrite[thread];
    end
  end

  logic [NumVerdict-1:0] stage_stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      stage_q <= '0;
      stage_stray_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        held_q[thread] <= (held_q[thread] & ~release_token[thread] & ~written[thread]) |
            written_grant[thread];
      end
      stage_q <= stage_d;
      stage_stray_q <= verdict_stray;
    end
  end

  // Read the token tables
  logic [NumThreads-1:0][Tokens-1:0] live;
  logic [NumThreads-1:0][Tokens-1:0] freed;
  id_t [NumThreads-1:0][Tokens-1:0] tag;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned token = 0; token < Tokens; token++) begin
        live[thread][token] = u_top.live[thread][token];
        freed[thread][token] = u_top.clear[thread][token];
        tag[thread][token] = u_top.u_token.tag_q[thread][token];
      end
    end
  end


  // Register table outputs. A dispatch vector names only tokens that are live and not freed
  // in its cycle, or granted to an older load of its thread in that cycle. A report is stale
  // only when a source's producer is pending.
  logic [NumDispatch-1:0] vector_live;
  logic [NumIssue-1:0] stale_pending;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      logic [Tokens-1:0] allowed;
      logic thread;
      thread = dispatch_i[slot].thread;
      allowed = live[thread] & ~freed[thread];
      for (int unsigned older = 0; older < slot; older++) begin
        if (u_top.grant[older].valid && dispatch_i[older].thread == thread) begin
          allowed[u_top.grant[older].token[TokenBits-1:0]] = 1'b1;
        end
      end
      vector_live[slot] = !dispatch_i[slot].valid ||
          (u_top.vector[slot] & ~token_vector_t'(allowed)) == '0;
    end
    for (int unsigned port = 0; port < NumIssue; port++) begin
      logic found;
      found = 1'b0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        found |= issue_i[port].src_valid[source] &&
            reg_state_q[reg_t'(issue_i[port].src[source])] == RegInFlight &&
            reg_thread_q[reg_t'(issue_i[port].src[source])] == issue_i[port].thread &&
            u_top.pending[issue_i[port].thread][reg_id_q[reg_t'(issue_i[port].src[source])][IndexBits-1:0]];
      end
      stale_pending[port] = !issue_i[port].valid || !u_top.issue_stale[port] || found;
    end
  end

`ifdef HLV_FORMAL_RENAME_RULES
  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      assume (!rst_ni || vector_live[slot]);
    end
    for (int unsigned port = 0; port < NumIssue; port++) begin
      assume (!rst_ni || stale_pending[port]);
    end
  end
`else
  for (genvar slot = 0; slot < NumDispatch; slot++) begin : g_vector
    a_rename_vector :
    assert property (@(posedge clk_i) !rst_ni || vector_live[slot]);
  end

  for (genvar port = 0; port < NumIssue; port++) begin : g_stale
    a_rename_stale :
    assert property (@(posedge clk_i) !rst_ni || stale_pending[port]);
  end
`endif

  // Token properties
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_token
    for (genvar token = 0; token < Tokens; token++) begin : g_each
      a_token_held :
      assert property (@(posedge clk_i) !rst_ni || !live[thread][token] ||
          (held_q[thread][tag[thread][token][IndexBits-1:0]] &&
           u_top.u_window.valid_q[thread][tag[thread][token][IndexBits-1:0]] &&
           u_top.u_window.wrap_q[thread][tag[thread][token][IndexBits-1:0]] ==
           tag[thread][token][IndexBits]));

      a_token_freed :
      assert property (@(posedge clk_i) !rst_ni || freed[thread][token] ==
          (live[thread][token] && release_token[thread][tag[thread][token][IndexBits-1:0]]));

      for (genvar other = token + 1; other < Tokens; other++) begin : g_pair
        a_token_distinct :
        assert property (@(posedge clk_i) !rst_ni || !(live[thread][token] && live[thread][other] &&
            tag[thread][token] == tag[thread][other]));
      end
    end

    a_token_count :
    assert property (@(posedge clk_i) !rst_ni ||
        $countones(live[thread]) == $countones(held_q[thread]));
  end

  for (genvar slot = 0; slot < NumDispatch; slot++) begin : g_grant
    a_grant_credit :
    assert property (@(posedge clk_i) !rst_ni || u_top.grant[slot].valid == granted[slot]);

    a_grant_free :
    assert property (@(posedge clk_i) !rst_ni || !granted[slot] ||
        !live[dispatch_i[slot].thread][u_top.grant[slot].token[TokenBits-1:0]]);

    for (genvar other = slot + 1; other < NumDispatch; other++) begin : g_pair
      a_grant_once :
      assert property (@(posedge clk_i) !rst_ni || !(granted[slot] && granted[other] &&
          dispatch_i[slot].thread == dispatch_i[other].thread &&
          u_top.grant[slot].token == u_top.grant[other].token));
    end
  end

  for (genvar port = 0; port < NumVerdict; port++) begin : g_free
    a_free_live :
    assert property (@(posedge clk_i) !rst_ni || !u_top.verdict_free[port].valid ||
        live[u_top.verdict_free[port].thread][u_top.verdict_free[port].token[TokenBits-1:0]]);

    for (genvar other = port + 1; other < NumVerdict; other++) begin : g_pair
      a_free_once :
      assert property (@(posedge clk_i) !rst_ni || !(u_top.verdict_free[port].valid &&
          u_top.verdict_free[other].valid &&
          u_top.verdict_free[port].thread == u_top.verdict_free[other].thread &&
          u_top.verdict_free[port].token == u_top.verdict_free[other].token));
    end
  end

  // Barrier properties
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_barrier
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      a_pending_in_flight :
      assert property (@(posedge clk_i) !rst_ni || !u_top.pending[thread][entry] ||
          (entry_in_flight(thread, index_t'(entry)) &&
           u_top.u_window.wrap_q[thread][entry] == entry_id(thread, index_t'(entry))[IndexBits]));

      a_pending_barrier :
      assert property (@(posedge clk_i) !rst_ni || !u_top.pending[thread][entry] ||
          (barrier[thread].valid && !hlv_replay_older(
              rob_id_t'(entry_id(thread, index_t'(entry))), barrier[thread].rob_id, IndexBits)));
    end

    a_commit_not_pending :
    assert property (@(posedge clk_i) !rst_ni || !commit[thread] ||
        !u_top.pending[thread][head_index[thread]]);
  end


  // Invariants behind the barrier: vectors name live tokens of older loads, a live token's
  // load is in flight, a mispredict that found a token is under the barrier in its match
  // cycle, and the barrier lies within the ROB
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_help
    for (genvar token = 0; token < Tokens; token++) begin : g_token
      a_help_token_in_flight :
      assert property (@(posedge clk_i) !rst_ni || !live[thread][token] ||
          in_flight(thread, tag[thread][token]));

      for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
        a_help_vector :
        assert property (@(posedge clk_i) !rst_ni ||
            !(u_top.u_window.valid_q[thread][entry] &&
              u_top.u_window.vector_q[thread][entry][token]) ||
            (live[thread][token] && entry_in_flight(thread, index_t'(entry)) &&
             u_top.u_window.wrap_q[thread][entry] == entry_id(thread, index_t'(entry))[IndexBits] &&
             offset_of(thread, tag[thread][token]) <
             offset_of(thread, entry_id(thread, index_t'(entry)))));
      end
    end

    a_help_barrier_in_rob :
    assert property (@(posedge clk_i) !rst_ni || !barrier[thread].valid ||
        (upper_zero(barrier[thread].rob_id) &&
         offset_of(thread, id_of(barrier[thread].rob_id)) <= count[thread]));
  end

  // A stray verdict in its match cycle found no token
  for (genvar port = 0; port < NumVerdict; port++) begin : g_help_stage
    a_help_stage :
    assert property (@(posedge clk_i) !rst_ni || !u_top.u_window.u_verdict.stage_q[port].valid ||
        (stage_stray_q[port] && !u_top.u_window.u_verdict.stage_q[port].hit) ||
        (!stage_stray_q[port] && in_flight(u_top.u_window.u_verdict.stage_q[port].thread,
                   id_of(u_top.u_window.u_verdict.stage_q[port].rob_id)) &&
         (!(u_top.u_window.u_verdict.stage_q[port].mispredict &&
            u_top.u_window.u_verdict.stage_q[port].hit) ||
          (barrier[u_top.u_window.u_verdict.stage_q[port].thread].valid &&
           offset_of(u_top.u_window.u_verdict.stage_q[port].thread,
                     id_of(barrier[u_top.u_window.u_verdict.stage_q[port].thread].rob_id)) <=
           offset_of(u_top.u_window.u_verdict.stage_q[port].thread,
                     id_of(u_top.u_window.u_verdict.stage_q[port].rob_id)) + 1'b1))));
  end

  // Request properties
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
        squashed_shown_q[slot] <= '{
            valid: request[slot].valid &&
                u_top.u_window.valid_q[request[slot].thread][index_of(request[slot].rob_id)] &&
                squashed_by(flush_i[request[slot].thread],
                            {u_top.u_window.wrap_q[request[slot].thread][index_of(request[slot].rob_id)],
                             index_of(request[slot].rob_id)}),
            thread: request[slot].thread,
            index: index_of(request[slot].rob_id)
        };
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_request
    a_request_in_flight :
    assert property (@(posedge clk_i) !rst_ni || !request[slot].valid ||
        (upper_zero(request[slot].rob_id) &&
         in_flight(request[slot].thread, id_of(request[slot].rob_id)) &&
         u_top.pending[request[slot].thread][index_of(request[slot].rob_id)]));

    for (genvar earlier = 0; earlier < NumSlots; earlier++) begin : g_earlier
      a_request_withdrawn :
      assert property (@(posedge clk_i) !rst_ni || !(squashed_shown_q[earlier].valid &&
          request[slot].valid && request[slot].thread == squashed_shown_q[earlier].thread &&
          index_of(request[slot].rob_id) == squashed_shown_q[earlier].index));
    end
  end

  // Reach each case of the properties
  c_free_verdict :
  cover property (@(posedge clk_i) rst_ni && |free_verdict[0] && |free_verdict[1]);

  c_free_flush :
  cover property (@(posedge clk_i) rst_ni && |free_flush[0]);

  c_free_overwrite :
  cover property (@(posedge clk_i) rst_ni && |free_overwrite[1]);

  c_grant_freed :
  cover property (@(posedge clk_i) rst_ni && |freed[0] && granted[0]);

  c_barrier_pending :
  cover property (@(posedge clk_i) rst_ni && u_top.pending[0] != '0 && u_top.pending[1] != '0);

  c_commit_barrier :
  cover property (@(posedge clk_i) rst_ni && commit[0] && barrier[0].valid);

  c_stray_pending :
  cover property (@(posedge clk_i) rst_ni && verdict_stray[0] && verdict_i[0].mispredict &&
      u_top.pending[verdict_i[0].thread] != '0 &&
      u_top.u_window.valid_q[verdict_i[0].thread][index_of(verdict_i[0].rob_id)]);

  c_request_withdrawn :
  cover property (@(posedge clk_i) rst_ni && squashed_shown_q[0].valid);

  c_request_shown :
  cover property (@(posedge clk_i) rst_ni && request[0].valid && request[3].valid &&
      request[0].thread != request[3].thread);

endmodule
