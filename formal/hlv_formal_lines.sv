// Line uniqueness proof

module hlv_formal_lines
  import hlv_pkg::*;
  import hlv_train_pkg::*;
#(
    localparam hlv_cfg_t Cfg = HlvCfgFormal,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_mode_t mode_i,
    input logic init_busy_i,
    input logic [NumDomains-1:0] suppress_i,
    input hlv_train_push_t [NumCommitPorts-1:0] push_i,
    input logic [NumLanes-1:0] lane_grant_i,
    input logic [NumLanes-1:0] lane_ride_i,
    input hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_free_i,
    input hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data_i,
    input hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] counter_rd_data_i,
    input hlv_walk_req_t walk_req_i
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned RowBits = hlv_row_bits(Cfg);
  localparam int unsigned NumSets = 1 << SetBits;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;

  // Domain and tag of a line. The generation is left free, because it only
  // decides whether an update that names a way is applied or dropped.
  typedef struct packed {
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
  } line_key_t;

  // Units under proof
  hlv_lane_req_t [NumLanes-1:0] lane_req;
  hlv_lane_value_read_t [NumLanes-1:0] lane_value_read;
  hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data;
  hlv_hb_write_t [NumReadCopies-1:0][NumHalfBanks-1:0] table_write;
  logic [NumThreads-1:0][NumSlots-1:0] counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][CounterRowBits-1:0] counter_rd_row;
  hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write;
  logic [NumLanes-1:0][MaxSetBits-1:0] lane_flags_set;
  hlv_line_flags_t [NumLanes-1:0] lane_flags;
  hlv_line_change_t [NumLanes-1:0] line_change;
  hlv_line_flags_t [NumLookupPorts-1:0] lookup_flags;
  hlv_victim_req_t [NumThreads-1:0] victim_req;
  hlv_victim_rsp_t [NumThreads-1:0] victim_rsp;
  hlv_nru_touch_t [NumThreads-1:0] nru_touch;
  logic [NumThreads-1:0][$clog2(NumWays * NumSets + 1)-1:0] occupancy;
  logic partition_clear;
  logic walk_issue;
  logic walk_busy;
  hlv_train_event_t [NumThreads-1:0] train_event;

  hlv_train #(
      .Cfg(Cfg)
  ) u_train (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mode_i           (mode_i),
      .init_busy_i      (init_busy_i),
      .suppress_i       (suppress_i),
      .push_i           (push_i),
      .lane_req_o       (lane_req),
      .lane_grant_i     (lane_grant_i),
      .lane_ride_i      (lane_ride_i),
      .lane_value_read_o(lane_value_read),
      .meta_rd_data_i   (meta_rd_data),
      .value_rd_data_i  (value_rd_data_i),
      .table_write_o    (table_write),
      .lookup_write_o   (),
      .lookup_meta_en_o (),
      .lookup_value_en_o(),
      .counter_rd_en_o  (counter_rd_en),
      .counter_rd_row_o (counter_rd_row),
      .counter_rd_data_i(counter_rd_data_i),
      .counter_write_o  (counter_write),
      .lane_flags_set_o (lane_flags_set),
      .lane_flags_i     (lane_flags),
      .line_change_o    (line_change),
      .victim_req_o     (victim_req),
      .victim_rsp_i     (victim_rsp),
      .nru_touch_o      (nru_touch),
      .walk_req_i       (walk_req_i),
      .walk_issue_o     (walk_issue),
      .walk_busy_o      (walk_busy),
      .train_event_o    (train_event)
  );

  hlv_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_flags_set_i('0),
      .lookup_flags_o    (lookup_flags),
      .lane_flags_set_i  (lane_flags_set),
      .lane_flags_o      (lane_flags),
      .line_change_i     (line_change),
      .partition_clear_i (partition_clear),
      .victim_req_i      (victim_req),
      .victim_rsp_o      (victim_rsp),
      .nru_touch_i       (nru_touch),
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

  // Walk only the sets of the configuration, as the mode sequencing proof
  // shows of hlv_ctx. The initialization sweep and the commits are left free,
  // because the queue heads are free.
  always_comb begin
    if (rst_ni) begin
      assume (32'(walk_req_i.set) < NumSets);
    end
  end

  // Sequence the sharing mode as the mode sequencing proof shows of hlv_ctx.
  // Partitioned mode takes effect at once and the lines outside their owner's
  // half are cleared two cycles later. Shared mode returns only after that
  // clear.
  logic shared;
  logic shared_q;
  logic [1:0] fell_q;

  assign shared = (mode_i.sharing == SharingShared);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_q <= 1'b0;
      fell_q   <= '0;
    end else begin
      shared_q <= shared;
      fell_q   <= {fell_q[0], shared_q && !shared};
    end
  end

  assign partition_clear = fell_q[1];

  always_comb begin
    if (rst_ni) begin
      assume (!shared || (fell_q == '0));
    end
  end

  // Grant only requests and never one read port twice, as the arbiter proof
  // shows: a walk operation holds every port of its bank in both copies
  logic [NumThreads-1:0] lane_reads;
  logic walk_granted;

  always_comb begin
    walk_granted = lane_grant_i[WalkLane] && lane_req[WalkLane].valid;
    for (int lane = 0; lane < NumThreads; lane++) begin
      lane_reads[lane] = lane_grant_i[lane] && lane_req[lane].read;
    end
    if (rst_ni) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        assume (!lane_grant_i[lane] || lane_req[lane].valid);
        assume (!lane_ride_i[lane] || (lane_grant_i[lane] && lane_req[lane].read));
      end
      assume (!lane_ride_i[WalkLane]);
      for (int lane = 0; lane < NumThreads; lane++) begin
        assume (!(walk_granted && lane_reads[lane] && lane_req[lane].halves != '0 &&
                  bank_t'(lane_req[lane].bank) == bank_t'(lane_req[WalkLane].bank)));
      end
    end
  end

  // Watch one set, chosen freely at the start. Every set is read and written
  // alike, so the rule holds for all sets when it holds for any one of them.
  logic [SetBits-1:0] watch_set_q;

  always_ff @(posedge clk_i) begin
    watch_set_q <= watch_set_q;
  end

  // Model the domain and tag fields of the watched set in both copies
  line_key_t [NumReadCopies-1:0][NumWays-1:0] line_key_q;

  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        for (int way = 0; way < WaysPerHalf; way++) begin
          if (table_write[copy][half_bank].meta_en[way] &&
              {row_t'(table_write[copy][half_bank].row), bank_t'(half_bank / 2)} == watch_set_q) begin
            line_key_q[copy][(half_bank%2)*WaysPerHalf+way] <= '{
                domain: table_write[copy][half_bank].meta[way].domain,
                tag: table_write[copy][half_bank].meta[way].tag
            };
          end
        end
      end
    end
  end

  // Serve the reads a cycle later. A read of another set, of a row written at
  // the same edge, of a way outside the halves read and the other fields
  // return free data.
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] read_en;
  row_t [NumReadCopies-1:0][NumHalfBanks-1:0] read_row;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] read_en_q;
  row_t [NumReadCopies-1:0][NumHalfBanks-1:0] read_row_q;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] collide_q;

  always_comb begin
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        read_en[copy][half_bank]  = 1'b0;
        read_row[copy][half_bank] = '0;
        if (lane_reads[copy] && bank_t'(lane_req[copy].bank) == bank_t'(half_bank / 2) &&
            lane_req[copy].halves[half_bank%2]) begin
          read_en[copy][half_bank]  = 1'b1;
          read_row[copy][half_bank] = row_t'(lane_req[copy].row);
        end
        if (walk_granted && bank_t'(lane_req[WalkLane].bank) == bank_t'(half_bank / 2)) begin
          read_en[copy][half_bank]  = 1'b1;
          read_row[copy][half_bank] = row_t'(lane_req[WalkLane].row);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_en_q  <= '0;
      read_row_q <= '0;
      collide_q  <= '0;
    end else begin
      read_en_q  <= read_en;
      read_row_q <= read_row;
      for (int copy = 0; copy < NumReadCopies; copy++) begin
        for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
          for (int way = 0; way < WaysPerHalf; way++) begin
            collide_q[copy][half_bank][way] <= table_write[copy][half_bank].meta_en[way] &&
                row_t'(table_write[copy][half_bank].row) == read_row[copy][half_bank];
          end
        end
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        for (int way = 0; way < WaysPerHalf; way++) begin
          line_key_t key;
          meta_rd_data[copy][half_bank][way] = meta_free_i[copy][half_bank][way];
          if (read_en_q[copy][half_bank] && !collide_q[copy][half_bank][way] &&
              {read_row_q[copy][half_bank], bank_t'(half_bank / 2)} == watch_set_q) begin
            key = line_key_q[copy][(half_bank%2)*WaysPerHalf+way];
            meta_rd_data[copy][half_bank][way].domain = key.domain;
            meta_rd_data[copy][half_bank][way].tag = key.tag;
          end
        end
      end
    end
  end

  // Find two valid lines of one owner with the same domain and tag in the set
  logic [NumWays-1:0] line_valid;
  logic [NumWays-1:0] line_owner;
  logic duplicate;
  logic shared_key;
  logic full_set;

  assign line_valid = u_alloc.valid_q[watch_set_q];
  assign line_owner = u_alloc.owner_q[watch_set_q];

  always_comb begin
    duplicate  = 1'b0;
    shared_key = 1'b0;
    for (int first = 0; first < NumWays; first++) begin
      for (int second = first + 1; second < NumWays; second++) begin
        logic same_key;
        same_key = line_valid[first] && line_valid[second] &&
            line_key_q[line_owner[first]][first] == line_key_q[line_owner[second]][second];
        if (same_key && line_owner[first] == line_owner[second]) begin
          duplicate = 1'b1;
        end
        if (same_key && line_owner[first] != line_owner[second]) begin
          shared_key = 1'b1;
        end
      end
    end
    full_set = line_valid == '1 && (line_owner == '0 || line_owner == '1);
  end

  // A thread never holds two valid lines of one domain and tag in a set
  a_one_line_per_key :
  assert property (@(posedge clk_i) !rst_ni || !duplicate);

  // Keep every line in its owner's half once partitioned mode has settled
  localparam logic [NumWays-1:0] WayHalf = 4'b1100;

  logic settled;

  assign settled = !shared && !shared_q && (fell_q == '0);

  a_lines_in_own_half :
  assert property (@(posedge clk_i) !rst_ni || !settled ||
      (line_valid & (line_owner ^ WayHalf)) == '0);

  // Keep the words an update holds in S2 equal to its own copy in the ways it
  // read, so that a follower starts from the copy as written
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_word
    logic [NumWays-1:0] read_s2_q;
    logic [NumWays-1:0] word_agrees;

    always_ff @(posedge clk_i) begin
      if (u_train.g_thread[thread].u_lane.s1_valid_q) begin
        read_s2_q <= u_train.g_thread[thread].u_lane.s1_read;
      end
    end

    always_comb begin
      for (int way = 0; way < NumWays; way++) begin
        word_agrees[way] = !read_s2_q[way] ||
            (u_train.g_thread[thread].u_lane.s2_word_q[way].domain == line_key_q[thread][way].domain &&
             u_train.g_thread[thread].u_lane.s2_word_q[way].tag == line_key_q[thread][way].tag);
      end
    end

    // An update of a line carries the domain and tag of the word it writes
    a_update_own_key :
    assert property (@(posedge clk_i) !rst_ni || !u_train.g_thread[thread].u_lane.s2_valid_q ||
        u_train.g_thread[thread].u_lane.s2_allocate_q ||
        (u_train.g_thread[thread].u_lane.s2_old_meta.domain ==
         u_train.g_thread[thread].u_lane.s2_domain_q &&
         u_train.g_thread[thread].u_lane.s2_old_meta.tag ==
         u_train.g_thread[thread].u_lane.s2_tag_q));

    a_word_from_copy :
    assert property (@(posedge clk_i) !rst_ni || !u_train.g_thread[thread].u_lane.s2_busy_q ||
        u_train.g_thread[thread].u_lane.s2_set_q[SetBits-1:0] != watch_set_q || word_agrees == '1);
  end

  // Keep the writes, flop changes and value reads within the limits that the
  // isolation proof assumes of the training unit
  function automatic logic at_most_one(logic [15:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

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
      lane_grant_q <= lane_grant_i;
      lane_ride_q  <= lane_ride_i;
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_read_q[lane]   <= lane_req[lane].read;
        lane_halves_q[lane] <= lane_req[lane].halves;
      end
    end
  end

  for (genvar copy = 0; copy < NumReadCopies; copy++) begin : g_copy
    logic [NumHalfBanks-1:0][WaysPerHalf-1:0] meta_written;
    logic [NumHalfBanks-1:0] values_written;
    logic [NumHalfBanks-1:0] data_common;

    always_comb begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        meta_written[half_bank] = table_write[copy][half_bank].meta_en;
        values_written[half_bank] = table_write[copy][half_bank].value_en;
        data_common[half_bank] = table_write[copy][half_bank].meta ==
            table_write[copy][half_bank%2].meta &&
            table_write[copy][half_bank].values == table_write[copy][0].values;
      end
    end

    a_one_write_per_copy :
    assert property (@(posedge clk_i) !rst_ni || (at_most_one(
        16'(meta_written)
    ) && at_most_one(
        16'(values_written)
    )));

    a_write_data_common :
    assert property (@(posedge clk_i) !rst_ni || data_common == '1);
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    a_value_read_granted :
    assert property (@(posedge clk_i) !rst_ni || !lane_value_read[lane].valid ||
        (lane != WalkLane && lane_grant_q[lane] && lane_read_q[lane] && !lane_ride_q[lane] &&
         lane_halves_q[lane][lane_value_read[lane].half]));
  end

  a_flop_changes :
  assert property (@(posedge clk_i) !rst_ni || (!line_change[WalkLane].allocate &&
      (!line_change[0].allocate || line_change[0].clear == '0) &&
      (!line_change[1].allocate || line_change[1].clear == '0)));

  a_lane_own_copy :
  assert property (@(posedge clk_i) !rst_ni || ((!lane_req[0].valid || !lane_req[0].copy) &&
      (!lane_req[1].valid || lane_req[1].copy)));

  // Reach the same key in both threads, a set full of one thread's lines, and an
  // update that finds the line an older update of its thread is still allocating
  c_key_in_both_threads :
  cover property (@(posedge clk_i) rst_ni && shared_key);

  c_full_set :
  cover property (@(posedge clk_i) rst_ni && full_set);

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    c_found_in_flight :
    cover property (@(posedge clk_i) rst_ni &&
        u_train.g_thread[thread].u_lane.s1_valid_q &&
        !u_train.g_thread[thread].u_lane.s1_op_q.entry.hit &&
        u_train.g_thread[thread].u_lane.s1_found &&
        u_train.g_thread[thread].u_lane.s2_valid_q &&
        u_train.g_thread[thread].u_lane.s2_allocate_q &&
        u_train.g_thread[thread].u_lane.s2_set_q[SetBits-1:0] == watch_set_q &&
        u_train.g_thread[thread].u_lane.s2_set_q ==
        u_train.g_thread[thread].u_lane.s1_op_q.entry.set &&
        u_train.g_thread[thread].u_lane.s2_domain_q ==
        u_train.g_thread[thread].u_lane.s1_op_q.entry.domain &&
        u_train.g_thread[thread].u_lane.s2_tag_q ==
        u_train.g_thread[thread].u_lane.s1_op_q.entry.tag);
  end

endmodule
