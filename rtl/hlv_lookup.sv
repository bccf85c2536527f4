// Lookup pipeline and half-bank read arbiter

module hlv_lookup
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    parameter type lookup_req_t = hlv_lookup_req_t,
    parameter type lookup_rsp_t = hlv_lookup_rsp_t,
    parameter type flush_req_t = hlv_flush_req_t,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned RowBits = hlv_row_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input lookup_req_t [NumLookupPorts-1:0] lookup_req_i,
    output lookup_rsp_t [NumLookupPorts-1:0] lookup_rsp_o,
    input flush_req_t [NumThreads-1:0] flush_req_i,
    input hlv_mode_t mode_i,
    input logic init_busy_i,
    input logic [NumDomains-1:0] suppress_i,
    output hlv_vpq_alloc_t [NumLookupPorts-1:0] vpq_alloc_o,
    input logic [NumLookupPorts-1:0] vpq_grant_i,
    input logic [NumLookupPorts-1:0][VpqIdxBits-1:0] vpq_idx_i,
    output hlv_vpq_result_t [NumLookupPorts-1:0] vpq_result_o,
    input hlv_lane_req_t [NumLanes-1:0] lane_req_i,
    output logic [NumLanes-1:0] lane_grant_o,
    output logic [NumLanes-1:0] lane_ride_o,
    input hlv_lane_value_read_t [NumLanes-1:0] lane_value_read_i,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0] meta_rd_en_o,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row_o,
    input hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_i,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_en_o,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits:0] value_rd_row_o,
    input hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data_i,
    input hlv_hb_write_t [NumHalfBanks-1:0] table_write_i,
    output hlv_conf_req_t [NumLookupPorts-1:0] conf_req_o,
    output hlv_values_t [NumLookupPorts-1:0] conf_values_o,
    input logic [NumLookupPorts-1:0] conf_predict_i,
    input logic [NumLookupPorts-1:0][ValueBits-1:0] conf_value_i,
    output hlv_lookup_event_t [NumLookupPorts-1:0] lookup_event_o
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned NumReadPorts = NumReadCopies * NumHalfBanks;
  localparam int unsigned WayBits = $clog2(NumWays);

  typedef logic [NumReadPorts-1:0] read_mask_t;
  typedef logic [NumHalfBanks-1:0] write_mask_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;

  // Lookup fields carried from C0 to C1
  typedef struct packed {
    logic thread;
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
    bank_t bank;
    row_t row;
    logic [1:0] halves;
    logic [RobIdBits-1:0] rob_id;
    logic [VpqIdxBits-1:0] vpq_idx;
    logic last_value;
    hlv_profile_e profile;
  } c1_data_t;

  // Lookup fields carried from C1 to C2
  typedef struct packed {
    logic thread;
    logic [BankBits:0] half_bank;
    logic [RobIdBits-1:0] rob_id;
    logic [VpqIdxBits-1:0] vpq_idx;
    logic [WayBits-1:0] way;
    logic [GenBits-1:0] gen;
    hlv_values_t values;
  } c2_data_t;

  // Pipeline control of one lookup
  typedef struct packed {
    logic valid;
    logic admitted;
    logic granted;
    hlv_reason_e reason;
  } stage_ctrl_t;

  // Read ports of one copy and the given halves of a bank
  function automatic read_mask_t read_mask(logic copy, bank_t bank, logic [1:0] halves);
    read_mask_t mask;
    for (int unsigned c = 0; c < NumReadCopies; c++) begin
      for (int unsigned hb = 0; hb < NumHalfBanks; hb++) begin
        mask[c*NumHalfBanks+hb] = (c == 32'(copy)) && (bank_t'(hb >> 1) == bank) && halves[hb&1];
      end
    end
    return mask;
  endfunction

  // Write slots of the given halves of a bank
  function automatic write_mask_t write_mask(bank_t bank, logic [1:0] halves);
    write_mask_t mask;
    for (int unsigned hb = 0; hb < NumHalfBanks; hb++) begin
      mask[hb] = (bank_t'(hb >> 1) == bank) && halves[hb&1];
    end
    return mask;
  endfunction

  // The occupancy caps are for allocation only and not read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_caps;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_caps = ^mode_i.cap;

  // C0: hash, kill and admission

  logic        [NumLookupPorts-1:0][SetBits-1:0] set_c0;
  bank_t       [NumLookupPorts-1:0]              bank_c0;
  row_t        [NumLookupPorts-1:0]              row_c0;
  logic        [NumLookupPorts-1:0][TagBits-1:0] tag_c0;
  logic        [NumLookupPorts-1:0][        1:0] halves_c0;
  read_mask_t  [NumLookupPorts-1:0]              need_c0;
  logic        [NumLookupPorts-1:0]              live_c0;
  logic        [NumLookupPorts-1:0]              candidate_c0;
  logic        [NumLookupPorts-1:0]              request_c0;
  logic        [NumLookupPorts-1:0]              admitted_c0;
  hlv_reason_e [NumLookupPorts-1:0]              reason_c0;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      // Hash the PC
      set_c0[p] = lookup_req_i[p].pc[SetBits:1];
      bank_c0[p] = set_c0[p][BankBits-1:0];
      row_c0[p] = set_c0[p][SetBits-1:BankBits];
      tag_c0[p] = hlv_tag_fold(lookup_req_i[p].pc, SetBits);

      // Drop lookups squashed by a flush of their thread
      live_c0[p] = lookup_req_i[p].valid &&
          !(flush_req_i[lookup_req_i[p].thread].valid &&
            hlv_rob_squashed(lookup_req_i[p].rob_id, flush_req_i[lookup_req_i[p].thread].rob_id));

      // Arbitrate every enabled request. The flush, suppression and VPQ checks
      // stay off the arbiter, so a request can take a port and still fail them.
      candidate_c0[p] = lookup_req_i[p].valid && mode_i.enable && !init_busy_i;

      // Pick the reasons decided before admission
      if (!mode_i.enable) begin
        reason_c0[p] = ReasonOff;
      end else if (init_busy_i) begin
        reason_c0[p] = ReasonInit;
      end else if (suppress_i[lookup_req_i[p].domain]) begin
        reason_c0[p] = ReasonSuppressed;
      end else begin
        reason_c0[p] = ReasonNoVpq;
      end
      request_c0[p] = live_c0[p] && mode_i.enable && !init_busy_i &&
          !suppress_i[lookup_req_i[p].domain];
      admitted_c0[p] = request_c0[p] && vpq_grant_i[p];

      // Select the halves to read
      if (mode_i.sharing == SharingShared) begin
        halves_c0[p] = 2'b11;
      end else begin
        halves_c0[p] = lookup_req_i[p].thread ? 2'b10 : 2'b01;
      end
      need_c0[p] = read_mask(lookup_req_i[p].thread, bank_c0[p], halves_c0[p]);

      // Ask the VPQ for an entry
      vpq_alloc_o[p].valid = request_c0[p];
      vpq_alloc_o[p].thread = lookup_req_i[p].thread;
      vpq_alloc_o[p].rob_id = lookup_req_i[p].rob_id;
      vpq_alloc_o[p].domain = lookup_req_i[p].domain;
      vpq_alloc_o[p].set = MaxSetBits'(set_c0[p]);
      vpq_alloc_o[p].tag = tag_c0[p];
    end
  end

  // C0/S0: read port arbiter

  logic                                                 favourite_q;
  read_mask_t  [      NumLanes-1:0]                     lane_read_need;
  write_mask_t [      NumLanes-1:0]                     lane_write_need;
  logic        [NumLookupPorts-1:0][NumLookupPorts-1:0] identical;
  logic        [NumLookupPorts-1:0][NumLookupPorts-1:0] overlap;
  logic        [    NumThreads-1:0][NumLookupPorts-1:0] lane_matches;
  logic                                                 lanes_write_clash;
  read_mask_t                                           candidate_need;

  // Decode the ports and slots each lane needs
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_read_need[lane]  = '0;
      lane_write_need[lane] = '0;
      if (lane_req_i[lane].valid && lane_req_i[lane].read) begin
        lane_read_need[lane] = read_mask(lane_req_i[lane].copy, bank_t'(lane_req_i[lane].bank),
                                         lane_req_i[lane].halves);
      end
      if (lane_req_i[lane].valid) begin
        lane_write_need[lane] = write_mask(bank_t'(lane_req_i[lane].bank), lane_req_i[lane].halves);
      end
    end
    lanes_write_clash = |(lane_write_need[0] & lane_write_need[1]);
  end

  // Compare lookup pairs and collect the ports the candidates need
  always_comb begin
    candidate_need = '0;
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      for (int unsigned q = 0; q < NumLookupPorts; q++) begin
        identical[q][p] = lookup_req_i[q].thread == lookup_req_i[p].thread &&
            lookup_req_i[q].domain == lookup_req_i[p].domain && set_c0[q] == set_c0[p] &&
            tag_c0[q] == tag_c0[p];
        overlap[q][p] = |(need_c0[q] & need_c0[p]);
      end
      if (candidate_c0[p]) begin
        candidate_need |= need_c0[p];
      end
    end
  end

  // Compare every thread lane with every lookup of its thread. A match needs
  // exactly the lookup's ports and row.
  always_comb begin
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        lane_matches[lane][p] = lane_req_i[lane].valid && lane_req_i[lane].read &&
            lane_req_i[lane].copy == 1'(lane) && lookup_req_i[p].thread == 1'(lane) &&
            bank_t'(lane_req_i[lane].bank) == bank_c0[p] &&
            row_t'(lane_req_i[lane].row) == row_c0[p] &&
            (lane_req_i[lane].halves & ~halves_c0[p]) == '0 &&
            lane_req_i[lane].tag == tag_c0[p] &&
            lane_req_i[lane].domain == lookup_req_i[p].domain;
      end
    end
  end

  logic                             walk_urgent;
  read_mask_t                       walk_read_taken;
  write_mask_t                      walk_write_taken;
  logic        [NumLookupPorts-1:0] leader_alone_c0;
  logic        [NumLookupPorts-1:0] leader_behind_lane_c0;
  logic        [    NumThreads-1:0] lane_shares;
  logic        [    NumThreads-1:0] lane_high;
  logic        [    NumThreads-1:0] lane_high_free;
  logic        [    NumThreads-1:0] lane_high_grant;
  logic        [    NumThreads-1:0] lane_takes_reads;
  logic        [    NumThreads-1:0] lane_low;
  logic        [    NumThreads-1:0] lane_low_free;
  logic        [    NumThreads-1:0] lane_low_grant;
  logic        [      NumLanes-1:0] lane_grant;
  logic        [      NumLanes-1:0] lane_ride;
  logic        [      NumLanes-1:0] lane_read_grant;
  logic        [NumLookupPorts-1:0] leader_grant_c0;
  logic        [NumLookupPorts-1:0] group_grant_c0;
  read_mask_t                       lane_read_taken;
  write_mask_t                      lane_write_taken;
  logic                             walk_low_grant;
  read_mask_t                       read_taken;

  // Every request of a thread in one mode needs the same halves, so two of
  // its requests overlap exactly when they need the same ports. A leader is
  // therefore the lowest candidate of its ports, and every grant below is a
  // flat function of the requests rather than a chain in port order.
  always_comb begin
    // Grant an urgent walk operation
    walk_urgent = lane_req_i[WalkLane].valid && lane_req_i[WalkLane].urgent;
    walk_read_taken = walk_urgent ? lane_read_need[WalkLane] : '0;
    walk_write_taken = walk_urgent ? lane_write_need[WalkLane] : '0;

    // Find the lookup leaders, against the walk alone and against the walk and
    // their thread lane
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      leader_alone_c0[p] = candidate_c0[p] && !(|(need_c0[p] & walk_read_taken));
      for (int unsigned q = 0; q < p; q++) begin
        if (candidate_c0[q] && overlap[q][p]) begin
          leader_alone_c0[p] = 1'b0;
        end
      end
      leader_behind_lane_c0[p] = leader_alone_c0[p] &&
          !(|(need_c0[p] & lane_read_need[lookup_req_i[p].thread]));
    end

    // Offer the write slots to sharing and urgent thread lanes, favourite first
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_shares[lane] = |(lane_matches[lane] & leader_alone_c0);
      lane_high[lane] = lane_shares[lane] ||
          (lane_req_i[lane].valid && lane_req_i[lane].urgent &&
           !(|(lane_read_need[lane] & walk_read_taken)));
      lane_high_free[lane] = lane_high[lane] && !(|(lane_write_need[lane] & walk_write_taken));
    end
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_high_grant[lane] = lane_high_free[lane] &&
          !(favourite_q != 1'(lane) && lane_high_free[1-lane] && lanes_write_clash);
      lane_takes_reads[lane] = lane_high_grant[lane] && !lane_shares[lane];
    end

    // Settle the lookup grants of each thread
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (lane_takes_reads[lookup_req_i[p].thread]) begin
        leader_grant_c0[p] = leader_behind_lane_c0[p];
      end else begin
        leader_grant_c0[p] = leader_alone_c0[p];
      end
    end

    // Let a later member of a group join its leader's grant. It needs the same
    // ports, so it never wins them itself.
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      group_grant_c0[p] = leader_grant_c0[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (candidate_c0[p] && leader_grant_c0[q] && identical[q][p]) begin
          group_grant_c0[p] = 1'b1;
        end
      end
    end

    // Grant the thread lanes that neither share nor are urgent, favourite
    // first. They wait for every candidate that needs one of their ports,
    // which also covers a lookup they could share.
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_low[lane] = lane_req_i[lane].valid && !lane_req_i[lane].urgent &&
          !(|(lane_read_need[lane] & (walk_read_taken | candidate_need)));
      lane_low_free[lane] = lane_low[lane] && !(|(lane_write_need[lane] &
          (walk_write_taken | (lane_high_grant[1-lane] ? lane_write_need[1-lane] : '0))));
    end
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_low_grant[lane] = lane_low_free[lane] &&
          !(favourite_q != 1'(lane) && lane_low_free[1-lane] && lanes_write_clash);
    end

    // Collect the ports and slots taken by the thread lanes
    lane_read_taken  = '0;
    lane_write_taken = '0;
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      if (lane_takes_reads[lane] || lane_low_grant[lane]) begin
        lane_read_taken |= lane_read_need[lane];
      end
      if (lane_high_grant[lane] || lane_low_grant[lane]) begin
        lane_write_taken |= lane_write_need[lane];
      end
    end

    // Grant a walk operation that is not urgent. It waits for every candidate
    // lookup of its ports, as the thread lanes do.
    walk_low_grant = lane_req_i[WalkLane].valid && !lane_req_i[WalkLane].urgent &&
        !(|(lane_read_need[WalkLane] & (candidate_need | lane_read_taken))) &&
        !(|(lane_write_need[WalkLane] & lane_write_taken));

    // Merge the grants
    lane_grant = '0;
    lane_ride = '0;
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_grant[lane] = lane_high_grant[lane] || lane_low_grant[lane];
      lane_ride[lane]  = lane_high_grant[lane] && lane_shares[lane];
    end
    lane_grant[WalkLane] = walk_urgent || walk_low_grant;
    lane_read_grant = lane_grant & ~lane_ride;
  end

  // Collect every read port taken, for the enables
  always_comb begin
    read_taken = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_read_grant[lane]) begin
        read_taken |= lane_read_need[lane];
      end
    end
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_grant_c0[p]) begin
        read_taken |= need_c0[p];
      end
    end
  end

  assign lane_grant_o = lane_grant;
  assign lane_ride_o  = lane_ride;

  // Drive the meta read ports from their winners. A sharing lane reads on its
  // lookup's port and adds nothing here.
  always_comb begin
    for (int unsigned c = 0; c < NumReadCopies; c++) begin
      for (int unsigned hb = 0; hb < NumHalfBanks; hb++) begin
        meta_rd_en_o[c][hb]  = read_taken[c*NumHalfBanks+hb];
        meta_rd_row_o[c][hb] = '0;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (lane_read_grant[lane] && lane_read_need[lane][c*NumHalfBanks+hb]) begin
            meta_rd_row_o[c][hb] |= row_t'(lane_req_i[lane].row);
          end
        end
        for (int unsigned p = 0; p < NumLookupPorts; p++) begin
          if (leader_grant_c0[p] && need_c0[p][c*NumHalfBanks+hb]) begin
            meta_rd_row_o[c][hb] |= row_c0[p];
          end
        end
      end
    end
  end

  // Pass the favourite on when it wins against a requesting other thread
  logic [NumThreads-1:0] thread_grant;

  assign thread_grant = lane_grant[NumThreads-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      favourite_q <= 1'b0;
    end else if (lane_req_i[0].valid && lane_req_i[1].valid &&
                 thread_grant[favourite_q] && !thread_grant[!favourite_q]) begin
      favourite_q <= !favourite_q;
    end
  end

  // Remember where each lane issued, for its value read in S1
  logic  [NumLanes-1:0]      lane_issued_q;
  logic  [NumLanes-1:0]      lane_copy_q;
  bank_t [NumLanes-1:0]      lane_bank_q;
  logic  [NumLanes-1:0][1:0] lane_halves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_issued_q <= '0;
      lane_copy_q   <= '0;
      lane_bank_q   <= '0;
      lane_halves_q <= '0;
    end else begin
      lane_issued_q <= lane_grant;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        lane_copy_q[lane]   <= lane_req_i[lane].copy;
        lane_bank_q[lane]   <= bank_t'(lane_req_i[lane].bank);
        lane_halves_q[lane] <= lane_req_i[lane].halves;
      end
    end
  end

  // C0 to C1 registers

  hlv_hb_write_t [NumLookupPorts-1:0][1:0] half_write_c0;

  // Select the writes of the bank being read
  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        half_write_c0[p][half] = table_write_i[{bank_c0[p], 1'(half)}];
      end
    end
  end

  stage_ctrl_t [NumLookupPorts-1:0]              ctrl_c1_q;
  logic        [NumLookupPorts-1:0]              leader_c1_q;
  c1_data_t    [NumLookupPorts-1:0]              data_c1_q;
  logic        [NumLookupPorts-1:0][NumWays-1:0] meta_fwd_c1_q;
  hlv_meta_t   [NumLookupPorts-1:0][NumWays-1:0] meta_fwd_data_c1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_c1_q <= '0;
      leader_c1_q <= '0;
      meta_fwd_c1_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        ctrl_c1_q[p].valid <= live_c0[p];
        ctrl_c1_q[p].admitted <= admitted_c0[p];
        ctrl_c1_q[p].granted <= group_grant_c0[p];
        ctrl_c1_q[p].reason <= reason_c0[p];
        leader_c1_q[p] <= leader_grant_c0[p];

        // Register the table writes of C0 that hit the rows being read
        for (int unsigned way = 0; way < NumWays; way++) begin
          meta_fwd_c1_q[p][way] <= half_write_c0[p][way>>1].meta_en[way&1] &&
              half_write_c0[p][way>>1].row == MaxRowBits'(row_c0[p]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      data_c1_q[p].thread <= lookup_req_i[p].thread;
      data_c1_q[p].domain <= lookup_req_i[p].domain;
      data_c1_q[p].tag <= tag_c0[p];
      data_c1_q[p].bank <= bank_c0[p];
      data_c1_q[p].row <= row_c0[p];
      data_c1_q[p].halves <= halves_c0[p];
      data_c1_q[p].rob_id <= lookup_req_i[p].rob_id;
      data_c1_q[p].vpq_idx <= vpq_idx_i[p];
      data_c1_q[p].last_value <= mode_i.last_value;
      data_c1_q[p].profile <= mode_i.profile;
      for (int unsigned way = 0; way < NumWays; way++) begin
        meta_fwd_data_c1_q[p][way] <= half_write_c0[p][way>>1].meta[way&1];
      end
    end
  end

  // C1: snapshot, match and value read

  hlv_hb_write_t [NumLookupPorts-1:0][        1:0]                  half_write_c1;
  hlv_meta_t     [NumLookupPorts-1:0][        1:0][WaysPerHalf-1:0] half_read_c1;
  logic          [NumLookupPorts-1:0][ BankBits:0]                  hit_half_bank_c1;
  hlv_meta_t     [NumLookupPorts-1:0][NumWays-1:0]                  snapshot_c1;
  logic          [NumLookupPorts-1:0][NumWays-1:0]                  match_c1;
  logic          [NumLookupPorts-1:0][NumWays-1:0]                  value_fwd_way_c1;
  logic          [NumLookupPorts-1:0]                               hit_c1;
  logic          [NumLookupPorts-1:0][WayBits-1:0]                  hit_way_c1;
  hlv_meta_t     [NumLookupPorts-1:0]                               hit_meta_c1;
  logic          [NumLookupPorts-1:0]                               kill_c1;
  logic          [NumLookupPorts-1:0]                               value_fwd_c1;
  hlv_values_t   [NumLookupPorts-1:0]                               value_fwd_data_c1;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      hit_way_c1[p]  = '0;
      hit_meta_c1[p] = '0;
      for (int unsigned half = 0; half < 2; half++) begin
        half_write_c1[p][half] = table_write_i[{data_c1_q[p].bank, 1'(half)}];
        half_read_c1[p][half]  = meta_rd_data_i[data_c1_q[p].thread][{data_c1_q[p].bank, 1'(half)}];
      end
      for (int unsigned way = 0; way < NumWays; way++) begin
        // Build the snapshot: array, then the C0 write, then the C1 write
        snapshot_c1[p][way] = half_read_c1[p][way>>1][way&1];
        if (meta_fwd_c1_q[p][way]) begin
          snapshot_c1[p][way] = meta_fwd_data_c1_q[p][way];
        end
        if (half_write_c1[p][way>>1].meta_en[way&1] &&
            half_write_c1[p][way>>1].row == MaxRowBits'(data_c1_q[p].row)) begin
          snapshot_c1[p][way] = half_write_c1[p][way>>1].meta[way&1];
        end

        // Match thread, domain and tag in the ways read
        match_c1[p][way] = data_c1_q[p].halves[way>>1] && snapshot_c1[p][way].valid &&
            snapshot_c1[p][way].owner == data_c1_q[p].thread &&
            snapshot_c1[p][way].domain == data_c1_q[p].domain &&
            snapshot_c1[p][way].tag == data_c1_q[p].tag;

        // Flag a C1 value write of the same row and way
        value_fwd_way_c1[p][way] = half_write_c1[p][way>>1].value_en &&
            half_write_c1[p][way>>1].row == MaxRowBits'(data_c1_q[p].row) &&
            half_write_c1[p][way>>1].value_way == 1'(way & 1);

        if (match_c1[p][way]) begin
          hit_way_c1[p] |= WayBits'(way);
          hit_meta_c1[p] |= snapshot_c1[p][way];
        end
      end
      hit_c1[p] = ctrl_c1_q[p].granted && (|match_c1[p]);
      value_fwd_c1[p] = |(match_c1[p] & value_fwd_way_c1[p]);
      hit_half_bank_c1[p] = {data_c1_q[p].bank, hit_way_c1[p][1]};
      value_fwd_data_c1[p] = half_write_c1[p][hit_way_c1[p][1]].values;

      // Kill on a flush of the lookup's thread
      kill_c1[p] = flush_req_i[data_c1_q[p].thread].valid &&
          hlv_rob_squashed(data_c1_q[p].rob_id, flush_req_i[data_c1_q[p].thread].rob_id);

      // Hand the hit line to the confidence unit
      conf_req_o[p].valid = ctrl_c1_q[p].valid && ctrl_c1_q[p].admitted && hit_c1[p] && !kill_c1[p];
      conf_req_o[p].thread = data_c1_q[p].thread;
      conf_req_o[p].last_value = data_c1_q[p].last_value;
      conf_req_o[p].profile = data_c1_q[p].profile;
      conf_req_o[p].count_m1 = hit_meta_c1[p].count_m1;
      conf_req_o[p].hist = hit_meta_c1[p].hist;
    end
  end

  // Drive the value read ports won in the previous cycle. A group reads on its
  // leader's port only, and the read is not gated by a flush or by admission,
  // because other members of the group may survive them.
  logic [NumLanes-1:0][BankBits:0] lane_value_half_bank;

  always_comb begin
    value_rd_en_o  = '0;
    value_rd_row_o = '0;
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_c1_q[p] && hit_c1[p]) begin
        value_rd_en_o[data_c1_q[p].thread][hit_half_bank_c1[p]] = 1'b1;
        value_rd_row_o[data_c1_q[p].thread][hit_half_bank_c1[p]] = {
          data_c1_q[p].row, hit_way_c1[p][0]
        };
      end
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_value_half_bank[lane] = {lane_bank_q[lane], lane_value_read_i[lane].half};
      if (lane_issued_q[lane] && lane_value_read_i[lane].valid) begin
        value_rd_en_o[lane_copy_q[lane]][lane_value_half_bank[lane]] = 1'b1;
        value_rd_row_o[lane_copy_q[lane]][lane_value_half_bank[lane]] =
            lane_value_read_i[lane].row[RowBits:0];
      end
    end
  end

  // C1 to C2 registers

  stage_ctrl_t [NumLookupPorts-1:0] ctrl_c2_q;
  logic        [NumLookupPorts-1:0] hit_c2_q;
  logic        [NumLookupPorts-1:0] value_fwd_c2_q;
  c2_data_t    [NumLookupPorts-1:0] data_c2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_c2_q <= '0;
      hit_c2_q <= '0;
      value_fwd_c2_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        ctrl_c2_q[p].valid <= ctrl_c1_q[p].valid && !kill_c1[p];
        ctrl_c2_q[p].admitted <= ctrl_c1_q[p].admitted;
        ctrl_c2_q[p].granted <= ctrl_c1_q[p].granted;
        ctrl_c2_q[p].reason <= ctrl_c1_q[p].reason;
        hit_c2_q[p] <= hit_c1[p];
        value_fwd_c2_q[p] <= value_fwd_c1[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      data_c2_q[p].thread <= data_c1_q[p].thread;
      data_c2_q[p].half_bank <= hit_half_bank_c1[p];
      data_c2_q[p].rob_id <= data_c1_q[p].rob_id;
      data_c2_q[p].vpq_idx <= data_c1_q[p].vpq_idx;
      data_c2_q[p].way <= hit_way_c1[p];
      data_c2_q[p].gen <= hit_meta_c1[p].gen;
      data_c2_q[p].values <= value_fwd_data_c1[p];
    end
  end

  // C2: values, prediction, VPQ result and response

  logic        [NumLookupPorts-1:0] kill_c2;
  logic        [NumLookupPorts-1:0] predicted_c2;
  lookup_rsp_t [NumLookupPorts-1:0] rsp_c2;
  lookup_rsp_t [NumLookupPorts-1:0] rsp_q;
  logic        [NumLookupPorts-1:0] rsp_thread_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      // Take the C1 write over a colliding value read
      if (value_fwd_c2_q[p]) begin
        conf_values_o[p] = data_c2_q[p].values;
      end else begin
        conf_values_o[p] = value_rd_data_i[data_c2_q[p].thread][data_c2_q[p].half_bank];
      end

      kill_c2[p] = flush_req_i[data_c2_q[p].thread].valid &&
          hlv_rob_squashed(data_c2_q[p].rob_id, flush_req_i[data_c2_q[p].thread].rob_id);
      predicted_c2[p] = ctrl_c2_q[p].admitted && hit_c2_q[p] && conf_predict_i[p];

      // Record the outcome in the VPQ entry
      vpq_result_o[p].valid = ctrl_c2_q[p].valid && ctrl_c2_q[p].admitted && !kill_c2[p];
      vpq_result_o[p].idx = data_c2_q[p].vpq_idx;
      vpq_result_o[p].result.hit = hit_c2_q[p];
      vpq_result_o[p].result.way = data_c2_q[p].way;
      vpq_result_o[p].result.gen = data_c2_q[p].gen;
      vpq_result_o[p].result.predicted = predicted_c2[p];
      vpq_result_o[p].result.value = predicted_c2[p] ? conf_value_i[p] : '0;

      // Build the response
      rsp_c2[p] = '0;
      rsp_c2[p].valid = ctrl_c2_q[p].valid && !kill_c2[p];
      rsp_c2[p].predicted = predicted_c2[p];
      if (!ctrl_c2_q[p].admitted) begin
        rsp_c2[p].reason = ctrl_c2_q[p].reason;
      end else if (!ctrl_c2_q[p].granted) begin
        rsp_c2[p].reason = ReasonBankConflict;
      end else if (!hit_c2_q[p]) begin
        rsp_c2[p].reason = ReasonTagMiss;
      end else if (!conf_predict_i[p]) begin
        rsp_c2[p].reason = ReasonLowConf;
      end else begin
        rsp_c2[p].reason = ReasonPredicted;
      end
      rsp_c2[p].vpq_valid = ctrl_c2_q[p].admitted;
      rsp_c2[p].vpq_idx = ctrl_c2_q[p].admitted ? data_c2_q[p].vpq_idx : '0;
      rsp_c2[p].rob_id = data_c2_q[p].rob_id;
      rsp_c2[p].value = predicted_c2[p] ? conf_value_i[p] : '0;
      if (!rsp_c2[p].valid) begin
        rsp_c2[p] = '0;
      end
    end
  end

  // C3: response and event

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      rsp_thread_q <= '0;
    end else begin
      rsp_q <= rsp_c2;
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        rsp_thread_q[p] <= data_c2_q[p].thread && rsp_c2[p].valid;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      lookup_rsp_o[p] = rsp_q[p];
      lookup_event_o[p].valid = rsp_q[p].valid;
      lookup_event_o[p].thread = rsp_thread_q[p];
      lookup_event_o[p].reason = rsp_q[p].reason;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Reference pipeline of the requests that must be answered
  logic [NumLookupPorts-1:0][2:0] expect_valid_q;
  logic [NumLookupPorts-1:0][2:0] expect_thread_q;
  logic [NumLookupPorts-1:0][2:0][RobIdBits-1:0] expect_rob_id_q;
  logic [NumLookupPorts-1:0][1:0] expect_entry_q;
  logic [NumLookupPorts-1:0][1:0][VpqIdxBits-1:0] expect_idx_q;
  logic [NumLookupPorts-1:0] hit_line_valid_c2_q;
  logic [NumLookupPorts-1:0] hit_line_owner_c2_q;
  logic [NumLookupPorts-1:0][DomainBits-1:0] hit_line_domain_c2_q;
  logic [NumLookupPorts-1:0][DomainBits-1:0] domain_c2_q;

  function automatic logic squashed_by_flush(logic thread, logic [RobIdBits-1:0] rob_id);
    return flush_req_i[thread].valid && hlv_rob_squashed(rob_id, flush_req_i[thread].rob_id);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
      expect_thread_q <= '0;
      expect_rob_id_q <= '0;
      expect_entry_q <= '0;
      expect_idx_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        expect_valid_q[p][0] <= lookup_req_i[p].valid && !squashed_by_flush(
            lookup_req_i[p].thread, lookup_req_i[p].rob_id
        );
        expect_thread_q[p][0] <= lookup_req_i[p].thread;
        expect_rob_id_q[p][0] <= lookup_req_i[p].rob_id;
        expect_entry_q[p][0] <= vpq_alloc_o[p].valid && vpq_grant_i[p];
        expect_idx_q[p][0] <= vpq_idx_i[p];
        for (int unsigned stage = 1; stage < 3; stage++) begin
          expect_valid_q[p][stage] <= expect_valid_q[p][stage-1] && !squashed_by_flush(
              expect_thread_q[p][stage-1], expect_rob_id_q[p][stage-1]
          );
          expect_thread_q[p][stage] <= expect_thread_q[p][stage-1];
          expect_rob_id_q[p][stage] <= expect_rob_id_q[p][stage-1];
        end
        expect_entry_q[p][1] <= expect_entry_q[p][0];
        expect_idx_q[p][1]   <= expect_idx_q[p][0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      hit_line_valid_c2_q[p] <= hit_meta_c1[p].valid;
      hit_line_owner_c2_q[p] <= hit_meta_c1[p].owner;
      hit_line_domain_c2_q[p] <= hit_meta_c1[p].domain;
      domain_c2_q[p] <= data_c1_q[p].domain;
    end
  end

  // Count the requesters of every read port, write slot and value port
  logic read_port_twice;
  logic write_slot_twice;
  logic value_port_twice;
  read_mask_t read_claimed;
  write_mask_t write_claimed;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] value_claimed;

  always_comb begin
    read_port_twice = 1'b0;
    write_slot_twice = 1'b0;
    value_port_twice = 1'b0;
    read_claimed = '0;
    write_claimed = '0;
    value_claimed = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_grant[lane] && !lane_ride[lane]) begin
        read_port_twice |= |(read_claimed & lane_read_need[lane]);
        read_claimed |= lane_read_need[lane];
      end
      if (lane_grant[lane]) begin
        write_slot_twice |= |(write_claimed & lane_write_need[lane]);
        write_claimed |= lane_write_need[lane];
      end
    end
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_grant_c0[p]) begin
        read_port_twice |= |(read_claimed & need_c0[p]);
        read_claimed |= need_c0[p];
      end
    end
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_c1_q[p] && hit_c1[p]) begin
        value_port_twice |= value_claimed[data_c1_q[p].thread][hit_half_bank_c1[p]];
        value_claimed[data_c1_q[p].thread][hit_half_bank_c1[p]] = 1'b1;
      end
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_issued_q[lane] && lane_value_read_i[lane].valid) begin
        value_port_twice |= value_claimed[lane_copy_q[lane]][lane_value_half_bank[lane]];
        value_claimed[lane_copy_q[lane]][lane_value_half_bank[lane]] = 1'b1;
      end
    end
  end

  a_read_port_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_port_twice);

  a_write_slot_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_slot_twice);

  a_value_port_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !value_port_twice);

  a_read_enable_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_mask_t'(meta_rd_en_o) == read_claimed);

  // Recheck every shared read against the final lookup grants
  logic [NumThreads-1:0] ride_on_winner;
  logic [  NumLanes-1:0] lane_ride_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      ride_on_winner[lane] = 1'b0;
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        if (leader_grant_c0[p] && lookup_req_i[p].thread == 1'(lane) &&
            (lane_read_need[lane] & ~need_c0[p]) == '0 &&
            row_c0[p] == row_t'(lane_req_i[lane].row) &&
            tag_c0[p] == lane_req_i[lane].tag &&
            lookup_req_i[p].domain == lane_req_i[lane].domain) begin
          ride_on_winner[lane] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_ride_q <= '0;
    end else begin
      lane_ride_q <= lane_ride_o;
    end
  end

  // The flat leader choice holds only while overlapping requests need the
  // same ports
  for (genvar p = 0; p < NumLookupPorts; p++) begin : g_overlap_assert
    for (genvar q = 0; q < p; q++) begin : g_lower
      a_overlap_same_need :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          overlap[q][p] |-> need_c0[q] == need_c0[p]);
    end
  end

  a_walk_never_rides :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_ride_o[WalkLane]);

  for (genvar lane = 0; lane < NumThreads; lane++) begin : g_thread_lane_assert
    // The shared-read compare assumes that lane T reads copy T
    a_thread_lane_own_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_req_i[lane].valid |-> lane_req_i[lane].copy == 1'(lane));

    a_ride_on_winning_lookup :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_ride_o[lane] |-> ride_on_winner[lane]);
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_assert
    a_lane_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_grant_o[lane] |-> lane_req_i[lane].valid);

    a_ride_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_ride_o[lane] |-> lane_grant_o[lane] && lane_req_i[lane].read);

    // A sharing lane takes its values from its lookup's read in S1
    a_ride_no_value_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_value_read_i[lane].valid |-> !lane_ride_q[lane]);

    // A lane reads values only in S1, on a half it was granted in S0
    a_lane_value_read_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_value_read_i[lane].valid |->
        lane_issued_q[lane] && lane_halves_q[lane][lane_value_read_i[lane].half]);
  end

  for (genvar p = 0; p < NumLookupPorts; p++) begin : g_port_assert
    a_vpq_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vpq_grant_i[p] |-> vpq_alloc_o[p].valid);

    a_one_hit_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_c1_q[p].valid && ctrl_c1_q[p].granted |-> $onehot0(
        match_c1[p]
    ));

    // Isolation: a prediction only comes from a line of the requester's
    // thread and domain
    a_predict_own_context :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vpq_result_o[p].valid && vpq_result_o[p].result.predicted |->
        hit_line_valid_c2_q[p] && hit_line_owner_c2_q[p] == data_c2_q[p].thread &&
        hit_line_domain_c2_q[p] == domain_c2_q[p]);

    a_conf_req_own_context :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        conf_req_o[p].valid |->
        hit_meta_c1[p].valid && hit_meta_c1[p].owner == data_c1_q[p].thread &&
        hit_meta_c1[p].domain == data_c1_q[p].domain);

    a_response_after_three :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_rsp_o[p].valid == expect_valid_q[p][2]);

    a_response_rob_id :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_rsp_o[p].valid |-> lookup_rsp_o[p].rob_id == expect_rob_id_q[p][2]);

    a_result_for_granted_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vpq_result_o[p].valid |->
        expect_entry_q[p][1] && vpq_result_o[p].idx == expect_idx_q[p][1]);

    a_prediction_reason :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_rsp_o[p].valid |->
        lookup_rsp_o[p].predicted == (lookup_rsp_o[p].reason == ReasonPredicted));

    a_entry_with_reason :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_rsp_o[p].valid |->
        lookup_rsp_o[p].vpq_valid == (lookup_rsp_o[p].reason inside {ReasonBankConflict,
            ReasonTagMiss, ReasonLowConf, ReasonPredicted}));
  end
`endif

endmodule
