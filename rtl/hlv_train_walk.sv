// Walk lane of the training pipeline

module hlv_train_walk
  import hlv_pkg::*;
  import hlv_train_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic issue_i,
    input hlv_walk_req_t walk_i,
    input hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_i,
    output logic [MaxSetBits-1:0] flags_set_o,
    input hlv_line_flags_t flags_i,
    input hlv_train_pending_t [NumLanes-1:0] pending_i,
    input hlv_train_meta_write_t [NumThreads-1:0] landing_meta_i,
    input hlv_train_meta_write_t [NumThreads-1:0] landed_meta_i,
    output hlv_train_pending_t pending_o,
    output hlv_line_change_t line_change_o,
    output logic busy_o
);

  localparam int unsigned BankBits = Cfg.BankBits;
  localparam logic [MaxSetBits-1:0] SetMask = MaxSetBits'((1 << Cfg.SetBits) - 1);

  // S1: the owner's view of every way and the ways to clear
  logic                                                s1_valid_q;
  logic            [   MaxSetBits-1:0]                 s1_set_q;
  logic            [   NumDomains-1:0]                 s1_domains_q;
  logic            [     BankBits-1:0]                 s1_bank;
  hlv_meta_t       [NumReadCopies-1:0][   NumWays-1:0] s1_array;
  // The histories of the forwarded words are not needed to find the domain
  /* verilator lint_off UNUSEDSIGNAL */
  hlv_meta_t       [NumReadCopies-1:0][   NumWays-1:0] s1_word;
  /* verilator lint_on UNUSEDSIGNAL */
  hlv_line_id_t    [NumReadCopies-1:0][   NumWays-1:0] s1_id;
  hlv_line_flags_t                                     s1_flags;
  logic            [      NumWays-1:0][DomainBits-1:0] s1_domain;
  logic            [      NumWays-1:0]                 s1_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_set_q     <= '0;
      s1_domains_q <= '0;
    end else begin
      // Load the request whenever it is offered, so that the late grant drives
      // only the valid bit. S1 uses the fields only while valid.
      s1_valid_q <= issue_i;
      if (walk_i.valid) begin
        s1_set_q <= walk_i.set;
        s1_domains_q <= walk_i.domains;
      end
    end
  end

  assign s1_bank = s1_set_q[BankBits-1:0];

  // Forward each copy's words with the writes of its own lane
  for (genvar copy = 0; copy < NumReadCopies; copy++) begin : g_copy
    always_comb begin
      for (int way = 0; way < NumWays; way++) begin
        s1_array[copy][way] = meta_rd_data_i[copy][{s1_bank, 1'(way/WaysPerHalf)}][way%WaysPerHalf];
      end
    end

    hlv_train_snoop #(
        .Cfg(Cfg)
    ) u_snoop (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .set_i    (s1_set_q),
        .array_i  (s1_array[copy]),
        .landed_i (landed_meta_i[copy]),
        .landing_i(landing_meta_i[copy]),
        .pending_i(pending_i[copy]),
        .word_o   (s1_word[copy]),
        .id_o     (s1_id[copy])
    );
  end

  // Read the line flops of the set and apply the decisions in S2
  assign flags_set_o = s1_set_q;
  assign s1_flags = hlv_flags_forward(flags_i, s1_set_q, SetMask, pending_i);

  // Clear the valid lines whose domain, held in the owner's copy, is walked
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s1_domain[way] = s1_id[s1_flags.owner[way]][way].domain;
      s1_clear[way]  = s1_valid_q && s1_flags.valid[way] && s1_domains_q[s1_domain[way]];
    end
  end

  // S2: the decision seen by younger operations
  logic                  s2_valid_q;
  logic [MaxSetBits-1:0] s2_set_q;
  logic [   NumWays-1:0] s2_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_set_q   <= '0;
      s2_clear_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_clear_q <= s1_clear;
      if (s1_valid_q) begin
        s2_set_q <= s1_set_q;
      end
    end
  end

  // Publish the cleared ways to younger operations
  always_comb begin
    pending_o = '0;
    pending_o.valid = s2_valid_q && (s2_clear_q != '0);
    pending_o.set = s2_set_q;
    pending_o.ways = s2_clear_q;
    pending_o.clear = 1'b1;
  end

  // S3: clear the line flops
  logic                  s3_valid_q;
  logic [MaxSetBits-1:0] s3_set_q;
  logic [   NumWays-1:0] s3_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_set_q   <= '0;
      s3_clear_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_set_q   <= s2_set_q;
      s3_clear_q <= s2_clear_q;
    end
  end

  always_comb begin
    line_change_o = '0;
    line_change_o.clear = s3_clear_q;
    line_change_o.set = s3_set_q;
  end

  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q;

  // Assertions
`ifndef SYNTHESIS
  a_walk_clears_valid_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q |-> (s1_clear & ~s1_flags.valid) == '0);

  a_walk_clear_needs_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_clear_q != '0 |-> s3_valid_q);

  a_walk_clears_walked_domains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_clear != '0 |-> (s1_domains_q != '0));
`endif

endmodule
