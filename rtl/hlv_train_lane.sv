// Training lane of one thread

module hlv_train_lane
  import hlv_pkg::*;
  import hlv_train_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    parameter int unsigned Thread = 0,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned RowBits = hlv_row_bits(Cfg)
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          issue_i,
    input  hlv_train_op_t                                                 op_i,
    input  logic                                                          ride_i,
    output logic                                                          follow_o,
    input  logic                   [  NumDomains-1:0]                     suppress_i,
    input  hlv_meta_t              [NumHalfBanks-1:0][   WaysPerHalf-1:0] meta_rd_data_i,
    input  hlv_values_t            [NumHalfBanks-1:0]                     value_rd_data_i,
    output logic                   [  MaxSetBits-1:0]                     flags_set_o,
    input  hlv_line_flags_t                                               flags_i,
    input  hlv_train_pending_t     [    NumLanes-1:0]                     pending_i,
    output hlv_train_pending_t                                            pending_o,
    output hlv_train_meta_write_t                                         landing_meta_o,
    output hlv_train_value_write_t                                        landing_value_o,
    output hlv_train_meta_write_t                                         landing_forward_o,
    output logic                   [NumHalfBanks-1:0][       RowBits-1:0] table_row_o,
    output logic                   [NumHalfBanks-1:0]                     table_way_o,
    output logic                   [NumHalfBanks-1:0][   WaysPerHalf-1:0] lookup_meta_en_o,
    output logic                   [NumHalfBanks-1:0]                     lookup_value_en_o,
    output hlv_train_lookup_line_t                                        lookup_line_o,
    output hlv_train_meta_write_t                                         landed_meta_o,
    output hlv_line_change_t                                              line_change_o,
    output hlv_victim_req_t                                               victim_req_o,
    input  hlv_victim_rsp_t                                               victim_rsp_i,
    output hlv_nru_touch_t                                                nru_touch_o,
    output hlv_lane_value_read_t                                          value_read_o,
    output logic                   [    NumSlots-1:0]                     counter_rd_en_o,
    output logic                   [    NumSlots-1:0][CounterRowBits-1:0] counter_rd_row_o,
    input  hlv_counter_row_t       [    NumSlots-1:0]                     counter_rd_data_i,
    output hlv_counter_write_t     [    NumSlots-1:0]                     counter_write_o,
    output logic                                                          stale_o,
    output logic                                                          refusal_o,
    output logic                                                          cancel_o,
    output logic                                                          allocation_o,
    output logic                                                          written_o
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned CounterSelBits = HistBits - CounterRowBits;
  localparam logic [MaxSetBits-1:0] SetMask = MaxSetBits'((1 << SetBits) - 1);
  localparam logic [NumWays-1:0] OwnWays = (Thread != 0) ? 4'b1100 : 4'b0011;

  // S1: identity forwarding and decision

  logic                           s1_valid_q;
  logic                           s1_follow_q;
  logic                           s1_ride_q;
  hlv_train_op_t                  s1_op_q;
  logic            [BankBits-1:0] s1_bank;
  logic            [ RowBits-1:0] s1_row;
  logic                           s1_shared;
  logic            [         1:0] s1_halves;
  logic            [ NumWays-1:0] s1_allowed;
  hlv_meta_t       [ NumWays-1:0] s1_array;
  hlv_meta_t       [ NumWays-1:0] s1_word;
  hlv_line_id_t    [ NumWays-1:0] s1_id;
  hlv_line_flags_t                s1_flags;
  logic            [ NumWays-1:0] s1_read;
  logic            [ NumWays-1:0] s1_match;
  logic            [ NumWays-1:0] s1_search;
  logic                           s1_named_ok;
  logic                           s1_found;
  logic                           s1_miss;
  logic                           s1_allocate;
  logic                           s1_keep;
  logic                           s1_line;
  logic            [         1:0] s1_line_way;

  // Follow an update of the same line with the same lookup outcome, issued in the
  // previous cycle, that read our halves. The compare uses registered fields only,
  // because it feeds the arbiter.
  assign follow_o = s1_valid_q && (op_i.entry.set == s1_op_q.entry.set) &&
      (op_i.entry.tag == s1_op_q.entry.tag) && (op_i.entry.domain == s1_op_q.entry.domain) &&
      (op_i.sharing == s1_op_q.sharing) && (op_i.entry.hit == s1_op_q.entry.hit) &&
      (!op_i.entry.hit || (op_i.entry.way == s1_op_q.entry.way)) &&
      ((hlv_train_halves(
      op_i.sharing, op_i.entry.hit, op_i.entry.way[1], 1'(Thread)
  ) & ~s1_halves) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_follow_q <= 1'b0;
      s1_ride_q <= 1'b0;
      s1_op_q <= '0;
    end else begin
      s1_valid_q  <= issue_i;
      s1_follow_q <= issue_i && follow_o;
      s1_ride_q   <= issue_i && ride_i;
      if (issue_i) begin
        s1_op_q <= op_i;
      end
    end
  end

  // Locate the set
  assign s1_bank = s1_op_q.entry.set[BankBits-1:0];
  assign s1_row = s1_op_q.entry.set[SetBits-1:BankBits];
  assign s1_shared = (s1_op_q.sharing == SharingShared);
  assign s1_halves = hlv_train_halves(
      s1_op_q.sharing, s1_op_q.entry.hit, s1_op_q.entry.way[1], 1'(Thread)
  );
  assign s1_allowed = s1_shared ? 4'b1111 : OwnWays;

  // A follower has no read and starts from the set as its predecessor saw it
  hlv_meta_t             [NumWays-1:0] s2_word_q;
  hlv_train_meta_write_t               s3_meta_forward;

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s1_array[way] = s1_follow_q ? s2_word_q[way] :
          meta_rd_data_i[{s1_bank, 1'(way/WaysPerHalf)}][way%WaysPerHalf];
    end
  end

  hlv_train_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .set_i    (s1_op_q.entry.set),
      .array_i  (s1_array),
      .landed_i (landed_meta_o),
      .landing_i(s3_meta_forward),
      .pending_i(pending_o),
      .word_o   (s1_word),
      .id_o     (s1_id)
  );

  // Read the line flops of the set and apply the decisions in S2
  assign flags_set_o = s1_op_q.entry.set;
  assign s1_flags = hlv_flags_forward(flags_i, s1_op_q.entry.set, SetMask, pending_i);
  assign s1_read = {{WaysPerHalf{s1_halves[1]}}, {WaysPerHalf{s1_halves[0]}}};

  // Match the line of the update: the flops give the way to this thread, the own copy
  // holds its domain and tag
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s1_match[way] = s1_read[way] && s1_flags.valid[way] && (s1_flags.owner[way] == 1'(Thread)) &&
          (s1_id[way].domain == s1_op_q.entry.domain) && (s1_id[way].tag == s1_op_q.entry.tag);
    end
  end

  assign s1_search = s1_match & s1_allowed;
  assign s1_named_ok = s1_allowed[s1_op_q.entry.way] && s1_match[s1_op_q.entry.way] &&
      (s1_id[s1_op_q.entry.way].gen == s1_op_q.entry.gen);

  // Check the generation of a hit, or search the allowed ways
  always_comb begin
    if (s1_op_q.entry.hit) begin
      s1_found = s1_valid_q && s1_named_ok;
      s1_miss  = 1'b0;
    end else begin
      s1_found = s1_valid_q && (s1_search != '0);
      s1_miss  = s1_valid_q && (s1_search == '0);
    end
    s1_allocate = s1_miss && !victim_rsp_i.refuse;
    s1_keep = s1_found || s1_allocate;

    // Carry the line of the update even when it does not write it. A named way in a
    // half that was read is read even when stale, so that a follower naming it gets
    // its own line.
    if (s1_op_q.entry.hit) begin
      s1_line = s1_valid_q && s1_read[s1_op_q.entry.way];
      s1_line_way = s1_op_q.entry.way;
    end else begin
      s1_line = s1_found;
      s1_line_way = hlv_first_way(s1_search);
    end
  end

  assign stale_o   = s1_valid_q && s1_op_q.entry.hit && !s1_named_ok;
  assign refusal_o = s1_miss && victim_rsp_i.refuse;

  // Ask for a victim on a miss
  always_comb begin
    victim_req_o = '0;
    victim_req_o.valid = s1_miss;
    victim_req_o.thread = 1'(Thread);
    victim_req_o.set = s1_op_q.entry.set;
    victim_req_o.sharing = s1_op_q.sharing;
    victim_req_o.cap = s1_op_q.cap;
    victim_req_o.way_valid = s1_flags.valid;
    victim_req_o.way_owner = s1_flags.owner;
  end

  // Touch the NRU bit of the trained way
  // A miss sends its touch before the victim choice and leaves the way and the
  // refusal to hlv_alloc, which made the choice, so no response of this cycle
  // from hlv_alloc runs back out on the touch.
  always_comb begin
    nru_touch_o = '0;
    nru_touch_o.valid = s1_found || s1_miss;
    nru_touch_o.victim = s1_miss;
    nru_touch_o.set = s1_op_q.entry.set;
    nru_touch_o.way = s1_line_way;
    nru_touch_o.allowed = s1_allowed;
  end

  // Read the values of the line of the tag, unless the predecessor or a lookup supplies them
  always_comb begin
    value_read_o = '0;
    value_read_o.valid = s1_line && !s1_follow_q && !s1_ride_q;
    value_read_o.half = s1_line_way[1];
    value_read_o.row = (MaxRowBits + 1)'({s1_row, s1_line_way[0]});
  end

  // S2: line forwarding, update rule, counter read

  logic                                                 s2_valid_q;
  logic                                                 s2_busy_q;
  logic                                                 s2_follow_q;
  logic                                                 s2_allocate_q;
  logic                   [           1:0]              s2_way_q;
  logic                   [   GenBits-1:0]              s2_gen_q;
  logic                   [MaxSetBits-1:0]              s2_set_q;
  logic                   [DomainBits-1:0]              s2_domain_q;
  logic                   [   TagBits-1:0]              s2_tag_q;
  logic                   [ ValueBits-1:0]              s2_value_q;
  logic                                                 s2_last_value_q;
  hlv_profile_e                                         s2_profile_q;
  hlv_sharing_e                                         s2_sharing_q;

  logic                                                 s2_cancel;
  logic                                                 s2_write;
  logic                   [  BankBits-1:0]              s2_bank;
  logic                   [   NumWays-1:0]              s2_way_mask;
  hlv_meta_t              [   NumWays-1:0]              s2_word;
  hlv_meta_t                                            s2_old_meta;
  hlv_values_t                                          s2_old_values;
  hlv_meta_t                                            s2_new_meta;
  hlv_values_t                                          s2_new_values;
  logic                   [  NumSlots-1:0]              s2_compared;
  logic                   [  NumSlots-1:0]              s2_matched;
  logic                   [  NumSlots-1:0]              s2_count_en;
  hlv_train_meta_write_t                                s3_meta_q;
  hlv_train_value_write_t                               s3_value_q;
  logic                   [MaxSetBits-1:0]              s3_forward_set_q;
  logic                   [           1:0]              s3_forward_way_q;
  hlv_meta_t                                            s3_forward_meta_q;
  hlv_train_value_write_t                               s3_value_forward;
  hlv_train_value_write_t                               s4_value_q;

  // Select the victim's way and generation last
  // The victim choice arrives late in S1, so the generation of every way is
  // incremented ahead of it. The selects are written as AND-OR terms, because
  // synthesis moves the increments of a mux's inputs behind it, and turns a
  // mux that holds the flop into a load enable, whose mux would then follow the
  // victim's.
  logic                   [   NumWays-1:0][GenBits-1:0] s1_new_gen;
  logic                   [   GenBits-1:0]              s1_victim_gen;
  logic                   [           1:0]              s2_way_d;
  logic                   [   GenBits-1:0]              s2_gen_d;

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s1_new_gen[way] = s1_id[way].gen + GenBits'(1);
    end
    s1_victim_gen = '0;
    for (int way = 0; way < NumWays; way++) begin
      s1_victim_gen |= {GenBits{victim_rsp_i.way == 2'(way)}} & s1_new_gen[way];
    end
    s2_way_d = ({2{s1_allocate}} & victim_rsp_i.way) |
        ({2{!s1_allocate && s1_valid_q}} & s1_line_way) | ({2{!s1_valid_q}} & s2_way_q);
    s2_gen_d = ({GenBits{s1_allocate}} & s1_victim_gen) |
        ({GenBits{!s1_allocate && s1_valid_q}} & s1_id[s1_line_way].gen) |
        ({GenBits{!s1_valid_q}} & s2_gen_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_busy_q <= 1'b0;
      s2_follow_q <= 1'b0;
      s2_allocate_q <= 1'b0;
      s2_way_q <= '0;
      s2_gen_q <= '0;
      s2_word_q <= '0;
      s2_set_q <= '0;
      s2_domain_q <= '0;
      s2_tag_q <= '0;
      s2_value_q <= '0;
      s2_last_value_q <= 1'b0;
      s2_profile_q <= ProfileFourBit;
      s2_sharing_q <= SharingPartitioned;
    end else begin
      s2_valid_q  <= s1_keep;
      s2_busy_q   <= s1_valid_q;
      s2_follow_q <= s1_follow_q;
      s2_way_q    <= s2_way_d;
      s2_gen_q    <= s2_gen_d;
      if (s1_valid_q) begin
        s2_allocate_q <= s1_allocate;
        s2_word_q <= s1_word;
        s2_set_q <= s1_op_q.entry.set;
        s2_domain_q <= s1_op_q.entry.domain;
        s2_tag_q <= s1_op_q.entry.tag;
        s2_value_q <= s1_op_q.entry.value;
        s2_last_value_q <= s1_op_q.last_value;
        s2_profile_q <= s1_op_q.profile;
        s2_sharing_q <= s1_op_q.sharing;
      end
    end
  end

  // Cancel the write of a domain under invalidation
  assign s2_cancel = s2_valid_q && suppress_i[s2_domain_q];
  assign s2_write = s2_valid_q && !s2_cancel;
  assign cancel_o = s2_cancel;
  assign s2_bank = s2_set_q[BankBits-1:0];
  assign s2_way_mask = NumWays'(1) << s2_way_q;

  // Publish the decision to younger operations
  always_comb begin
    pending_o = '0;
    pending_o.valid = s2_write;
    pending_o.set = s2_set_q;
    pending_o.ways = s2_way_mask;
    pending_o.allocate = s2_allocate_q;
    pending_o.clear = 1'b0;
    pending_o.id.domain = s2_domain_q;
    pending_o.id.tag = s2_tag_q;
    pending_o.id.gen = s2_gen_q;
  end

  // Take the own writes landing in this cycle
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s2_word[way] = hlv_meta_forward(s2_word_q[way], s2_set_q, SetMask, 2'(way), s3_meta_forward);
    end
    s2_old_meta = s2_word[s2_way_q];
    s2_old_values = s2_follow_q ? s3_value_q.values : value_rd_data_i[{s2_bank, s2_way_q[1]}];
    s2_old_values = hlv_values_forward(s2_old_values, s2_set_q, SetMask, s2_way_q, s4_value_q);
    s2_old_values =
        hlv_values_forward(s2_old_values, s2_set_q, SetMask, s2_way_q, s3_value_forward);
  end

  hlv_train_update u_update (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .old_meta_i  (s2_old_meta),
      .old_values_i(s2_old_values),
      .value_i     (s2_value_q),
      .last_value_i(s2_last_value_q),
      .allocate_i  (s2_allocate_q),
      .domain_i    (s2_domain_q),
      .tag_i       (s2_tag_q),
      .meta_o      (s2_new_meta),
      .values_o    (s2_new_values),
      .compared_o  (s2_compared),
      .matched_o   (s2_matched)
  );

  // Read the counters of the compared slots
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      s2_count_en[slot] = s2_write && !s2_allocate_q && s2_compared[slot];
      counter_rd_en_o[slot] = s2_count_en[slot];
      counter_rd_row_o[slot] = s2_old_meta.hist[slot][HistBits-1:CounterSelBits];
    end
  end

  // S3: table write, counter update

  logic                                                     s3_allocate_q;
  logic                                                     s3_written_q;
  logic                                                     s3_busy_q;
  logic                  [NumSlots-1:0]                     s3_count_en_q;
  logic                  [NumSlots-1:0]                     s3_count_up_q;
  logic                  [NumSlots-1:0][CounterRowBits-1:0] s3_count_row_q;
  logic                  [NumSlots-1:0][CounterSelBits-1:0] s3_count_sel_q;
  hlv_profile_e                                             s3_profile_q;
  hlv_counter_row_t      [NumSlots-1:0]                     s3_row_data;
  hlv_counter_write_t    [NumSlots-1:0]                     s3_counter;

  hlv_train_meta_write_t                                    s4_meta_q;
  hlv_counter_write_t    [NumSlots-1:0]                     s4_counter_q;
  hlv_counter_write_t    [NumSlots-1:0]                     s5_counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_meta_q <= '0;
      s3_value_q <= '0;
      s3_allocate_q <= 1'b0;
      s3_written_q <= 1'b0;
      s3_busy_q <= 1'b0;
      s3_count_en_q <= '0;
      s3_count_up_q <= '0;
      s3_count_row_q <= '0;
      s3_count_sel_q <= '0;
      s3_profile_q <= ProfileFourBit;
    end else begin
      s3_meta_q.set <= s2_set_q;
      s3_meta_q.en <= s2_write ? s2_way_mask : '0;
      s3_meta_q.meta <= {NumWays{s2_new_meta}};
      s3_value_q.en <= s2_write;
      s3_value_q.set <= s2_set_q;
      s3_value_q.way <= s2_way_q;
      s3_value_q.values <= s2_write ? s2_new_values : s2_old_values;
      s3_allocate_q <= s2_write && s2_allocate_q;
      s3_written_q <= s2_write;
      s3_busy_q <= s2_busy_q;
      s3_count_en_q <= s2_count_en;
      s3_count_up_q <= s2_matched;
      for (int slot = 0; slot < NumSlots; slot++) begin
        s3_count_row_q[slot] <= s2_old_meta.hist[slot][HistBits-1:CounterSelBits];
        s3_count_sel_q[slot] <= s2_old_meta.hist[slot][CounterSelBits-1:0];
      end
      s3_profile_q <= s2_profile_q;
    end
  end

  assign landing_meta_o  = s3_meta_q;
  assign landing_value_o = s3_value_q;

  // Keep a copy of the write for the forwarding within the lane and in the
  // walk, loaded only by a write. The set and way of the table write drive the
  // address of every macro of the copy, and the forwarding compares must not
  // wait on those nets.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_forward_set_q  <= '0;
      s3_forward_way_q  <= '0;
      s3_forward_meta_q <= '0;
    end else if (s2_write) begin
      s3_forward_set_q  <= s2_set_q;
      s3_forward_way_q  <= s2_way_q;
      s3_forward_meta_q <= s2_new_meta;
    end
  end

  always_comb begin
    s3_meta_forward = s3_meta_q;
    s3_meta_forward.set = s3_forward_set_q;
    s3_meta_forward.meta = {NumWays{s3_forward_meta_q}};
    s3_value_forward = s3_value_q;
    s3_value_forward.set = s3_forward_set_q;
    s3_value_forward.way = s3_forward_way_q;
  end

  // Hold the row and way of each half-bank's last write, loaded only by a
  // write to that half-bank, so that each address net of the table write
  // reaches the macros of one half-bank only
  logic [NumHalfBanks-1:0]              s2_half_bank_write;
  logic [NumHalfBanks-1:0][RowBits-1:0] s3_table_row_q;
  logic [NumHalfBanks-1:0]              s3_table_way_q;

  always_comb begin
    for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
      s2_half_bank_write[half_bank] = s2_write && (s2_bank == BankBits'(half_bank / 2)) &&
          (s2_way_q[1] == 1'(half_bank % 2));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_table_row_q <= '0;
      s3_table_way_q <= '0;
    end else begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        if (s2_half_bank_write[half_bank]) begin
          s3_table_row_q[half_bank] <= s2_set_q[SetBits-1:BankBits];
          s3_table_way_q[half_bank] <= s2_way_q[0];
        end
      end
    end
  end

  assign table_row_o = s3_table_row_q;
  assign table_way_o = s3_table_way_q;
  assign landing_forward_o = s3_meta_forward;
  assign allocation_o = s3_allocate_q;
  assign written_o = s3_written_q;

  // Give the lookups their own copy of the write, with the enable of every
  // half-bank decoded a stage early, so that no flop of the table write feeds
  // their forwarding. Its data flops have no reset, which keeps synthesis from
  // merging them with the table write's flops. Only the enables are reset.
  logic      [NumHalfBanks-1:0][WaysPerHalf-1:0] s3_lookup_meta_en_q;
  logic      [NumHalfBanks-1:0]                  s3_lookup_value_en_q;
  logic      [     RowBits-1:0]                  s3_lookup_row_q;
  logic                                          s3_lookup_way_q;
  hlv_meta_t                                     s3_lookup_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_lookup_meta_en_q  <= '0;
      s3_lookup_value_en_q <= '0;
    end else begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        s3_lookup_value_en_q[half_bank] <= s2_half_bank_write[half_bank];
        for (int way = 0; way < WaysPerHalf; way++) begin
          s3_lookup_meta_en_q[half_bank][way] <= s2_write &&
              (s2_bank == BankBits'(half_bank / 2)) &&
              (s2_way_q == 2'((half_bank % 2) * WaysPerHalf + way));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_write) begin
      s3_lookup_row_q  <= s2_set_q[SetBits-1:BankBits];
      s3_lookup_way_q  <= s2_way_q[0];
      s3_lookup_meta_q <= s2_new_meta;
    end
  end

  always_comb begin
    lookup_meta_en_o   = s3_lookup_meta_en_q;
    lookup_value_en_o  = s3_lookup_value_en_q;
    lookup_line_o.row  = MaxRowBits'(s3_lookup_row_q);
    lookup_line_o.way  = s3_lookup_way_q;
    lookup_line_o.meta = s3_lookup_meta_q;
  end

  // Update each counter from the youngest write of its row
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      s3_row_data[slot] = counter_rd_data_i[slot];
      if (s5_counter_q[slot].en && (s5_counter_q[slot].row == s3_count_row_q[slot])) begin
        s3_row_data[slot] = s5_counter_q[slot].data;
      end
      if (s4_counter_q[slot].en && (s4_counter_q[slot].row == s3_count_row_q[slot])) begin
        s3_row_data[slot] = s4_counter_q[slot].data;
      end
      s3_counter[slot].en = s3_count_en_q[slot];
      s3_counter[slot].row = s3_count_row_q[slot];
      s3_counter[slot].data = hlv_counter_step(s3_row_data[slot], s3_count_sel_q[slot],
                                               s3_count_up_q[slot], s3_profile_q);
    end
  end

  // S4: counter write

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_meta_q <= '0;
      s4_value_q <= '0;
      s4_counter_q <= '0;
      s5_counter_q <= '0;
    end else begin
      s4_meta_q <= s3_meta_forward;
      s4_value_q <= s3_value_forward;
      s4_counter_q <= s3_counter;
      s5_counter_q <= s4_counter_q;
    end
  end

  assign landed_meta_o   = s4_meta_q;
  assign counter_write_o = s4_counter_q;

  // Set the line flops of a new line as its write lands. The set and way have
  // their own flops, loaded by allocations only, so that the forwarding in
  // hlv_alloc does not hang on the high-fanout nets of the table write.
  logic [MaxSetBits-1:0] s3_change_set_q;
  logic [           1:0] s3_change_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_change_set_q <= '0;
      s3_change_way_q <= '0;
    end else if (s2_write && s2_allocate_q) begin
      s3_change_set_q <= s2_set_q;
      s3_change_way_q <= s2_way_q;
    end
  end

  always_comb begin
    line_change_o = '0;
    line_change_o.allocate = s3_allocate_q;
    line_change_o.set = s3_change_set_q;
    line_change_o.way = s3_change_way_q;
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NumWays-1:0][NumWays-1:0] s2_duplicate;
  hlv_meta_t [NumWays-1:0] s2_after;
  logic [NumWays-1:0] s2_own_after;
  logic [NumWays-1:0] s2_allowed;
  logic [NumWays-1:0] s2_read;
  logic [1:0] s2_halves_q;
  hlv_line_flags_t s2_flags_q;
  logic s2_way_own;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_halves_q <= '0;
      s2_flags_q  <= '0;
    end else if (s1_valid_q) begin
      s2_halves_q <= s1_halves;
      s2_flags_q  <= s1_flags;
    end
  end

  assign s2_allowed = (s2_sharing_q == SharingShared) ? 4'b1111 : OwnWays;
  assign s2_read = {{WaysPerHalf{s2_halves_q[1]}}, {WaysPerHalf{s2_halves_q[0]}}};
  assign s2_way_own = s2_flags_q.valid[s2_way_q] && (s2_flags_q.owner[s2_way_q] == 1'(Thread));

  // Own lines of the set after this write
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      s2_after[way] = (2'(way) == s2_way_q) ? s2_new_meta : s2_word[way];
      s2_own_after[way] = (2'(way) == s2_way_q) ||
          (s2_flags_q.valid[way] && (s2_flags_q.owner[way] == 1'(Thread)));
    end
    for (int first = 0; first < NumWays; first++) begin
      for (int second = 0; second < NumWays; second++) begin
        s2_duplicate[first][second] = (first < second) && s2_allowed[first] &&
            s2_allowed[second] && s2_read[first] && s2_read[second] && s2_own_after[first] &&
            s2_own_after[second] && (s2_after[first].domain == s2_after[second].domain) &&
            (s2_after[first].tag == s2_after[second].tag);
      end
    end
  end

  a_no_duplicate_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_write |-> s2_duplicate == '0);

  // An update writes a line that the flops give to its thread, or a new line
  a_isolation_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_write |-> s2_allowed[s2_way_q] && (s2_allocate_q || s2_way_own));

  // A line of the other thread is only ever evicted, never updated
  a_isolation_other_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_write && s2_flags_q.valid[s2_way_q] && (s2_flags_q.owner[s2_way_q] != 1'(Thread)) |->
      s2_allocate_q);

  a_update_same_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_write && !s2_allocate_q |-> s2_way_own && s2_old_meta.domain == s2_domain_q &&
      s2_old_meta.tag == s2_tag_q && s2_old_meta.gen == s2_gen_q);

  // The new line takes the generation of the own copy's word plus one
  a_new_line_from_own_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_write && s2_allocate_q |-> s2_gen_q == s2_old_meta.gen + GenBits'(1));

  a_new_line_generation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_write && s2_allocate_q |-> s2_new_meta.gen == s2_gen_q);

  a_victim_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_allocate |-> s1_allowed[victim_rsp_i.way]);

  // A follower takes the set from an update of the same line one stage ahead
  a_follower_has_predecessor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_follow_q |-> s2_busy_q && s2_set_q == s1_op_q.entry.set &&
      s2_tag_q == s1_op_q.entry.tag && s2_domain_q == s1_op_q.entry.domain &&
      s2_sharing_q == s1_op_q.sharing);

  a_follower_values_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_busy_q && s2_follow_q |-> s3_busy_q && s3_value_q.set == s2_set_q);

  a_follower_no_value_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_follow_q |-> !value_read_o.valid);

  a_one_drop_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stale_o && refusal_o));

  // Value reads use only the ports granted with the issue
  a_value_read_granted_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      value_read_o.valid |-> s1_valid_q && s1_halves[value_read_o.half]);

  a_named_update_no_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_req_o.valid |-> !s1_op_q.entry.hit);

  a_touch_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      nru_touch_o.valid && !nru_touch_o.victim |-> s1_allowed[nru_touch_o.way]);

  // A touch names its way unless it goes with a victim request
  a_touch_victim_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      nru_touch_o.valid |-> (nru_touch_o.victim == victim_req_o.valid) &&
      (nru_touch_o.victim || s1_found));

  // An update of a domain under invalidation at issue + 2 writes nothing
  a_suppressed_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_cancel |=> s3_meta_q.en == '0 && !s3_value_q.en && !s3_allocate_q && s3_count_en_q == '0);
`endif

endmodule
