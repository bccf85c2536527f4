// Replay physical register table

module hlv_replay_rename
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    // ROB ids and the predicted flag belong to the window and the token tables
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input hlv_replay_grant_t [NumDispatch-1:0] grant_i,
    input token_vector_t [NumThreads-1:0] clear_i,
    output token_vector_t [NumDispatch-1:0] vector_o,
    // The thread and ROB id of a report are checked by the window
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_replay_issue_t [NumIssue-1:0] issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumIssue-1:0] issue_take_i,
    output logic [NumIssue-1:0] issue_stale_o,
    input token_vector_t [NumThreads-1:0] match_i,
    input hlv_replay_reg_t [NumSlots-1:0] accept_i
);

  localparam int unsigned Registers = hlv_replay_registers(Cfg);
  localparam int unsigned RegisterBits = Cfg.PregBits;
  localparam int unsigned Tokens = Cfg.Tokens;
  localparam int unsigned TokenBits = hlv_replay_token_bits(Cfg);
  localparam int unsigned NumReads = NumDispatch * NumSources;

  typedef logic [Tokens-1:0] vector_t;
  typedef logic [TokenBits-1:0] token_t;
  typedef logic [RegisterBits-1:0] register_t;
  typedef logic [Registers-1:0] register_set_t;
  typedef logic [NumReads-1:0] read_set_t;
  typedef logic [NumDispatch-1:0] slot_set_t;

  // Check the sizes against the port widths
  if ((Tokens < 2) || (Tokens > MaxTokens)) begin : g_tokens_error
    $error("hlv_replay_rename: %0d tokens, 2 to %0d supported", Tokens, MaxTokens);
  end
  if ((RegisterBits < 1) || (RegisterBits > PregIdBits)) begin : g_registers_error
    $error("hlv_replay_rename: %0d register bits, 1 to %0d supported", RegisterBits, PregIdBits);
  end

  // Register id and token decoders. A register id is decoded from two predecoded halves,
  // which costs one AND per register instead of a full compare per register. The whole
  // port id is checked, so an id with upper bits set selects no register at a reduced
  // configuration.
  localparam int unsigned LowBits = RegisterBits / 2;
  localparam int unsigned HighBits = RegisterBits - LowBits;

  function automatic register_set_t register_onehot(preg_id_t id);
    logic [(1 << LowBits)-1:0] low;
    logic [(1 << HighBits)-1:0] high;
    logic in_range;
    register_set_t onehot;
    low = '0;
    high = '0;
    low[id[LowBits-1:0]] = 1'b1;
    high[id[RegisterBits-1:LowBits]] = 1'b1;
    in_range = (32'(id) >> RegisterBits) == 0;
    for (int unsigned register = 0; register < Registers; register++) begin
      onehot[register] = in_range && low[register&((1<<LowBits)-1)] && high[register>>LowBits];
    end
    return onehot;
  endfunction

  function automatic vector_t token_onehot(token_id_t token);
    vector_t onehot;
    for (int unsigned bit_index = 0; bit_index < Tokens; bit_index++) begin
      onehot[bit_index] = 32'(token) == bit_index;
    end
    return onehot;
  endfunction

  // Register table
  logic [Registers-1:0] thread_q;
  vector_t [Registers-1:0] vector_q;
  logic [Registers-1:0] own_valid_q;
  token_t [Registers-1:0] own_token_q;
  logic [Registers-1:0] issued_q;
  logic [Registers-1:0] stale_q;

  // Vectors of the previous dispatch group, written into the table one cycle late
  logic [NumDispatch-1:0] deferred_valid_q;
  preg_id_t [NumDispatch-1:0] deferred_dst_q;
  vector_t [NumDispatch-1:0] deferred_vector_q;

  // Column clear masks in table width
  vector_t [NumThreads-1:0] clear_mask;
  vector_t [NumThreads-1:0] match_mask;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      clear_mask[thread] = clear_i[thread][Tokens-1:0];
      match_mask[thread] = match_i[thread][Tokens-1:0];
    end
  end

  // Merge the deferred vectors into the table as seen at the start of the cycle. The select
  // comes from flops only, so this merge sits ahead of the dispatch reads, not on top of them.
  register_set_t [NumDispatch-1:0] deferred_select;
  register_set_t deferred_hit;
  vector_t [Registers-1:0] vector_now;

  always_comb begin
    deferred_hit = '0;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      deferred_select[slot] = register_onehot(deferred_dst_q[slot]) &
          {Registers{deferred_valid_q[slot]}};
      deferred_hit |= deferred_select[slot];
    end
    for (int unsigned register = 0; register < Registers; register++) begin
      vector_now[register] = {Tokens{!deferred_hit[register]}} & vector_q[register];
      for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
        vector_now[register] |= {Tokens{deferred_select[slot][register]}} & deferred_vector_q[slot];
      end
    end
  end

  // Read every dispatch source with its own token folded in
  vector_t [NumReads-1:0] read_vector;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      for (int unsigned source = 0; source < NumSources; source++) begin
        register_set_t select;
        vector_t vector;
        logic own_valid;
        token_t own_token;
        select = register_onehot(dispatch_i[slot].src[source]);
        vector = '0;
        own_valid = 1'b0;
        own_token = '0;
        for (int unsigned register = 0; register < Registers; register++) begin
          vector |= {Tokens{select[register]}} & vector_now[register];
          own_valid |= select[register] && own_valid_q[register];
          own_token |= {TokenBits{select[register]}} & own_token_q[register];
        end
        read_vector[slot*NumSources+source] = vector |
            ({Tokens{own_valid}} & token_onehot(token_id_t'(own_token)));
      end
    end
  end

  // Trace each source to a table read or to the youngest older slot of the thread that
  // writes it. Only the id compares form this chain, so the reads pass one AND-OR below.
  read_set_t [NumDispatch-1:0] read_reach;
  slot_set_t [NumDispatch-1:0] grant_reach;

  always_comb begin
    read_set_t [NumDispatch-1:0] reads;
    slot_set_t [NumDispatch-1:0] grants;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      reads[slot]  = '0;
      grants[slot] = '0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        logic resolved;
        resolved = !dispatch_i[slot].src_valid[source];
        for (int older = int'(slot) - 1; older >= 0; older--) begin
          if (!resolved && dispatch_i[older].valid && dispatch_i[older].dst_valid &&
              dispatch_i[older].thread == dispatch_i[slot].thread &&
              dispatch_i[older].dst == dispatch_i[slot].src[source]) begin
            resolved = 1'b1;
            reads[slot] |= reads[older];
            grants[slot] |= grants[older];
            grants[slot][older] = 1'b1;
          end
        end
        if (!resolved) begin
          reads[slot][slot*NumSources+source] = 1'b1;
        end
      end
    end
    read_reach  = reads;
    grant_reach = grants;
  end

  // Form the input vectors without the tokens freed in this cycle
  vector_t [NumDispatch-1:0] input_vector;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      vector_t vector;
      vector = '0;
      for (int unsigned read = 0; read < NumReads; read++) begin
        vector |= {Tokens{read_reach[slot][read]}} & read_vector[read];
      end
      for (int unsigned older = 0; older < NumDispatch; older++) begin
        vector |= {Tokens{grant_reach[slot][older] && grant_i[older].valid}} &
            token_onehot(grant_i[older].token);
      end
      input_vector[slot] = {Tokens{dispatch_i[slot].valid}} & vector &
          ~clear_mask[dispatch_i[slot].thread];
      vector_o[slot] = token_vector_t'(input_vector[slot]);
    end
  end

  // Decode the destinations of the group, the youngest slot winning a shared one
  logic [NumDispatch-1:0] dst_write;
  register_set_t [NumDispatch-1:0] dispatch_select;
  register_set_t dispatch_hit;

  always_comb begin
    dispatch_hit = '0;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      dst_write[slot] = dispatch_i[slot].valid && dispatch_i[slot].dst_valid;
      for (int unsigned younger = slot + 1; younger < NumDispatch; younger++) begin
        if (dispatch_i[younger].valid && dispatch_i[younger].dst_valid &&
            dispatch_i[younger].dst == dispatch_i[slot].dst) begin
          dst_write[slot] = 1'b0;
        end
      end
      dispatch_select[slot] = register_onehot(dispatch_i[slot].dst) & {Registers{dst_write[slot]}};
      dispatch_hit |= dispatch_select[slot];
    end
  end

  // Check the sources of every issue report against the stale bits
  always_comb begin
    for (int unsigned issue = 0; issue < NumIssue; issue++) begin
      logic stale;
      stale = 1'b0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        stale |= issue_i[issue].src_valid[source] &&
            |(register_onehot(issue_i[issue].src[source]) & stale_q);
      end
      issue_stale_o[issue] = issue_i[issue].valid && stale;
    end
  end

  // Decode issued and accepted destinations
  register_set_t issue_hit;
  register_set_t issue_stale_hit;
  register_set_t accept_hit;

  always_comb begin
    issue_hit = '0;
    issue_stale_hit = '0;
    accept_hit = '0;
    for (int unsigned issue = 0; issue < NumIssue; issue++) begin
      register_set_t select;
      select = register_onehot(issue_i[issue].dst) &
          {Registers{issue_i[issue].valid && issue_i[issue].dst_valid && issue_take_i[issue]}};
      issue_hit |= select;
      issue_stale_hit |= select & {Registers{issue_stale_o[issue]}};
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      accept_hit |= register_onehot(accept_i[slot].dst) & {Registers{accept_i[slot].valid}};
    end
  end

  // Mark registers whose vector holds a mispredicted token and whose producer has issued
  register_set_t matched;

  always_comb begin
    for (int unsigned register = 0; register < Registers; register++) begin
      matched[register] = |(vector_now[register] & match_mask[thread_q[register]]) &&
          (issued_q[register] || issue_hit[register]);
    end
  end

  // Update the table. A dispatch wins over every other update of its register, and an
  // acceptance over issue reports and matches.
  logic [Registers-1:0] thread_d;
  vector_t [Registers-1:0] vector_d;
  logic [Registers-1:0] own_valid_d;
  token_t [Registers-1:0] own_token_d;
  logic [Registers-1:0] issued_d;
  logic [Registers-1:0] stale_d;

  always_comb begin
    for (int unsigned register = 0; register < Registers; register++) begin
      vector_t own_mask;
      vector_t own_bit;
      logic dispatch_thread;
      logic dispatch_own_valid;
      token_t dispatch_own_token;
      own_mask = clear_mask[thread_q[register]];
      own_bit = token_onehot(token_id_t'(own_token_q[register]));
      dispatch_thread = 1'b0;
      dispatch_own_valid = 1'b0;
      dispatch_own_token = '0;
      for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
        logic thread;
        logic select;
        logic freed;
        thread = dispatch_i[slot].thread;
        select = dispatch_select[slot][register];
        freed  = |(token_onehot(grant_i[slot].token) & clear_mask[thread]);
        dispatch_thread |= select && thread;
        dispatch_own_valid |= select && grant_i[slot].valid && !freed;
        dispatch_own_token |= {TokenBits{select}} & token_t'(grant_i[slot].token);
      end

      thread_d[register] = dispatch_hit[register] ? dispatch_thread : thread_q[register];
      vector_d[register] = vector_now[register] & ~own_mask;
      own_valid_d[register] = dispatch_hit[register] ? dispatch_own_valid :
          own_valid_q[register] && !(|(own_bit & own_mask));
      own_token_d[register] = ({TokenBits{!dispatch_hit[register]}} & own_token_q[register]) |
          dispatch_own_token;
      issued_d[register] = !dispatch_hit[register] && !accept_hit[register] &&
          (issued_q[register] || issue_hit[register]);
      stale_d[register] = !dispatch_hit[register] && !accept_hit[register] &&
          (stale_q[register] || issue_stale_hit[register] || matched[register]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thread_q <= '0;
      vector_q <= '0;
      own_valid_q <= '0;
      issued_q <= '0;
      stale_q <= '0;
      deferred_valid_q <= '0;
    end else begin
      thread_q <= thread_d;
      vector_q <= vector_d;
      own_valid_q <= own_valid_d;
      issued_q <= issued_d;
      stale_q <= stale_d;
      deferred_valid_q <= dst_write;
    end
  end

  // Own token numbers and deferred writes are read only under their valid bits
  always_ff @(posedge clk_i) begin
    own_token_q <= own_token_d;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      deferred_dst_q[slot] <= dispatch_i[slot].dst;
      deferred_vector_q[slot] <= input_vector[slot];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  localparam token_vector_t UpperTokens = ~token_vector_t'((32'd1 << Tokens) - 1);

  function automatic logic id_in_range(preg_id_t id);
    return (32'(id) >> RegisterBits) == 0;
  endfunction

  // Find valid register ids with upper bits set
  logic [NumDispatch-1:0] dispatch_ids_fit;
  logic [NumIssue-1:0] issue_ids_fit;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      dispatch_ids_fit[slot] = !dispatch_i[slot].dst_valid || id_in_range(dispatch_i[slot].dst);
      for (int unsigned source = 0; source < NumSources; source++) begin
        dispatch_ids_fit[slot] &= !dispatch_i[slot].src_valid[source] ||
            id_in_range(dispatch_i[slot].src[source]);
      end
    end
    for (int unsigned issue = 0; issue < NumIssue; issue++) begin
      issue_ids_fit[issue] = !issue_i[issue].dst_valid || id_in_range(issue_i[issue].dst);
      for (int unsigned source = 0; source < NumSources; source++) begin
        issue_ids_fit[issue] &= !issue_i[issue].src_valid[source] ||
            id_in_range(issue_i[issue].src[source]);
      end
    end
  end

  // Keep the previous cycle's clears and destinations for the checks below
  token_vector_t [NumThreads-1:0] clear_past_q;
  logic [NumDispatch-1:0] dispatch_past_q;
  register_t [NumDispatch-1:0] dispatch_dst_past_q;
  logic [NumSlots-1:0] accept_past_q;
  register_t [NumSlots-1:0] accept_dst_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_past_q <= '0;
      dispatch_past_q <= '0;
      accept_past_q <= '0;
    end else begin
      clear_past_q <= clear_i;
      dispatch_past_q <= dst_write;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        accept_past_q[slot] <= accept_i[slot].valid && id_in_range(accept_i[slot].dst);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      dispatch_dst_past_q[slot] <= register_t'(dispatch_i[slot].dst);
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      accept_dst_past_q[slot] <= register_t'(accept_i[slot].dst);
    end
  end

  // Find vector bits and own tokens that survived last cycle's column clear
  register_set_t clear_left;

  always_comb begin
    for (int unsigned register = 0; register < Registers; register++) begin
      vector_t past_mask;
      vector_t own_bit;
      past_mask = clear_past_q[thread_q[register]][Tokens-1:0];
      own_bit = token_onehot(token_id_t'(own_token_q[register]));
      clear_left[register] = |(vector_now[register] & past_mask) ||
          (own_valid_q[register] && |(own_bit & past_mask));
    end
  end

  a_column_clear_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_left == '0);

  a_stale_only_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stale_q & ~issued_q) == '0);

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    a_clear_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (clear_i[thread] & UpperTokens) == '0);

    a_match_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (match_i[thread] & UpperTokens) == '0);
  end

  for (genvar slot = 0; slot < NumDispatch; slot++) begin : g_dispatch_assert
    a_vector_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (vector_o[slot] & UpperTokens) == '0);

    a_vector_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (vector_o[slot] & clear_i[dispatch_i[slot].thread]) == '0);

    a_grant_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_i[slot].valid || 32'(grant_i[slot].token) < Tokens);

    a_grant_not_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_i[slot].valid || !clear_i[dispatch_i[slot].thread][grant_i[slot].token]);

    a_grant_only_dispatched :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_i[slot].valid || dispatch_i[slot].valid);

    a_dispatch_ids_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !dispatch_i[slot].valid || dispatch_ids_fit[slot]);

    a_dispatched_dst_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !dispatch_past_q[slot] ||
        (!stale_q[dispatch_dst_past_q[slot]] && !issued_q[dispatch_dst_past_q[slot]]));

    for (genvar other = slot + 1; other < NumDispatch; other++) begin : g_pair
      a_dispatch_dst_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(dispatch_i[slot].valid && dispatch_i[slot].dst_valid && dispatch_i[other].valid &&
            dispatch_i[other].dst_valid && dispatch_i[slot].dst == dispatch_i[other].dst));
    end
  end

  for (genvar issue = 0; issue < NumIssue; issue++) begin : g_issue_assert
    a_take_only_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !issue_take_i[issue] || issue_i[issue].valid);

    a_issue_ids_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !issue_i[issue].valid || issue_ids_fit[issue]);
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_accept_assert
    a_accepted_dst_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !accept_past_q[slot] ||
        (!stale_q[accept_dst_past_q[slot]] && !issued_q[accept_dst_past_q[slot]]));
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
