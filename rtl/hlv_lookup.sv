// Lookup pipeline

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
    // The occupancy caps are for allocation only and not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_mode_t mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input hlv_line_write_t [NumReadCopies-1:0] line_write_i,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] line_meta_en_i,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0] line_value_en_i,
    output logic [NumLookupPorts-1:0][MaxSetBits-1:0] flags_set_o,
    input hlv_line_flags_t [NumLookupPorts-1:0] flags_i,
    output hlv_conf_req_t [NumLookupPorts-1:0] conf_req_o,
    input logic [NumLookupPorts-1:0] conf_predict_i,
    input logic [NumLookupPorts-1:0][SlotBits-1:0] conf_slot_i,
    output hlv_lookup_event_t [NumLookupPorts-1:0] lookup_event_o
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned HalfBankBits = BankBits + 1;
  localparam int unsigned WayBits = $clog2(NumWays);

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [HalfBankBits-1:0] half_bank_t;

  // Lookup fields carried from C0 to C1
  typedef struct packed {
    logic thread;
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
    logic [SetBits-1:0] set;
    logic [1:0] halves;
    logic [RobIdBits-1:0] rob_id;
    logic [VpqIdxBits-1:0] vpq_idx;
    logic last_value;
    hlv_profile_e profile;
  } c1_data_t;

  // Lookup fields carried from C1 to C2
  typedef struct packed {
    logic thread;
    logic [RobIdBits-1:0] rob_id;
    logic [VpqIdxBits-1:0] vpq_idx;
    logic [WayBits-1:0] way;
    logic [GenBits-1:0] gen;
    half_bank_t half_bank;
  } c2_data_t;

  // Pipeline control of one lookup
  typedef struct packed {
    logic valid;
    logic admitted;
    logic granted;
    hlv_reason_e reason;
  } stage_ctrl_t;

  // C0: hash, kill and admission

  logic        [NumLookupPorts-1:0][   SetBits-1:0] set_c0;
  logic        [NumLookupPorts-1:0][   TagBits-1:0] tag_c0;
  logic        [NumLookupPorts-1:0][           1:0] halves_c0;
  logic        [NumLookupPorts-1:0]                 live_c0;
  logic        [NumLookupPorts-1:0]                 candidate_c0;
  logic        [NumLookupPorts-1:0]                 request_c0;
  logic        [NumLookupPorts-1:0]                 admitted_c0;
  hlv_reason_e [NumLookupPorts-1:0]                 reason_c0;
  logic        [NumLookupPorts-1:0]                 thread_c0;
  logic        [NumLookupPorts-1:0][DomainBits-1:0] domain_c0;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      // Hash the PC
      set_c0[p] = lookup_req_i[p].pc[SetBits:1];
      tag_c0[p] = hlv_tag_fold(lookup_req_i[p].pc, SetBits);
      thread_c0[p] = lookup_req_i[p].thread;
      domain_c0[p] = lookup_req_i[p].domain;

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

  logic [NumLookupPorts-1:0] group_grant_c0;
  logic [NumLookupPorts-1:0] leader_grant_c0;

  hlv_lookup_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (candidate_c0),
      .lookup_thread_i(thread_c0),
      .lookup_domain_i(domain_c0),
      .lookup_set_i   (set_c0),
      .lookup_tag_i   (tag_c0),
      .lookup_halves_i(halves_c0),
      .lane_req_i     (lane_req_i),
      .lookup_grant_o (group_grant_c0),
      .lookup_read_o  (leader_grant_c0),
      .lane_grant_o   (lane_grant_o),
      .lane_ride_o    (lane_ride_o),
      .meta_rd_en_o   (meta_rd_en_o),
      .meta_rd_row_o  (meta_rd_row_o)
  );

  // Remember which thread lanes took a port, for their value read in S1
  logic  [NumThreads-1:0] lane_port_q;
  bank_t [NumThreads-1:0] lane_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_port_q <= '0;
      lane_bank_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumThreads; lane++) begin
        lane_port_q[lane] <= lane_grant_o[lane] && !lane_ride_o[lane] && lane_req_i[lane].read;
        lane_bank_q[lane] <= bank_t'(lane_req_i[lane].bank);
      end
    end
  end

  // Own lane writes of each copy, held for the lookups one stage behind. The
  // values are needed only when a C1 write meets the value read of its row.
  logic        [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] write_meta_en_q;
  row_t        [NumReadCopies-1:0]                                    write_row_q;
  hlv_meta_t   [NumReadCopies-1:0]                                    write_meta_q;
  hlv_values_t [NumReadCopies-1:0]                                    write_values_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_meta_en_q <= '0;
    end else begin
      write_meta_en_q <= line_meta_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumReadCopies; c++) begin
      write_row_q[c]  <= row_t'(line_write_i[c].row);
      write_meta_q[c] <= line_write_i[c].meta;
      if (|line_value_en_i[c]) begin
        write_values_q[c] <= line_write_i[c].values;
      end
    end
  end

  // C0 to C1 registers

  stage_ctrl_t [NumLookupPorts-1:0] ctrl_c1_q;
  logic        [NumLookupPorts-1:0] leader_c1_q;
  c1_data_t    [NumLookupPorts-1:0] data_c1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_c1_q   <= '0;
      leader_c1_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        ctrl_c1_q[p].valid <= live_c0[p];
        ctrl_c1_q[p].admitted <= admitted_c0[p];
        ctrl_c1_q[p].granted <= group_grant_c0[p];
        ctrl_c1_q[p].reason <= reason_c0[p];
        leader_c1_q[p] <= leader_grant_c0[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      data_c1_q[p].thread <= lookup_req_i[p].thread;
      data_c1_q[p].domain <= lookup_req_i[p].domain;
      data_c1_q[p].tag <= tag_c0[p];
      data_c1_q[p].set <= set_c0[p];
      data_c1_q[p].halves <= halves_c0[p];
      data_c1_q[p].rob_id <= lookup_req_i[p].rob_id;
      data_c1_q[p].vpq_idx <= vpq_idx_i[p];
      data_c1_q[p].last_value <= mode_i.last_value;
      data_c1_q[p].profile <= mode_i.profile;
    end
  end

  // C1: snapshot, match and value read

  // Fields of a meta word that every way needs for the match
  typedef struct packed {
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
  } line_key_t;

  bank_t      [NumLookupPorts-1:0]                    bank_c1;
  row_t       [NumLookupPorts-1:0]                    row_c1;
  line_key_t  [NumLookupPorts-1:0]                    key_c1;
  logic       [NumLookupPorts-1:0][NumReadCopies-1:0] copy_key_equal_c1;
  logic       [NumLookupPorts-1:0]                    write_c0_key_equal_c1;
  logic       [NumLookupPorts-1:0]                    write_c1_key_equal_c1;
  hlv_meta_t  [NumLookupPorts-1:0][      NumWays-1:0] array_meta_c1;
  logic       [NumLookupPorts-1:0][      NumWays-1:0] array_key_equal_c1;
  logic       [NumLookupPorts-1:0][      NumWays-1:0] fwd_c0_c1;
  logic       [NumLookupPorts-1:0][      NumWays-1:0] fwd_c1;
  logic       [NumLookupPorts-1:0][      NumWays-1:0] value_write_c1;
  logic       [NumLookupPorts-1:0][      NumWays-1:0] key_equal_c1;
  hlv_meta_t  [NumLookupPorts-1:0][      NumWays-1:0] way_meta_c1;
  logic       [NumLookupPorts-1:0][      NumWays-1:0] match_c1;
  logic       [NumLookupPorts-1:0]                    hit_c1;
  logic       [NumLookupPorts-1:0][      WayBits-1:0] hit_way_c1;
  half_bank_t [NumLookupPorts-1:0]                    hit_half_bank_c1;
  hlv_meta_t  [NumLookupPorts-1:0]                    hit_meta_c1;
  logic       [NumLookupPorts-1:0]                    value_fwd_c1;
  logic       [NumLookupPorts-1:0]                    kill_c1;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      bank_c1[p] = data_c1_q[p].set[BankBits-1:0];
      row_c1[p] = data_c1_q[p].set[SetBits-1:BankBits];
      key_c1[p] = {data_c1_q[p].domain, data_c1_q[p].tag};
      flags_set_o[p] = MaxSetBits'(data_c1_q[p].set);

      // Compare the C1 write of every copy at the inputs, then keep the own
      // copy's result. The write arrives late, so no select of its data may
      // come ahead of the compare.
      for (int unsigned c = 0; c < NumReadCopies; c++) begin
        copy_key_equal_c1[p][c] =
            {line_write_i[c].meta.domain, line_write_i[c].meta.tag} == key_c1[p];
      end
      write_c1_key_equal_c1[p] = copy_key_equal_c1[p][data_c1_q[p].thread];
      write_c0_key_equal_c1[p] = {
        write_meta_q[data_c1_q[p].thread].domain, write_meta_q[data_c1_q[p].thread].tag
      } == key_c1[p];

      hit_way_c1[p] = '0;
      for (int unsigned way = 0; way < NumWays; way++) begin
        logic thread;
        half_bank_t half_bank;
        thread = data_c1_q[p].thread;
        half_bank = {bank_c1[p], 1'(way >> 1)};

        // Find the own lane's writes of C0 and C1 to this way
        array_meta_c1[p][way] = meta_rd_data_i[thread][half_bank][way&1];
        fwd_c0_c1[p][way] = write_meta_en_q[thread][half_bank][way&1] &&
            write_row_q[thread] == row_c1[p];
        fwd_c1[p][way] = line_meta_en_i[thread][half_bank][way&1] &&
            row_t'(line_write_i[thread].row) == row_c1[p];
        value_write_c1[p][way] = line_value_en_i[thread][half_bank] &&
            line_write_i[thread].value_way == 1'(way & 1) &&
            row_t'(line_write_i[thread].row) == row_c1[p];

        // Take the key compare and the snapshot candidate from the array, then
        // the C0 write, then the C1 write, chosen by the address compares only
        array_key_equal_c1[p][way] =
            {array_meta_c1[p][way].domain, array_meta_c1[p][way].tag} == key_c1[p];
        key_equal_c1[p][way] = array_key_equal_c1[p][way];
        way_meta_c1[p][way] = array_meta_c1[p][way];
        if (fwd_c0_c1[p][way]) begin
          key_equal_c1[p][way] = write_c0_key_equal_c1[p];
          way_meta_c1[p][way]  = write_meta_q[thread];
        end
        if (fwd_c1[p][way]) begin
          key_equal_c1[p][way] = write_c1_key_equal_c1[p];
          way_meta_c1[p][way]  = line_write_i[thread].meta;
        end

        // Match the flops, then domain and tag, in the ways read
        match_c1[p][way] = data_c1_q[p].halves[way>>1] && flags_i[p].valid[way] &&
            flags_i[p].owner[way] == thread && key_equal_c1[p][way];
        if (match_c1[p][way]) begin
          hit_way_c1[p] |= WayBits'(way);
        end
      end
      hit_c1[p] = ctrl_c1_q[p].granted && (|match_c1[p]);
      hit_half_bank_c1[p] = {bank_c1[p], hit_way_c1[p][1]};

      // Build the snapshot of the hit way only. The match is at most one-hot,
      // so an AND-OR over the ways keeps the encoded hit way off this path.
      hit_meta_c1[p] = '0;
      for (int unsigned way = 0; way < NumWays; way++) begin
        hit_meta_c1[p] |= way_meta_c1[p][way] & {$bits(hlv_meta_t) {match_c1[p][way]}};
      end

      // Flag a C1 value write of the hit row
      value_fwd_c1[p] = |(match_c1[p] & value_write_c1[p]);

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
  // leader's port only. The read is not gated by a flush, a suppression or the
  // admission, because other members and a riding lane may still need it.
  always_comb begin
    value_rd_en_o  = '0;
    value_rd_row_o = '0;
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_c1_q[p] && hit_c1[p]) begin
        value_rd_en_o[data_c1_q[p].thread][hit_half_bank_c1[p]]  = 1'b1;
        value_rd_row_o[data_c1_q[p].thread][hit_half_bank_c1[p]] = {row_c1[p], hit_way_c1[p][0]};
      end
    end
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      if (lane_value_read_i[lane].valid) begin
        value_rd_en_o[lane][{lane_bank_q[lane], lane_value_read_i[lane].half}] = 1'b1;
        value_rd_row_o[lane][{
          lane_bank_q[lane], lane_value_read_i[lane].half
        }] = lane_value_read_i[lane].row[RowBits:0];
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
        value_fwd_c2_q[p] <= hit_c1[p] && value_fwd_c1[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      data_c2_q[p].thread <= data_c1_q[p].thread;
      data_c2_q[p].rob_id <= data_c1_q[p].rob_id;
      data_c2_q[p].vpq_idx <= data_c1_q[p].vpq_idx;
      data_c2_q[p].way <= hit_way_c1[p];
      data_c2_q[p].gen <= hit_meta_c1[p].gen;
      data_c2_q[p].half_bank <= hit_half_bank_c1[p];
    end
  end

  // C2: values, prediction, VPQ result and response

  hlv_values_t [NumLookupPorts-1:0]                row_c2;
  logic        [NumLookupPorts-1:0][ValueBits-1:0] value_c2;
  logic        [NumLookupPorts-1:0]                kill_c2;
  logic        [NumLookupPorts-1:0]                predicted_c2;
  lookup_rsp_t [NumLookupPorts-1:0]                rsp_c2;
  lookup_rsp_t [NumLookupPorts-1:0]                rsp_q;
  logic        [NumLookupPorts-1:0]                rsp_thread_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      kill_c2[p] = flush_req_i[data_c2_q[p].thread].valid &&
          hlv_rob_squashed(data_c2_q[p].rob_id, flush_req_i[data_c2_q[p].thread].rob_id);
      predicted_c2[p] = ctrl_c2_q[p].admitted && hit_c2_q[p] && conf_predict_i[p];

      // Take the hit row from its read port, or from the own lane's C1 write
      // that met the read, then the winning slot, which comes last
      row_c2[p] = value_rd_data_i[data_c2_q[p].thread][data_c2_q[p].half_bank];
      if (value_fwd_c2_q[p]) begin
        row_c2[p] = write_values_q[data_c2_q[p].thread];
      end
      value_c2[p] = predicted_c2[p] ? row_c2[p][conf_slot_i[p]] : '0;

      // Record the outcome in the VPQ entry
      vpq_result_o[p].valid = ctrl_c2_q[p].valid && ctrl_c2_q[p].admitted && !kill_c2[p];
      vpq_result_o[p].idx = data_c2_q[p].vpq_idx;
      vpq_result_o[p].result.hit = hit_c2_q[p];
      vpq_result_o[p].result.way = data_c2_q[p].way;
      vpq_result_o[p].result.gen = data_c2_q[p].gen;
      vpq_result_o[p].result.predicted = predicted_c2[p];
      vpq_result_o[p].result.value = value_c2[p];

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
      rsp_c2[p].value = value_c2[p];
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

  // Context of the hit line: its flops, and domain and tag from the snapshot
  logic [NumLookupPorts-1:0] hit_flag_valid_c1;
  logic [NumLookupPorts-1:0] hit_flag_owner_c1;
  logic [NumLookupPorts-1:0] hit_flag_valid_c2_q;
  logic [NumLookupPorts-1:0] hit_flag_owner_c2_q;
  logic [NumLookupPorts-1:0][DomainBits-1:0] hit_domain_c2_q;
  logic [NumLookupPorts-1:0][TagBits-1:0] hit_tag_c2_q;
  logic [NumLookupPorts-1:0][DomainBits-1:0] domain_c2_q;
  logic [NumLookupPorts-1:0][TagBits-1:0] tag_c2_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      hit_flag_valid_c1[p] = flags_i[p].valid[hit_way_c1[p]];
      hit_flag_owner_c1[p] = flags_i[p].owner[hit_way_c1[p]];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      hit_flag_valid_c2_q[p] <= hit_flag_valid_c1[p];
      hit_flag_owner_c2_q[p] <= hit_flag_owner_c1[p];
      hit_domain_c2_q[p] <= hit_meta_c1[p].domain;
      hit_tag_c2_q[p] <= hit_meta_c1[p].tag;
      domain_c2_q[p] <= data_c1_q[p].domain;
      tag_c2_q[p] <= data_c1_q[p].tag;
    end
  end

  // Count the requesters of every value port
  logic value_port_twice;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] value_claimed;

  always_comb begin
    value_port_twice = 1'b0;
    value_claimed = '0;
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_c1_q[p] && hit_c1[p]) begin
        value_port_twice |= value_claimed[data_c1_q[p].thread][hit_half_bank_c1[p]];
        value_claimed[data_c1_q[p].thread][hit_half_bank_c1[p]] = 1'b1;
      end
    end
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      if (lane_value_read_i[lane].valid) begin
        value_port_twice |= value_claimed[lane][{lane_bank_q[lane], lane_value_read_i[lane].half}];
        value_claimed[lane][{lane_bank_q[lane], lane_value_read_i[lane].half}] = 1'b1;
      end
    end
  end

  a_value_port_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !value_port_twice);

  a_walk_no_value_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_value_read_i[WalkLane].valid);

  // A copy's lane writes one line per cycle, so one record describes it
  for (genvar c = 0; c < NumReadCopies; c++) begin : g_copy_assert
    a_copy_one_meta_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(line_meta_en_i[c]));

    a_copy_one_value_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(line_value_en_i[c]));
  end

  for (genvar lane = 0; lane < NumThreads; lane++) begin : g_lane_assert
    // A lane reads values only in S1, after taking the port in S0. A riding
    // lane takes its values from its lookup's read.
    a_lane_value_read_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_value_read_i[lane].valid |-> lane_port_q[lane]);
  end

  for (genvar p = 0; p < NumLookupPorts; p++) begin : g_port_assert
    a_vpq_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vpq_grant_i[p] |-> vpq_alloc_o[p].valid);

    a_one_hit_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_c1_q[p].granted |-> $onehot0(
        match_c1[p]
    ));

    // Isolation: a lookup matches only lines that the flops give to its thread
    for (genvar way = 0; way < NumWays; way++) begin : g_way
      a_match_own_flops :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          match_c1[p][way] |->
          flags_i[p].valid[way] && flags_i[p].owner[way] == data_c1_q[p].thread);
    end

    a_conf_req_own_context :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        conf_req_o[p].valid |->
        hit_flag_valid_c1[p] && hit_flag_owner_c1[p] == data_c1_q[p].thread &&
        hit_meta_c1[p].domain == data_c1_q[p].domain && hit_meta_c1[p].tag == data_c1_q[p].tag);

    // Isolation: a prediction only comes from a valid line of the requester's
    // thread, domain and tag
    a_predict_own_context :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vpq_result_o[p].valid && vpq_result_o[p].result.predicted |->
        hit_flag_valid_c2_q[p] && hit_flag_owner_c2_q[p] == data_c2_q[p].thread &&
        hit_domain_c2_q[p] == domain_c2_q[p] && hit_tag_c2_q[p] == tag_c2_q[p]);

    // A group that wins its ports reads its hit row whatever its own fate
    a_hit_row_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        leader_c1_q[p] && hit_c1[p] |->
        value_rd_en_o[data_c1_q[p].thread][hit_half_bank_c1[p]]);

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

    a_value_only_predicted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_rsp_o[p].valid && !lookup_rsp_o[p].predicted |-> lookup_rsp_o[p].value == '0);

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
