// Training queues and read-modify-write pipeline

module hlv_train
  import hlv_pkg::*;
  import hlv_train_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    // Training ignores the enable bit, because committed loads train while it is off
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_mode_t mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_busy_i,
    input logic [NumDomains-1:0] suppress_i,
    input hlv_train_push_t [NumCommitPorts-1:0] push_i,
    output hlv_lane_req_t [NumLanes-1:0] lane_req_o,
    input logic [NumLanes-1:0] lane_grant_i,
    // The walk lane never shares a lookup's reads
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NumLanes-1:0] lane_ride_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hlv_lane_value_read_t [NumLanes-1:0] lane_value_read_o,
    input hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_i,
    input hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data_i,
    output hlv_hb_write_t [NumReadCopies-1:0][NumHalfBanks-1:0] table_write_o,
    output hlv_line_write_t [NumReadCopies-1:0] lookup_write_o,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] lookup_meta_en_o,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0] lookup_value_en_o,
    output logic [NumThreads-1:0][NumSlots-1:0] counter_rd_en_o,
    output logic [NumThreads-1:0][NumSlots-1:0][CounterRowBits-1:0] counter_rd_row_o,
    input hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] counter_rd_data_i,
    output hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write_o,
    output logic [NumLanes-1:0][MaxSetBits-1:0] lane_flags_set_o,
    input hlv_line_flags_t [NumLanes-1:0] lane_flags_i,
    output hlv_line_change_t [NumLanes-1:0] line_change_o,
    output hlv_victim_req_t [NumThreads-1:0] victim_req_o,
    input hlv_victim_rsp_t [NumThreads-1:0] victim_rsp_i,
    output hlv_nru_touch_t [NumThreads-1:0] nru_touch_o,
    input hlv_walk_req_t walk_req_i,
    output logic walk_issue_o,
    output logic walk_busy_o,
    output hlv_train_event_t [NumThreads-1:0] train_event_o
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned RowBits = hlv_row_bits(Cfg);
  localparam int unsigned WalkWaitBits = $clog2(Cfg.WalkWait + 1);
  localparam logic [WalkWaitBits-1:0] WalkWait = WalkWaitBits'(Cfg.WalkWait);

  // Row and way of each half-bank's last write
  typedef logic [NumHalfBanks-1:0][RowBits-1:0] half_bank_rows_t;
  typedef logic [NumHalfBanks-1:0] half_bank_bits_t;

  // Queue heads
  logic                   [  NumThreads-1:0]      queue_request;
  logic                   [  NumThreads-1:0]      queue_urgent;
  hlv_train_entry_t       [  NumThreads-1:0]      queue_head;
  logic                   [  NumThreads-1:0]      drop_suppressed;
  logic                   [  NumThreads-1:0][1:0] drop_full;
  hlv_train_op_t          [  NumThreads-1:0]      lane_op;
  logic                   [  NumThreads-1:0]      lane_follow;
  logic                   [    NumLanes-1:0]      issue;

  // Decisions seen by every lane, and the writes of each thread lane
  hlv_train_pending_t     [    NumLanes-1:0]      pending;
  hlv_train_meta_write_t  [  NumThreads-1:0]      landing_meta;
  hlv_train_meta_write_t  [  NumThreads-1:0]      landing_forward;
  hlv_train_meta_write_t  [  NumThreads-1:0]      landed_meta;
  hlv_train_value_write_t [  NumThreads-1:0]      landing_value;
  half_bank_rows_t        [  NumThreads-1:0]      table_row;
  half_bank_bits_t        [  NumThreads-1:0]      table_way;

  // Lookups' copy of each lane's write
  hlv_train_lookup_line_t [  NumThreads-1:0]      lookup_line;

  // Lane results
  logic                   [  NumThreads-1:0]      lane_stale;
  logic                   [  NumThreads-1:0]      lane_refusal;
  logic                   [  NumThreads-1:0]      lane_cancel;
  logic                   [  NumThreads-1:0]      lane_allocation;
  logic                   [  NumThreads-1:0]      lane_written;
  logic                                           walk_lane_busy;
  logic                   [WalkWaitBits-1:0]      walk_wait_q;

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    hlv_train_queue #(
        .Cfg   (Cfg),
        .Thread(thread)
    ) u_queue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_i           (push_i),
        .suppress_i       (suppress_i),
        .init_busy_i      (init_busy_i),
        .issue_i          (issue[thread]),
        .request_o        (queue_request[thread]),
        .urgent_o         (queue_urgent[thread]),
        .head_o           (queue_head[thread]),
        .drop_suppressed_o(drop_suppressed[thread]),
        .drop_full_o      (drop_full[thread])
    );

    // Capture the mode with the update
    always_comb begin
      lane_op[thread].entry = queue_head[thread];
      lane_op[thread].last_value = mode_i.last_value;
      lane_op[thread].profile = mode_i.profile;
      lane_op[thread].sharing = mode_i.sharing;
      lane_op[thread].cap = mode_i.cap[thread];
    end

    // Request the ports of the head; a follower of the previous update needs no read
    always_comb begin
      lane_req_o[thread] = '0;
      lane_req_o[thread].valid = queue_request[thread];
      lane_req_o[thread].urgent = queue_urgent[thread];
      lane_req_o[thread].read = !lane_follow[thread];
      lane_req_o[thread].copy = 1'(thread);
      lane_req_o[thread].bank = MaxBankBits'(queue_head[thread].set[BankBits-1:0]);
      lane_req_o[thread].halves = hlv_train_halves(mode_i.sharing, queue_head[thread].hit,
                                                   queue_head[thread].way[1], 1'(thread));
      lane_req_o[thread].row = MaxRowBits'(queue_head[thread].set[SetBits-1:BankBits]);
      lane_req_o[thread].tag = queue_head[thread].tag;
      lane_req_o[thread].domain = queue_head[thread].domain;
    end

    assign issue[thread] = queue_request[thread] && lane_grant_i[thread];

    hlv_train_lane #(
        .Cfg   (Cfg),
        .Thread(thread)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .issue_i          (issue[thread]),
        .op_i             (lane_op[thread]),
        .ride_i           (lane_ride_i[thread]),
        .follow_o         (lane_follow[thread]),
        .suppress_i       (suppress_i),
        .meta_rd_data_i   (meta_rd_data_i[thread]),
        .value_rd_data_i  (value_rd_data_i[thread]),
        .flags_set_o      (lane_flags_set_o[thread]),
        .flags_i          (lane_flags_i[thread]),
        .pending_i        (pending),
        .pending_o        (pending[thread]),
        .landing_meta_o   (landing_meta[thread]),
        .landing_value_o  (landing_value[thread]),
        .landing_forward_o(landing_forward[thread]),
        .table_row_o      (table_row[thread]),
        .table_way_o      (table_way[thread]),
        .lookup_meta_en_o (lookup_meta_en_o[thread]),
        .lookup_value_en_o(lookup_value_en_o[thread]),
        .lookup_line_o    (lookup_line[thread]),
        .landed_meta_o    (landed_meta[thread]),
        .line_change_o    (line_change_o[thread]),
        .victim_req_o     (victim_req_o[thread]),
        .victim_rsp_i     (victim_rsp_i[thread]),
        .nru_touch_o      (nru_touch_o[thread]),
        .value_read_o     (lane_value_read_o[thread]),
        .counter_rd_en_o  (counter_rd_en_o[thread]),
        .counter_rd_row_o (counter_rd_row_o[thread]),
        .counter_rd_data_i(counter_rd_data_i[thread]),
        .counter_write_o  (counter_write_o[thread]),
        .stale_o          (lane_stale[thread]),
        .refusal_o        (lane_refusal[thread]),
        .cancel_o         (lane_cancel[thread]),
        .allocation_o     (lane_allocation[thread]),
        .written_o        (lane_written[thread])
    );
  end

  // Offer the walk operation
  always_comb begin
    lane_req_o[WalkLane] = '0;
    lane_req_o[WalkLane].valid = walk_req_i.valid && !init_busy_i;
    lane_req_o[WalkLane].urgent = lane_req_o[WalkLane].valid && (walk_wait_q >= WalkWait);
    lane_req_o[WalkLane].read = 1'b1;
    lane_req_o[WalkLane].bank = MaxBankBits'(walk_req_i.set[BankBits-1:0]);
    lane_req_o[WalkLane].halves = 2'b11;
    lane_req_o[WalkLane].row = MaxRowBits'(walk_req_i.set[SetBits-1:BankBits]);
  end

  assign issue[WalkLane] = lane_req_o[WalkLane].valid && lane_grant_i[WalkLane];
  assign walk_issue_o = issue[WalkLane];
  // Count a requesting walk as busy rather than an issued one. The walk ends
  // only after its last request, so the result is the same without the grant.
  assign walk_busy_o = walk_req_i.valid || walk_lane_busy;
  assign lane_value_read_o[WalkLane] = '0;

  // Count the cycles the walk operation waits; the grant only selects
  logic [WalkWaitBits-1:0] walk_wait_held;

  always_comb begin
    if (!lane_req_o[WalkLane].valid) begin
      walk_wait_held = '0;
    end else if (walk_wait_q != WalkWait) begin
      walk_wait_held = walk_wait_q + 1'b1;
    end else begin
      walk_wait_held = walk_wait_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else begin
      walk_wait_q <= issue[WalkLane] ? '0 : walk_wait_held;
    end
  end

  hlv_train_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue[WalkLane]),
      .walk_i        (walk_req_i),
      .meta_rd_data_i(meta_rd_data_i),
      .flags_set_o   (lane_flags_set_o[WalkLane]),
      .flags_i       (lane_flags_i[WalkLane]),
      .pending_i     (pending),
      .landing_meta_i(landing_forward),
      .landed_meta_i (landed_meta),
      .pending_o     (pending[WalkLane]),
      .line_change_o (line_change_o[WalkLane]),
      .busy_o        (walk_lane_busy)
  );

  // Write each copy from its own thread lane only. The data goes to every half-bank of the
  // copy, and only the enables select the one that holds the line. Each half-bank keeps
  // the row and way of its own last write.
  always_comb begin
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        table_write_o[copy][half_bank].row = MaxRowBits'(table_row[copy][half_bank]);
        table_write_o[copy][half_bank].value_way = table_way[copy][half_bank];
        table_write_o[copy][half_bank].values = landing_value[copy].values;
        table_write_o[copy][half_bank].value_en = landing_value[copy].en &&
            (landing_value[copy].set[BankBits-1:0] == BankBits'(half_bank / 2)) &&
            (landing_value[copy].way[1] == 1'(half_bank % 2));
        for (int way = 0; way < WaysPerHalf; way++) begin
          table_write_o[copy][half_bank].meta[way] =
              landing_meta[copy].meta[(half_bank%2)*WaysPerHalf+way];
          table_write_o[copy][half_bank].meta_en[way] =
              landing_meta[copy].en[(half_bank%2)*WaysPerHalf+way] &&
              (landing_meta[copy].set[BankBits-1:0] == BankBits'(half_bank / 2));
        end
      end
    end
  end

  // Hand each lane's copy of its write to the lookups once per copy, with the
  // values of the table write. The lane drives the half-bank enables.
  always_comb begin
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      lookup_write_o[copy].row = lookup_line[copy].row;
      lookup_write_o[copy].meta = lookup_line[copy].meta;
      lookup_write_o[copy].value_way = lookup_line[copy].way;
      lookup_write_o[copy].values = landing_value[copy].values;
    end
  end

  // Events
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      train_event_o[thread].queue_full = drop_full[thread];
      train_event_o[thread].stale = lane_stale[thread];
      train_event_o[thread].suppressed = 2'(drop_suppressed[thread]) + 2'(lane_cancel[thread]);
      train_event_o[thread].allocation = lane_allocation[thread];
      train_event_o[thread].refusal = lane_refusal[thread];
      train_event_o[thread].written = lane_written[thread];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_assert
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_grant_i[lane] |-> lane_req_o[lane].valid);

    a_no_request_in_init :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_busy_i |-> !lane_req_o[lane].valid);
  end

  // Copy T holds only what lane T writes
  for (genvar copy = 0; copy < NumReadCopies; copy++) begin : g_copy_assert
    for (genvar half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin : g_hb_assert
      for (genvar way = 0; way < WaysPerHalf; way++) begin : g_way_assert
        a_meta_write_own_lane :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            table_write_o[copy][half_bank].meta_en[way] |->
            landing_meta[copy].en[(half_bank%2)*WaysPerHalf+way] &&
            (landing_meta[copy].set[BankBits-1:0] == BankBits'(half_bank / 2)) &&
            (table_write_o[copy][half_bank].meta[way] ==
             landing_meta[copy].meta[(half_bank%2)*WaysPerHalf+way]));
      end

      a_value_write_own_lane :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          table_write_o[copy][half_bank].value_en |-> landing_value[copy].en &&
          (table_write_o[copy][half_bank].values == landing_value[copy].values));

      // Consumers may take the values of a copy's write from any half-bank, and its meta
      // words from any half-bank of the same half. The row and way are the half-bank's own.
      a_write_data_common :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          table_write_o[copy][half_bank].meta == table_write_o[copy][half_bank%2].meta &&
          table_write_o[copy][half_bank].values == table_write_o[copy][0].values);

      a_write_row_landing :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          table_write_o[copy][half_bank].meta_en != '0 |->
          table_write_o[copy][half_bank].row ==
          MaxRowBits'(landing_meta[copy].set[SetBits-1:BankBits]) &&
          table_write_o[copy][half_bank].value_way == landing_value[copy].way[0]);

      // The lookups' copy of the write agrees with the table write
      a_lookup_write_enables :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lookup_meta_en_o[copy][half_bank] == table_write_o[copy][half_bank].meta_en &&
          lookup_value_en_o[copy][half_bank] == table_write_o[copy][half_bank].value_en);

      a_lookup_write_meta :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          table_write_o[copy][half_bank].meta_en != '0 |->
          lookup_write_o[copy].row == table_write_o[copy][half_bank].row &&
          table_write_o[copy][half_bank].meta == {WaysPerHalf{lookup_write_o[copy].meta}});

      a_lookup_write_values :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          table_write_o[copy][half_bank].value_en |->
          lookup_write_o[copy].value_way == table_write_o[copy][half_bank].value_way &&
          lookup_write_o[copy].values == table_write_o[copy][half_bank].values);

      a_value_write_has_meta :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          table_write_o[copy][half_bank].value_en |-> table_write_o[copy][half_bank].meta_en != '0);
    end
  end

  logic [NumThreads-1:0] unread_issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_issue_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        unread_issue_q[thread] <= issue[thread] && !lane_req_o[thread].read;
      end
    end
  end

  // The walk request holds its set until the operation issues
  logic walk_waiting_q;
  logic [MaxSetBits-1:0] walk_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_waiting_q <= 1'b0;
      walk_set_q <= '0;
    end else begin
      walk_waiting_q <= walk_req_i.valid && !walk_issue_o;
      walk_set_q <= walk_req_i.set;
    end
  end

  a_walk_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_waiting_q |-> walk_req_i.valid && walk_req_i.set == walk_set_q);

  a_walk_issue_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_issue_o |-> walk_req_i.valid);

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    // An update issued without a read never reads values
    a_unread_no_value_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unread_issue_q[thread] |-> !lane_value_read_o[thread].valid);
  end

  // Keep the issue history in flops that reset clears. A reset empties the lane, and
  // $past would still show the issue of a lost update after the release.
  logic [NumThreads-1:0][2:0] issue_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_history_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        issue_history_q[thread] <= {issue_history_q[thread][1:0], issue[thread]};
      end
    end
  end

  // Written three cycles after issue unless dropped on the way
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_finish_assert
    a_issued_update_finished :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_history_q[thread][2] |->
        lane_written[thread] || $past(lane_cancel[thread]) ||
        $past(lane_stale[thread] || lane_refusal[thread], 2));
  end
`endif

endmodule
