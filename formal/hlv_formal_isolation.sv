// Prediction isolation proof

module hlv_formal_isolation
  import hlv_pkg::*;
  import hlv_train_pkg::*;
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
    input hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_free_i,
    input hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data_i,
    input hlv_line_write_t [NumReadCopies-1:0] line_write_i,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] line_meta_en_i,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0] line_value_en_i,
    input hlv_line_change_t [NumLanes-1:0] line_change_i,
    input logic partition_clear_i,
    input hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_data_i,
    input hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write_i
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned NumSets = 1 << SetBits;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [SetBits-1:0] set_t;

  // Units under proof
  hlv_lookup_rsp_t [NumLookupPorts-1:0] lookup_rsp;
  hlv_vpq_alloc_t [NumLookupPorts-1:0] vpq_alloc;
  hlv_vpq_result_t [NumLookupPorts-1:0] vpq_result;
  logic [NumLanes-1:0] lane_grant;
  logic [NumLanes-1:0] lane_ride;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] meta_rd_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row;
  hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits:0] value_rd_row;
  logic [NumLookupPorts-1:0][MaxSetBits-1:0] flags_set;
  hlv_line_flags_t [NumLookupPorts-1:0] flags;
  hlv_conf_req_t [NumLookupPorts-1:0] conf_req;
  logic [NumLookupPorts-1:0] conf_predict;
  logic [NumLookupPorts-1:0][SlotBits-1:0] conf_slot;
  hlv_lookup_event_t [NumLookupPorts-1:0] lookup_event;
  logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0][CounterRowBits-1:0] counter_rd_row;
  hlv_line_flags_t [NumLanes-1:0] lane_flags;
  hlv_victim_rsp_t [NumThreads-1:0] victim_rsp;
  logic [NumThreads-1:0][$clog2(NumWays * NumSets + 1)-1:0] occupancy;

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
      .meta_rd_data_i   (meta_rd_data),
      .value_rd_en_o    (value_rd_en),
      .value_rd_row_o   (value_rd_row),
      .value_rd_data_i  (value_rd_data_i),
      .line_write_i     (line_write_i),
      .line_meta_en_i   (line_meta_en_i),
      .line_value_en_i  (line_value_en_i),
      .flags_set_o      (flags_set),
      .flags_i          (flags),
      .conf_req_o       (conf_req),
      .conf_predict_i   (conf_predict),
      .conf_slot_i      (conf_slot),
      .lookup_event_o   (lookup_event)
  );

  hlv_conf #(
      .Cfg(Cfg)
  ) u_conf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .conf_req_i       (conf_req),
      .conf_predict_o   (conf_predict),
      .conf_slot_o      (conf_slot),
      .counter_rd_en_o  (counter_rd_en),
      .counter_rd_row_o (counter_rd_row),
      .counter_rd_data_i(counter_rd_data_i),
      .counter_write_i  (counter_write_i)
  );

  // Keep the line flops in hlv_alloc, changed by the lanes' free flop changes
  hlv_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_flags_set_i(flags_set),
      .lookup_flags_o    (flags),
      .lane_flags_set_i  ('0),
      .lane_flags_o      (lane_flags),
      .line_change_i     (line_change_i),
      .partition_clear_i (partition_clear_i),
      .victim_req_i      ('0),
      .victim_rsp_o      (victim_rsp),
      .nru_touch_i       ('0),
      .occupancy_o       (occupancy)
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

  // Check for at most one bit set, which Yosys cannot do with $onehot0
  function automatic logic at_most_one(logic [15:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Constrain the training unit and the VPQ as the line uniqueness and VPQ
  // proofs show of them
  always_comb begin
    if (rst_ni) begin
      for (int lane = 0; lane < NumThreads; lane++) begin
        assume (!lane_req_i[lane].valid || lane_req_i[lane].copy == 1'(lane));
        assume (!line_change_i[lane].allocate || line_change_i[lane].clear == '0);
      end
      assume (!line_change_i[WalkLane].allocate);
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

  // Watch one set, chosen freely at the start. Every set is read and written
  // alike, so the property holds for the lookups of every set when it holds
  // for those of any one of them.
  set_t watch_set_q;

  always_ff @(posedge clk_i) begin
    watch_set_q <= watch_set_q;
  end

  // Model the identity fields of the watched set in both copies
  hlv_line_id_t [NumReadCopies-1:0][NumWays-1:0] line_id_q;
  hlv_line_id_t [NumReadCopies-1:0][NumWays-1:0] line_id_d;

  always_comb begin
    line_id_d = line_id_q;
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        for (int way = 0; way < WaysPerHalf; way++) begin
          if (line_meta_en_i[copy][half_bank][way] &&
              {row_t'(line_write_i[copy].row), bank_t'(half_bank / 2)} == watch_set_q) begin
            line_id_d[copy][(half_bank%2)*WaysPerHalf+way] = hlv_line_id(line_write_i[copy].meta);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    line_id_q <= line_id_d;
  end

  // Serve the meta reads a cycle later. A read of another set, of a row
  // written at the same edge and the fields other than the identity return
  // free data.
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] read_en_q;
  row_t [NumReadCopies-1:0][NumHalfBanks-1:0] read_row_q;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] collide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_en_q  <= '0;
      read_row_q <= '0;
      collide_q  <= '0;
    end else begin
      read_en_q  <= meta_rd_en;
      read_row_q <= meta_rd_row;
      for (int copy = 0; copy < NumReadCopies; copy++) begin
        for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
          for (int way = 0; way < WaysPerHalf; way++) begin
            collide_q[copy][half_bank][way] <= line_meta_en_i[copy][half_bank][way] &&
                row_t'(line_write_i[copy].row) == meta_rd_row[copy][half_bank];
          end
        end
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        for (int way = 0; way < WaysPerHalf; way++) begin
          hlv_line_id_t id;
          meta_rd_data[copy][half_bank][way] = meta_free_i[copy][half_bank][way];
          if (read_en_q[copy][half_bank] && !collide_q[copy][half_bank][way] &&
              {read_row_q[copy][half_bank], bank_t'(half_bank / 2)} == watch_set_q) begin
            id = line_id_q[copy][(half_bank%2)*WaysPerHalf+way];
            meta_rd_data[copy][half_bank][way].domain = id.domain;
            meta_rd_data[copy][half_bank][way].tag = id.tag;
            meta_rd_data[copy][half_bank][way].gen = id.gen;
          end
        end
      end
    end
  end

  // Keep one line per thread, domain and tag in the watched set, as the line
  // uniqueness proof shows of the training unit. The lookups of a cycle see
  // the lines as written at its end, so the rule holds before and after the
  // writes.
  function automatic logic has_duplicate(logic [NumWays-1:0] valid, logic [NumWays-1:0] owner,
                                         hlv_line_id_t [NumReadCopies-1:0][NumWays-1:0] line_id);
    logic found;
    found = 1'b0;
    for (int first = 0; first < NumWays; first++) begin
      for (int second = first + 1; second < NumWays; second++) begin
        hlv_line_id_t first_id;
        hlv_line_id_t second_id;
        first_id  = line_id[owner[first]][first];
        second_id = line_id[owner[second]][second];
        if (valid[first] && valid[second] && owner[first] == owner[second] &&
            first_id.domain == second_id.domain && first_id.tag == second_id.tag) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  always_comb begin
    if (rst_ni) begin
      assume (!has_duplicate(
          u_alloc.valid_q[watch_set_q], u_alloc.owner_q[watch_set_q], line_id_q
      ));
      assume (!has_duplicate(
          u_alloc.valid_d[watch_set_q], u_alloc.owner_d[watch_set_q], line_id_d
      ));
    end
  end

  // Follow every lookup of the watched set with the lines of its context at
  // the end of C1
  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_port
    set_t set_c0;
    logic thread_c0;
    logic [1:0] read_c0;

    // Hash the request and note the halves its meta reads cover
    always_comb begin
      set_c0 = lookup_req_i[port].pc[SetBits:1];
      thread_c0 = lookup_req_i[port].thread;
      for (int half = 0; half < 2; half++) begin
        read_c0[half] = (mode_i.sharing == SharingShared || 1'(half) == thread_c0) &&
            meta_rd_en[thread_c0][{bank_t'(set_c0), 1'(half)}] &&
            meta_rd_row[thread_c0][{bank_t'(set_c0), 1'(half)}] == row_t'(set_c0 >> BankBits);
      end
    end

    logic valid_c1_q;
    logic thread_c1_q;
    logic [DomainBits-1:0] domain_c1_q;
    logic [TagBits-1:0] tag_c1_q;
    set_t set_c1_q;
    logic [RobIdBits-1:0] rob_id_c1_q;
    logic [1:0] read_c1_q;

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
      set_c1_q <= set_c0;
      rob_id_c1_q <= lookup_req_i[port].rob_id;
      read_c1_q <= read_c0;
    end

    // Find the ways holding the requester's line once the writes of C1 land,
    // and note the value reads and writes of their rows
    bank_t bank_c1;
    row_t row_c1;
    logic [NumWays-1:0] own_line_c1;
    logic [NumWays-1:0] value_read_c1;
    logic [NumWays-1:0] value_forward_c1;
    hlv_values_t [NumWays-1:0] value_forward_data_c1;

    always_comb begin
      bank_c1 = bank_t'(set_c1_q);
      row_c1  = row_t'(set_c1_q >> BankBits);
      for (int way = 0; way < NumWays; way++) begin
        hlv_line_write_t write;
        hlv_line_id_t id;
        logic [BankBits:0] half_bank;
        half_bank = {bank_c1, 1'(way >> 1)};
        write = line_write_i[thread_c1_q];
        id = line_id_d[thread_c1_q][way];
        own_line_c1[way] = read_c1_q[way>>1] && u_alloc.valid_d[watch_set_q][way] &&
            u_alloc.owner_d[watch_set_q][way] == thread_c1_q && id.domain == domain_c1_q &&
            id.tag == tag_c1_q;
        value_read_c1[way] = value_rd_en[thread_c1_q][half_bank] &&
            value_rd_row[thread_c1_q][half_bank] == {row_c1, 1'(way & 1)};
        value_forward_c1[way] = line_value_en_i[thread_c1_q][half_bank] &&
            row_t'(write.row) == row_c1 && write.value_way == 1'(way & 1);
        value_forward_data_c1[way] = write.values;
      end
    end

    // The lookup matches exactly the requester's line
    logic watched_c1;

    assign watched_c1 = set_c1_q == watch_set_q;

    a_one_match :
    assert property (@(posedge clk_i) !rst_ni || !watched_c1 ||
        !u_lookup.ctrl_c1_q[port].granted || at_most_one(
        16'(u_lookup.match_c1[port])
    ));

    a_match_own_line :
    assert property (@(posedge clk_i) !rst_ni || !watched_c1 ||
        !u_lookup.ctrl_c1_q[port].granted || u_lookup.match_c1[port] == own_line_c1);

    logic valid_c2_q;
    logic watched_c2_q;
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
      watched_c2_q <= watched_c1;
      thread_c2_q <= thread_c1_q;
      bank_c2_q <= bank_c1;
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
          in_word |= word[slot] == vpq_result[port].result.value;
        end
        source_c2[way] = own_line_c2_q[way] &&
            (value_forward_c2_q[way] || value_read_c2_q[way]) && in_word;
      end
      own_value_c2 = |source_c2;
    end

    logic valid_c3_q;
    logic watched_c3_q;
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
      watched_c3_q <= watched_c2_q;
      rob_id_c3_q <= rob_id_c2_q;
      own_line_c3_q <= |own_line_c2_q;
      own_value_c3_q <= own_value_c2;
      value_c3_q <= vpq_result[port].result.value;
    end

    // Predictions come from a line of the requester's thread and domain
    a_result_own_line :
    assert property (@(posedge clk_i) !rst_ni || !watched_c2_q ||
        !(vpq_result[port].valid && vpq_result[port].result.predicted) ||
        (valid_c2_q && (|own_line_c2_q)));

    a_result_own_value :
    assert property (@(posedge clk_i) !rst_ni || !watched_c2_q ||
        !(vpq_result[port].valid && vpq_result[port].result.predicted) || own_value_c2);

    a_response_own_line :
    assert property (@(posedge clk_i) !rst_ni || !watched_c3_q ||
        !(lookup_rsp[port].valid && lookup_rsp[port].predicted) ||
        (valid_c3_q && lookup_rsp[port].rob_id == rob_id_c3_q && own_line_c3_q));

    a_response_own_value :
    assert property (@(posedge clk_i) !rst_ni || !watched_c3_q ||
        !(lookup_rsp[port].valid && lookup_rsp[port].predicted) ||
        (own_value_c3_q && lookup_rsp[port].value == value_c3_q));

    // Note a line of the requested domain and tag held by the other thread
    logic other_line_c1;

    always_comb begin
      other_line_c1 = 1'b0;
      for (int way = 0; way < NumWays; way++) begin
        hlv_line_id_t id;
        id = line_id_d[!thread_c1_q][way];
        if (u_alloc.valid_d[watch_set_q][way] && u_alloc.owner_d[watch_set_q][way] != thread_c1_q &&
            id.domain == domain_c1_q && id.tag == tag_c1_q) begin
          other_line_c1 = 1'b1;
        end
      end
    end

    // Reach a prediction on every port, one from a line written in C1 and a hit
    // beside the other thread's line of the same domain and tag
    c_hit_beside_other_thread :
    cover property (@(posedge clk_i) rst_ni && watched_c1 && u_lookup.conf_req_o[port].valid &&
        other_line_c1);

    c_predicted :
    cover property (@(posedge clk_i) rst_ni && watched_c3_q && lookup_rsp[port].valid &&
        lookup_rsp[port].predicted);

    c_predicted_from_write :
    cover property (@(posedge clk_i) rst_ni && watched_c2_q && vpq_result[port].valid &&
        vpq_result[port].result.predicted && (|(own_line_c2_q & value_forward_c2_q)));
  end

endmodule
