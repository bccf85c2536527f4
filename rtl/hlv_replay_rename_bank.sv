// Replay register table bank

module hlv_replay_rename_bank
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned BankRegisterBits = (Cfg.PregBits < 6) ? Cfg.PregBits : 6,
    localparam int unsigned BankIndexBits =
        (Cfg.PregBits > BankRegisterBits) ? Cfg.PregBits - BankRegisterBits : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BankIndexBits-1:0] bank_i,
    // ROB ids, source valid bits and the predicted flag are used outside the bank
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumDispatch-1:0] dst_write_i,
    // The grant valid bits arrive folded into grant_live_i
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_replay_grant_t [NumDispatch-1:0] grant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumDispatch-1:0] grant_live_i,
    input logic [NumDispatch-1:0] deferred_valid_i,
    input preg_id_t [NumDispatch-1:0] deferred_dst_i,
    input token_vector_t [NumDispatch-1:0] deferred_vector_i,
    input token_vector_t [NumThreads-1:0] clear_i,
    input token_vector_t [NumThreads-1:0] match_i,
    // Only the ids and the valid bits of a report reach the bank
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_replay_issue_t [NumIssue-1:0] issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumIssue-1:0] issue_take_i,
    input logic [NumIssue-1:0] issue_stale_i,
    input hlv_replay_reg_t [NumSlots-1:0] accept_i,
    output token_vector_t [NumDispatch*NumSources-1:0] read_o,
    output logic [NumIssue-1:0] stale_o
);

  localparam int unsigned Registers = 1 << BankRegisterBits;
  localparam int unsigned Tokens = Cfg.Tokens;
  localparam int unsigned TokenBits = hlv_replay_token_bits(Cfg);

  typedef logic [Tokens-1:0] vector_t;
  typedef logic [TokenBits-1:0] token_t;
  typedef logic [Registers-1:0] register_set_t;

  // Register id and token decoders. The bank index is a port, so that every bank is one
  // module after elaboration. Comparing all upper id bits with it also rejects an id past
  // the configured table.
  localparam int unsigned LowBits = BankRegisterBits / 2;
  localparam int unsigned HighBits = BankRegisterBits - LowBits;

  function automatic register_set_t register_onehot(preg_id_t id);
    logic [(1 << LowBits)-1:0] low;
    logic [(1 << HighBits)-1:0] high;
    logic in_bank;
    register_set_t onehot;
    low = '0;
    high = '0;
    low[id[LowBits-1:0]] = 1'b1;
    high[id[BankRegisterBits-1:LowBits]] = 1'b1;
    in_bank = (32'(id) >> BankRegisterBits) == 32'(bank_i);
    for (int unsigned register = 0; register < Registers; register++) begin
      onehot[register] = in_bank && low[register&((1<<LowBits)-1)] && high[register>>LowBits];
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

  // Register state
  logic [Registers-1:0] thread_q;
  vector_t [Registers-1:0] vector_q;
  logic [Registers-1:0] own_valid_q;
  token_t [Registers-1:0] own_token_q;
  logic [Registers-1:0] issued_q;
  logic [Registers-1:0] stale_q;

  // Trim the column masks to the table width
  vector_t [NumThreads-1:0] clear_mask;
  vector_t [NumThreads-1:0] match_mask;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      clear_mask[thread] = clear_i[thread][Tokens-1:0];
      match_mask[thread] = match_i[thread][Tokens-1:0];
    end
  end

  // Merge the deferred vectors of the previous group
  register_set_t [NumDispatch-1:0] deferred_select;
  register_set_t deferred_hit;
  vector_t [Registers-1:0] vector_now;

  always_comb begin
    deferred_hit = '0;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      deferred_select[slot] = register_onehot(deferred_dst_i[slot]) &
          {Registers{deferred_valid_i[slot]}};
      deferred_hit |= deferred_select[slot];
    end
    for (int unsigned register = 0; register < Registers; register++) begin
      vector_now[register] = {Tokens{!deferred_hit[register]}} & vector_q[register];
      for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
        vector_now[register] |= {Tokens{deferred_select[slot][register]}} &
            vector_t'(deferred_vector_i[slot]);
      end
    end
  end

  // Fold the own token into each register's read value. Both come from flops, so the
  // dispatch reads below are a single AND-OR from the source ids.
  vector_t [Registers-1:0] read_value;

  always_comb begin
    for (int unsigned register = 0; register < Registers; register++) begin
      read_value[register] = vector_now[register] |
          ({Tokens{own_valid_q[register]}} & token_onehot(token_id_t'(own_token_q[register])));
    end
  end

  // Read every dispatch source that falls in this bank
  always_comb begin
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      for (int unsigned source = 0; source < NumSources; source++) begin
        register_set_t select;
        vector_t vector;
        select = register_onehot(dispatch_i[slot].src[source]);
        vector = '0;
        for (int unsigned register = 0; register < Registers; register++) begin
          vector |= {Tokens{select[register]}} & read_value[register];
        end
        read_o[slot*NumSources+source] = token_vector_t'(vector);
      end
    end
  end

  // Decode the destinations that the group writes
  register_set_t [NumDispatch-1:0] dispatch_select;
  register_set_t dispatch_hit;

  always_comb begin
    dispatch_hit = '0;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      dispatch_select[slot] = register_onehot(dispatch_i[slot].dst) &
          {Registers{dst_write_i[slot]}};
      dispatch_hit |= dispatch_select[slot];
    end
  end

  // Check the report sources that fall in this bank against the stale bits
  always_comb begin
    for (int unsigned issue = 0; issue < NumIssue; issue++) begin
      logic stale;
      stale = 1'b0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        stale |= issue_i[issue].src_valid[source] &&
            |(register_onehot(issue_i[issue].src[source]) & stale_q);
      end
      stale_o[issue] = stale;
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
      issue_stale_hit |= select & {Registers{issue_stale_i[issue]}};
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

  // Update the registers. A dispatch wins over every other update of its register, and an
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
        logic select;
        select = dispatch_select[slot][register];
        dispatch_thread |= select && dispatch_i[slot].thread;
        dispatch_own_valid |= select && grant_live_i[slot];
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
    end else begin
      thread_q <= thread_d;
      vector_q <= vector_d;
      own_valid_q <= own_valid_d;
      issued_q <= issued_d;
      stale_q <= stale_d;
    end
  end

  // Own token numbers are read only under their valid bits
  always_ff @(posedge clk_i) begin
    own_token_q <= own_token_d;
  end

  // Assertions
`ifndef SYNTHESIS
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Keep the previous cycle's clears and written registers for the checks below
  token_vector_t [NumThreads-1:0] clear_past_q;
  register_set_t [NumDispatch-1:0] dispatch_past_q;
  register_set_t [NumSlots-1:0] accept_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_past_q <= '0;
      dispatch_past_q <= '0;
      accept_past_q <= '0;
    end else begin
      clear_past_q <= clear_i;
      dispatch_past_q <= dispatch_select;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        accept_past_q[slot] <= register_onehot(accept_i[slot].dst) &
            {Registers{accept_i[slot].valid}};
      end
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

  for (genvar slot = 0; slot < NumDispatch; slot++) begin : g_dispatch_assert
    a_dispatched_dst_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dispatch_past_q[slot] & (stale_q | issued_q)) == '0);
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_accept_assert
    a_accepted_dst_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (accept_past_q[slot] & (stale_q | issued_q)) == '0);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
