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
    input hlv_train_pending_t [NumLanes-1:0] pending_i,
    input hlv_train_meta_write_t [NumLanes-1:0] landing_meta_i,
    input hlv_train_meta_write_t [NumLanes-1:0] landed_meta_i,
    output hlv_train_pending_t pending_o,
    output hlv_train_meta_write_t landing_meta_o,
    output hlv_train_meta_write_t landed_meta_o,
    output logic [NumThreads-1:0][2:0] occupancy_sub_o,
    output logic busy_o
);

  localparam int unsigned BankBits = Cfg.BankBits;
  localparam logic [MaxSetBits-1:0] SetMask = MaxSetBits'((1 << Cfg.SetBits) - 1);

  // S1: identity forwarding and the ways to clear
  logic                          s1_valid_q;
  logic         [MaxSetBits-1:0] s1_set_q;
  logic                          s1_partition_q;
  logic         [NumDomains-1:0] s1_domains_q;
  logic                          s1_copy;
  logic         [  BankBits-1:0] s1_bank;
  hlv_meta_t    [   NumWays-1:0] s1_array;
  hlv_meta_t    [   NumWays-1:0] s1_word;
  hlv_line_id_t [   NumWays-1:0] s1_id;
  logic         [   NumWays-1:0] s1_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_set_q <= '0;
      s1_partition_q <= 1'b0;
      s1_domains_q <= '0;
    end else begin
      // Load the request whenever it is offered, so that the late grant drives
      // only the valid bit. S1 uses the fields only while valid.
      s1_valid_q <= issue_i;
      if (walk_i.valid) begin
        s1_set_q <= walk_i.set;
        s1_partition_q <= walk_i.partition;
        s1_domains_q <= walk_i.domains;
      end
    end
  end

  assign s1_copy = s1_set_q[0];
  assign s1_bank = s1_set_q[BankBits-1:0];

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s1_array[way] = meta_rd_data_i[s1_copy][{s1_bank, 1'(way/WaysPerHalf)}][way%WaysPerHalf];
    end
  end

  hlv_train_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .set_i    (s1_set_q),
      .halves_i (2'b11),
      .array_i  (s1_array),
      .landed_i (landed_meta_i),
      .landing_i(landing_meta_i),
      .pending_i(pending_i),
      .word_o   (s1_word),
      .id_o     (s1_id)
  );

  // Clear lines of the walked domains and, for a partition walk, lines outside their half
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s1_clear[way] = s1_valid_q && s1_id[way].valid && (s1_domains_q[s1_id[way].domain] ||
          (s1_partition_q && (s1_id[way].owner != 1'(way / WaysPerHalf))));
    end
  end

  // S2: line forwarding and the cleared words
  logic                            s2_valid_q;
  logic      [MaxSetBits-1:0]      s2_set_q;
  logic      [   NumWays-1:0]      s2_clear_q;
  hlv_meta_t [   NumWays-1:0]      s2_word_q;
  hlv_meta_t [   NumWays-1:0]      s2_word;
  logic      [NumThreads-1:0][2:0] s2_sub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_set_q   <= '0;
      s2_clear_q <= '0;
      s2_word_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_clear_q <= s1_clear;
      if (s1_valid_q) begin
        s2_set_q  <= s1_set_q;
        s2_word_q <= s1_word;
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

  // Take the writes landing in this cycle and count the cleared lines per owner
  always_comb begin
    s2_sub = '0;
    for (int way = 0; way < NumWays; way++) begin
      s2_word[way] = hlv_meta_forward(s2_word_q[way], s2_set_q, SetMask, 2'(way), landing_meta_i);
      if (s2_clear_q[way]) begin
        s2_sub[s2_word[way].owner] = s2_sub[s2_word[way].owner] + 1'b1;
      end
    end
  end

  // S3: table write, S4: the write seen by younger operations
  logic                                        s3_valid_q;
  hlv_train_meta_write_t                       s3_meta_q;
  logic                  [NumThreads-1:0][2:0] s3_sub_q;
  hlv_train_meta_write_t                       s4_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_meta_q  <= '0;
      s3_sub_q   <= '0;
      s4_meta_q  <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_meta_q.set <= s2_set_q;
      s3_meta_q.en <= s2_clear_q;
      for (int way = 0; way < NumWays; way++) begin
        s3_meta_q.meta[way] <= s2_word[way];
        s3_meta_q.meta[way].valid <= 1'b0;
      end
      s3_sub_q  <= s2_sub;
      s4_meta_q <= s3_meta_q;
    end
  end

  assign landing_meta_o = s3_meta_q;
  assign landed_meta_o = s4_meta_q;
  assign occupancy_sub_o = s3_sub_q;
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q;

  // Assertions
`ifndef SYNTHESIS
  a_walk_clears_valid_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> (s2_clear_q & ~{s2_word[3].valid, s2_word[2].valid, s2_word[1].valid,
                                     s2_word[0].valid}) == '0);

  a_walk_clear_needs_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_clear_q != '0 |-> s2_valid_q);
`endif

endmodule
