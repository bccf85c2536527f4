// Prediction isolation proof

module hlv_formal_isolation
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
    input hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_data_i,
    input hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write_i
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;

  // Units under proof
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
  logic [NumLookupPorts-1:0] conf_predict;
  logic [NumLookupPorts-1:0][ValueBits-1:0] conf_value;
  hlv_lookup_event_t [NumLookupPorts-1:0] lookup_event;
  logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0][CounterRowBits-1:0] counter_rd_row;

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
      .conf_predict_i   (conf_predict),
      .conf_value_i     (conf_value),
      .lookup_event_o   (lookup_event)
  );

  hlv_conf #(
      .Cfg(Cfg)
  ) u_conf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .conf_req_i       (conf_req),
      .conf_values_i    (conf_values),
      .conf_predict_o   (conf_predict),
      .conf_value_o     (conf_value),
      .counter_rd_en_o  (counter_rd_en),
      .counter_rd_row_o (counter_rd_row),
      .counter_rd_data_i(counter_rd_data_i),
      .counter_write_i  (counter_write_i)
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

  // Remember the lane grants for the value reads of S1
  logic [NumLanes-1:0] lane_grant_q;
  logic [NumLanes-1:0] lane_ride_q;
  logic [NumLanes-1:0] lane_read_q;
  logic [NumLanes-1:0][1:0] lane_halves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_grant_q  <= '0;
      lane_ride_q   <= '0;
      lane_read_q   <= '0;
      lane_halves_q <= '0;
    end else begin
      lane_grant_q <= lane_grant;
      lane_ride_q  <= lane_ride;
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_read_q[lane]   <= lane_req_i[lane].read;
        lane_halves_q[lane] <= lane_req_i[lane].halves;
      end
    end
  end

  // Constrain the training unit and the VPQ as their own assertions state
  always_comb begin
    if (rst_ni) begin
      for (int lane = 0; lane < NumThreads; lane++) begin
        assume (!lane_req_i[lane].valid || lane_req_i[lane].copy == 1'(lane));
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        assume (!lane_value_read_i[lane].valid ||
                (lane_grant_q[lane] && lane_read_q[lane] && !lane_ride_q[lane] &&
                 lane_halves_q[lane][lane_value_read_i[lane].half]));
      end
      assume (!lane_value_read_i[WalkLane].valid);
      for (int port = 0; port < NumLookupPorts; port++) begin
        assume (!vpq_grant_i[port] || vpq_alloc[port].valid);
      end
    end
  end

  // Follow every lookup with its own view of the line it may use
  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_port
    logic [SetBits-1:0] set_c0;
    bank_t bank_c0;
    row_t row_c0;
    logic thread_c0;
    logic [1:0] read_c0;
    logic [NumWays-1:0] forward_c0;
    hlv_meta_t [NumWays-1:0] forward_meta_c0;

    // Hash the request and note its reads and the writes landing with them
    always_comb begin
      set_c0 = lookup_req_i[port].pc[SetBits:1];
      bank_c0 = set_c0[BankBits-1:0];
      row_c0 = set_c0[SetBits-1:BankBits];
      thread_c0 = lookup_req_i[port].thread;
      for (int half = 0; half < 2; half++) begin
        read_c0[half] = meta_rd_en[thread_c0][{bank_c0, 1'(half)}] &&
            meta_rd_row[thread_c0][{bank_c0, 1'(half)}] == row_c0;
      end
      for (int way = 0; way < NumWays; way++) begin
        forward_c0[way] = table_write_i[{bank_c0, 1'(way >> 1)}].meta_en[way&1] &&
            table_write_i[{bank_c0, 1'(way >> 1)}].row == MaxRowBits'(row_c0);
        forward_meta_c0[way] = table_write_i[{bank_c0, 1'(way>>1)}].meta[way&1];
      end
    end

    logic valid_c1_q;
    logic thread_c1_q;
    logic [DomainBits-1:0] domain_c1_q;
    logic [TagBits-1:0] tag_c1_q;
    bank_t bank_c1_q;
    row_t row_c1_q;
    logic [RobIdBits-1:0] rob_id_c1_q;
    logic [1:0] read_c1_q;
    logic [NumWays-1:0] forward_c1_q;
    hlv_meta_t [NumWays-1:0] forward_meta_c1_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_c1_q <= 1'b0;
      end else begin
        valid_c1_q <= lookup_req_i[port].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      thread_c1_q <= thread_c0;
      domain_c1_q <= lookup_req_i[port].domain;
      tag_c1_q <= hlv_tag_fold(lookup_req_i[port].pc, SetBits);
      bank_c1_q <= bank_c0;
      row_c1_q <= row_c0;
      rob_id_c1_q <= lookup_req_i[port].rob_id;
      read_c1_q <= read_c0;
      forward_c1_q <= forward_c0;
      forward_meta_c1_q <= forward_meta_c0;
    end

    // Build the snapshot, find the lines of the requester's context and note the value reads
    hlv_meta_t [NumWays-1:0] snapshot_c1;
    logic [NumWays-1:0] own_line_c1;
    logic [NumWays-1:0] value_read_c1;
    logic [NumWays-1:0] value_forward_c1;
    hlv_values_t [NumWays-1:0] value_forward_data_c1;

    always_comb begin
      for (int way = 0; way < NumWays; way++) begin
        hlv_hb_write_t write;
        logic [BankBits:0] half_bank;
        half_bank = {bank_c1_q, 1'(way >> 1)};
        write = table_write_i[half_bank];
        snapshot_c1[way] = meta_rd_data_i[thread_c1_q][half_bank][way&1];
        if (forward_c1_q[way]) begin
          snapshot_c1[way] = forward_meta_c1_q[way];
        end
        if (write.meta_en[way&1] && write.row == MaxRowBits'(row_c1_q)) begin
          snapshot_c1[way] = write.meta[way&1];
        end
        own_line_c1[way] = read_c1_q[way>>1] && snapshot_c1[way].valid &&
            snapshot_c1[way].owner == thread_c1_q && snapshot_c1[way].domain == domain_c1_q &&
            snapshot_c1[way].tag == tag_c1_q;
        value_read_c1[way] = value_rd_en[thread_c1_q][half_bank] &&
            value_rd_row[thread_c1_q][half_bank] == {row_c1_q, 1'(way & 1)};
        value_forward_c1[way] = write.value_en && write.row == MaxRowBits'(row_c1_q) &&
            write.value_way == 1'(way & 1);
        value_forward_data_c1[way] = write.values;
      end
    end

    // Hold at most one line of a context and tag per set, as the table keeps it
    logic [NumWays-1:0] context_line_c1;

    always_comb begin
      for (int way = 0; way < NumWays; way++) begin
        context_line_c1[way] = snapshot_c1[way].valid && snapshot_c1[way].owner == thread_c1_q &&
            snapshot_c1[way].domain == domain_c1_q && snapshot_c1[way].tag == tag_c1_q;
      end
      if (rst_ni) begin
        assume ((context_line_c1 & (context_line_c1 - 1'b1)) == '0);
      end
    end

    logic valid_c2_q;
    logic thread_c2_q;
    bank_t bank_c2_q;
    logic [RobIdBits-1:0] rob_id_c2_q;
    logic [NumWays-1:0] own_line_c2_q;
    logic [NumWays-1:0] value_read_c2_q;
    logic [NumWays-1:0] value_forward_c2_q;
    hlv_values_t [NumWays-1:0] value_forward_data_c2_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_c2_q <= 1'b0;
      end else begin
        valid_c2_q <= valid_c1_q;
      end
    end

    always_ff @(posedge clk_i) begin
      thread_c2_q <= thread_c1_q;
      bank_c2_q <= bank_c1_q;
      rob_id_c2_q <= rob_id_c1_q;
      own_line_c2_q <= own_line_c1;
      value_read_c2_q <= value_read_c1;
      value_forward_c2_q <= value_forward_c1;
      value_forward_data_c2_q <= value_forward_data_c1;
    end

    // Accept the predicted value only from a slot of an own line
    logic [NumWays-1:0] source_c2;
    logic own_value_c2;

    always_comb begin
      for (int way = 0; way < NumWays; way++) begin
        hlv_values_t word;
        logic in_word;
        word = value_forward_c2_q[way] ? value_forward_data_c2_q[way] :
            value_rd_data_i[thread_c2_q][{bank_c2_q, 1'(way >> 1)}];
        in_word = 1'b0;
        for (int slot = 0; slot < NumSlots; slot++) begin
          in_word |= word[slot] == conf_value[port];
        end
        source_c2[way] = own_line_c2_q[way] &&
            (value_forward_c2_q[way] || value_read_c2_q[way]) && in_word;
      end
      own_value_c2 = |source_c2;
    end

    logic valid_c3_q;
    logic [RobIdBits-1:0] rob_id_c3_q;
    logic own_line_c3_q;
    logic own_value_c3_q;
    logic [ValueBits-1:0] value_c3_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_c3_q <= 1'b0;
      end else begin
        valid_c3_q <= valid_c2_q;
      end
    end

    always_ff @(posedge clk_i) begin
      rob_id_c3_q <= rob_id_c2_q;
      own_line_c3_q <= |own_line_c2_q;
      own_value_c3_q <= own_value_c2;
      value_c3_q <= conf_value[port];
    end

    // Predictions come from a line of the requester's thread and domain
    a_result_own_line :
    assert property (@(posedge clk_i) !rst_ni ||
        !(vpq_result[port].valid && vpq_result[port].result.predicted) ||
        (valid_c2_q && (|own_line_c2_q)));

    a_result_own_value :
    assert property (@(posedge clk_i) !rst_ni ||
        !(vpq_result[port].valid && vpq_result[port].result.predicted) ||
        (own_value_c2 && vpq_result[port].result.value == conf_value[port]));

    a_response_own_line :
    assert property (@(posedge clk_i) !rst_ni ||
        !(lookup_rsp[port].valid && lookup_rsp[port].predicted) ||
        (valid_c3_q && lookup_rsp[port].rob_id == rob_id_c3_q && own_line_c3_q));

    c_predicted :
    cover property (@(posedge clk_i) rst_ni && lookup_rsp[port].valid && lookup_rsp[port].predicted);

    a_response_own_value :
    assert property (@(posedge clk_i) !rst_ni ||
        !(lookup_rsp[port].valid && lookup_rsp[port].predicted) ||
        (own_value_c3_q && lookup_rsp[port].value == value_c3_q));
  end

endmodule
