// Urgent training grant proof

module hlv_formal_arbiter
  import hlv_pkg::*;
#(
    localparam hlv_cfg_t Cfg = HlvCfgFormal,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned RowBits = hlv_row_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_lookup_req_t [NumLookupPorts-1:0] lookup_req_i,
    input hlv_flush_req_t [NumThreads-1:0] flush_req_i,
    input hlv_mode_t mode_i,
    input logic init_busy_i,
    input logic [NumDomains-1:0] suppress_i,
    input logic [NumLookupPorts-1:0] vpq_grant_i,
    input logic [NumLookupPorts-1:0][VpqIdxBits-1:0] vpq_idx_i,
    input hlv_lane_req_t [NumLanes-1:0] lane_req_i,
    input hlv_lane_value_read_t [NumLanes-1:0] lane_value_read_i,
    input hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_i,
    input hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data_i,
    input hlv_hb_write_t [NumHalfBanks-1:0] table_write_i,
    input logic [NumLookupPorts-1:0] conf_predict_i,
    input logic [NumLookupPorts-1:0][ValueBits-1:0] conf_value_i
);

  localparam int unsigned WalkWaitBits = $clog2(Cfg.WalkWait + 1);
  // An urgent update loses at most to an urgent walk operation and once to the other thread
  localparam int unsigned UrgentDenials = 2;

  // Unit under proof
  hlv_lookup_rsp_t [NumLookupPorts-1:0] lookup_rsp;
  hlv_vpq_alloc_t [NumLookupPorts-1:0] vpq_alloc;
  hlv_vpq_result_t [NumLookupPorts-1:0] vpq_result;
  logic [NumLanes-1:0] lane_grant;
  logic [NumLanes-1:0] lane_ride;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] meta_rd_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits:0] value_rd_row;
  hlv_conf_req_t [NumLookupPorts-1:0] conf_req;
  hlv_values_t [NumLookupPorts-1:0] conf_values;
  hlv_lookup_event_t [NumLookupPorts-1:0] lookup_event;

  hlv_lookup #(
      .Cfg(Cfg)
  ) u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_req_i     (lookup_req_i),
      .lookup_rsp_o     (lookup_rsp),
      .flush_req_i      (flush_req_i),
      .mode_i           (mode_i),
      .init_busy_i      (init_busy_i),
      .suppress_i       (suppress_i),
      .vpq_alloc_o      (vpq_alloc),
      .vpq_grant_i      (vpq_grant_i),
      .vpq_idx_i        (vpq_idx_i),
      .vpq_result_o     (vpq_result),
      .lane_req_i       (lane_req_i),
      .lane_grant_o     (lane_grant),
      .lane_ride_o      (lane_ride),
      .lane_value_read_i(lane_value_read_i),
      .meta_rd_en_o     (meta_rd_en),
      .meta_rd_row_o    (meta_rd_row),
      .meta_rd_data_i   (meta_rd_data_i),
      .value_rd_en_o    (value_rd_en),
      .value_rd_row_o   (value_rd_row),
      .value_rd_data_i  (value_rd_data_i),
      .table_write_i    (table_write_i),
      .conf_req_o       (conf_req),
      .conf_values_o    (conf_values),
      .conf_predict_i   (conf_predict_i),
      .conf_value_i     (conf_value_i),
      .lookup_event_o   (lookup_event)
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

  // Count the cycles the walk operation waits, as the training unit does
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

  // Let a thread lane read its own copy, and the walk become urgent only after its wait
  always_comb begin
    if (rst_ni) begin
      for (int lane = 0; lane < NumThreads; lane++) begin
        assume (!lane_req_i[lane].valid || lane_req_i[lane].copy == 1'(lane));
      end
      assume (!lane_req_i[WalkLane].urgent ||
              (lane_req_i[WalkLane].valid && 32'(walk_wait_q) >= Cfg.WalkWait));
    end
  end

  // Count the cycles an urgent update of each thread is refused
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

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    a_urgent_granted :
    assert property (@(posedge clk_i) !rst_ni || 32'(denied_q[thread]) <= UrgentDenials);

    c_urgent_denied_twice :
    cover property (@(posedge clk_i) rst_ni && 32'(denied_q[thread]) == UrgentDenials);
  end

endmodule
