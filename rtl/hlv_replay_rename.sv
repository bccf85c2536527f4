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

  localparam int unsigned RegisterBits = Cfg.PregBits;
  localparam int unsigned Tokens = Cfg.Tokens;
  localparam int unsigned NumReads = NumDispatch * NumSources;

  typedef logic [Tokens-1:0] vector_t;
  typedef logic [NumReads-1:0] read_set_t;
  typedef logic [NumDispatch-1:0] slot_set_t;

  // Check the sizes against the port widths
  if ((Tokens < 2) || (Tokens > MaxTokens)) begin : g_tokens_error
    $error("hlv_replay_rename: %0d tokens, 2 to %0d supported", Tokens, MaxTokens);
  end
  if ((RegisterBits < 1) || (RegisterBits > PregIdBits)) begin : g_registers_error
    $error("hlv_replay_rename: %0d register bits, 1 to %0d supported", RegisterBits, PregIdBits);
  end

  // Split the table into banks of up to 64 registers. Every bank takes its index as a port,
  // so that all banks elaborate to one module and synthesis maps it once.
  localparam int unsigned BankRegisterBits = (RegisterBits < 6) ? RegisterBits : 6;
  localparam int unsigned BankIndexBits =
      (RegisterBits > BankRegisterBits) ? RegisterBits - BankRegisterBits : 1;
  localparam int unsigned Banks = 1 << (RegisterBits - BankRegisterBits);

  typedef logic [BankIndexBits-1:0] bank_t;

  // Token decoder
  function automatic vector_t token_onehot(token_id_t token);
    vector_t onehot;
    for (int unsigned bit_index = 0; bit_index < Tokens; bit_index++) begin
      onehot[bit_index] = 32'(token) == bit_index;
    end
    return onehot;
  endfunction

  // Vectors of the previous dispatch group, written into the table one cycle late
  logic [NumDispatch-1:0] deferred_valid_q;
  preg_id_t [NumDispatch-1:0] deferred_dst_q;
  vector_t [NumDispatch-1:0] deferred_vector_q;

  // Column clear masks in table width
  vector_t [NumThreads-1:0] clear_mask;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      clear_mask[thread] = clear_i[thread][Tokens-1:0];
    end
  end

  // Decode the destinations of the group, the youngest slot winning a shared one
  logic [NumDispatch-1:0] dst_write;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      dst_write[slot] = dispatch_i[slot].valid && dispatch_i[slot].dst_valid;
      for (int unsigned younger = slot + 1; younger < NumDispatch; younger++) begin
        if (dispatch_i[younger].valid && dispatch_i[younger].dst_valid &&
            dispatch_i[younger].dst == dispatch_i[slot].dst) begin
          dst_write[slot] = 1'b0;
        end
      end
    end
  end

  // Drop own tokens that the column clear of this cycle frees
  logic [NumDispatch-1:0] grant_live;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      logic freed;
      freed = |(token_onehot(grant_i[slot].token) & clear_mask[dispatch_i[slot].thread]);
      grant_live[slot] = grant_i[slot].valid && !freed;
    end
  end

  // Register banks
  token_vector_t [Banks-1:0][NumReads-1:0] bank_read;
  logic [Banks-1:0][NumIssue-1:0] bank_stale;
  token_vector_t [NumDispatch-1:0] deferred_vector;

  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      deferred_vector[slot] = token_vector_t'(deferred_vector_q[slot]);
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    hlv_replay_rename_bank #(
        .Cfg(Cfg)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .bank_i           (bank_t'(bank)),
        .dispatch_i       (dispatch_i),
        .dst_write_i      (dst_write),
        .grant_i          (grant_i),
        .grant_live_i     (grant_live),
        .deferred_valid_i (deferred_valid_q),
        .deferred_dst_i   (deferred_dst_q),
        .deferred_vector_i(deferred_vector),
        .clear_i          (clear_i),
        .match_i          (match_i),
        .issue_i          (issue_i),
        .issue_take_i     (issue_take_i),
        .issue_stale_i    (issue_stale_o),
        .accept_i         (accept_i),
        .read_o           (bank_read[bank]),
        .stale_o          (bank_stale[bank])
    );
  end

  // Combine the bank reads, of which at most one hits
  vector_t [NumReads-1:0] read_vector;

  always_comb begin
    for (int unsigned read = 0; read < NumReads; read++) begin
      read_vector[read] = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        read_vector[read] |= bank_read[bank][read][Tokens-1:0];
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

  // Mark a report stale when any bank finds a stale source
  always_comb begin
    for (int unsigned issue = 0; issue < NumIssue; issue++) begin
      logic stale;
      stale = 1'b0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        stale |= bank_stale[bank][issue];
      end
      issue_stale_o[issue] = issue_i[issue].valid && stale;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_valid_q <= '0;
    end else begin
      deferred_valid_q <= dst_write;
    end
  end

  // Deferred writes are read only under their valid bits
  always_ff @(posedge clk_i) begin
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

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
