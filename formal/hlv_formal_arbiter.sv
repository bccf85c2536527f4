// Urgent training grant proof

module hlv_formal_arbiter
  import hlv_pkg::*;
#(
    localparam hlv_cfg_t Cfg = HlvCfgFormal,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned RowBits = hlv_row_bits(Cfg),
    localparam int unsigned SetBits = Cfg.SetBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumLookupPorts-1:0] lookup_valid_i,
    input logic [NumLookupPorts-1:0] lookup_thread_i,
    input logic [NumLookupPorts-1:0][DomainBits-1:0] lookup_domain_i,
    input logic [NumLookupPorts-1:0][SetBits-1:0] lookup_set_i,
    input logic [NumLookupPorts-1:0][TagBits-1:0] lookup_tag_i,
    input hlv_sharing_e sharing_i,
    input hlv_lane_req_t [NumLanes-1:0] lane_req_i
);

  localparam int unsigned WalkWaitBits = $clog2(Cfg.WalkWait + 1);
  typedef logic [Cfg.BankBits-1:0] bank_t;
  // An urgent update loses only to an urgent walk operation, which is urgent
  // again only after waiting WalkWait cycles
  localparam int unsigned UrgentDenials = 1;

  // Unit under proof
  logic [NumLookupPorts-1:0][1:0] lookup_halves;
  logic [NumLookupPorts-1:0] lookup_grant;
  logic [NumLookupPorts-1:0] lookup_read;
  logic [NumLanes-1:0] lane_grant;
  logic [NumLanes-1:0] lane_ride;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] meta_rd_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row;

  // Give the lookups their halves as hlv_lookup does
  always_comb begin
    for (int port = 0; port < NumLookupPorts; port++) begin
      if (sharing_i == SharingShared) begin
        lookup_halves[port] = 2'b11;
      end else begin
        lookup_halves[port] = lookup_thread_i[port] ? 2'b10 : 2'b01;
      end
    end
  end

  hlv_lookup_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid_i),
      .lookup_thread_i(lookup_thread_i),
      .lookup_domain_i(lookup_domain_i),
      .lookup_set_i   (lookup_set_i),
      .lookup_tag_i   (lookup_tag_i),
      .lookup_halves_i(lookup_halves),
      .lane_req_i     (lane_req_i),
      .lookup_grant_o (lookup_grant),
      .lookup_read_o  (lookup_read),
      .lane_grant_o   (lane_grant),
      .lane_ride_o    (lane_ride),
      .meta_rd_en_o   (meta_rd_en),
      .meta_rd_row_o  (meta_rd_row)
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

  // Count the cycles the walk operation waits, as hlv_train does
  logic [WalkWaitBits-1:0] walk_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else if (lane_grant[WalkLane] || !lane_req_i[WalkLane].valid) begin
      walk_wait_q <= '0;
    end else if (32'(walk_wait_q) != Cfg.WalkWait) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end

  // Let a thread lane read its own copy, and the walk become urgent only after
  // its wait, which the training proof asserts of hlv_train
  always_comb begin
    if (rst_ni) begin
      for (int lane = 0; lane < NumThreads; lane++) begin
        assume (!lane_req_i[lane].valid || lane_req_i[lane].copy == 1'(lane));
      end
      assume (!lane_req_i[WalkLane].urgent ||
              (lane_req_i[WalkLane].valid && 32'(walk_wait_q) >= Cfg.WalkWait));
    end
  end

  // Count the cycles in a row that an urgent update of each thread is refused
  logic [NumThreads-1:0][1:0] denied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denied_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (lane_req_i[thread].valid && lane_req_i[thread].urgent && !lane_grant[thread]) begin
          denied_q[thread] <= (denied_q[thread] == 2'd3) ? 2'd3 : denied_q[thread] + 1'b1;
        end else begin
          denied_q[thread] <= '0;
        end
      end
    end
  end

  // Grant only requests, take a lookup's reads only with a read, and never
  // give a walk operation and a thread lane reading a half one bank, as the
  // line uniqueness and training proofs assume
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    a_grant_requested :
    assert property (@(posedge clk_i) !rst_ni || !lane_grant[lane] || lane_req_i[lane].valid);

    a_ride_reads :
    assert property (@(posedge clk_i) !rst_ni || !lane_ride[lane] ||
        (lane_grant[lane] && lane_req_i[lane].read && lane != WalkLane));
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    a_walk_alone_in_bank :
    assert property (@(posedge clk_i) !rst_ni ||
        !(lane_grant[WalkLane] && lane_req_i[WalkLane].valid && lane_grant[thread] &&
          lane_req_i[thread].read && lane_req_i[thread].halves != '0 &&
          bank_t'(lane_req_i[thread].bank) == bank_t'(lane_req_i[WalkLane].bank)));

    a_urgent_granted :
    assert property (@(posedge clk_i) !rst_ni || 32'(denied_q[thread]) <= UrgentDenials);

    c_urgent_denied :
    cover property (@(posedge clk_i) rst_ni && 32'(denied_q[thread]) == UrgentDenials);

    // Reach a grant right after a refusal, with the walk still requesting
    c_granted_after_denial :
    cover property (@(posedge clk_i) rst_ni && 32'(denied_q[thread]) == UrgentDenials &&
        lane_req_i[thread].urgent && lane_grant[thread] && lane_req_i[WalkLane].valid);
  end

endmodule
