// Training update bound proof

module hlv_formal_train
  import hlv_pkg::*;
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
    input hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_i,
    input hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data_i,
    input hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] counter_rd_data_i,
    input hlv_walk_req_t walk_req_i,
    input logic partition_clear_i,
    input logic [NumCommitPorts-1:0] watch_i
);

  localparam int unsigned Depth = Cfg.TrainQueueDepth;
  localparam int unsigned FillBits = $clog2(Depth + 1);
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned WalkWaitBits = $clog2(Cfg.WalkWait + 1);
  // Use the bound of the queue's own assertion, which ends with the line write after issue
  localparam int unsigned IssueWait = Cfg.UrgentWait + 2;
  localparam int unsigned WriteBound = (Depth + NumCommitPorts) * IssueWait + 3;
  localparam int unsigned HeadBound = WriteBound - 3;
  // The arbiter proof shows that an urgent update is refused at most once in a row
  localparam int unsigned UrgentDenials = 1;
  localparam int unsigned AgeBits = 7;

  typedef logic [AgeBits-1:0] age_t;

  // Units under proof
  hlv_lane_req_t [NumLanes-1:0] lane_req;
  hlv_lane_value_read_t [NumLanes-1:0] lane_value_read;
  hlv_hb_write_t [NumReadCopies-1:0][NumHalfBanks-1:0] table_write;
  logic [NumLanes-1:0][MaxSetBits-1:0] lane_flags_set;
  hlv_line_flags_t [NumLanes-1:0] lane_flags;
  hlv_line_change_t [NumLanes-1:0] line_change;
  hlv_line_flags_t [NumLookupPorts-1:0] lookup_flags;
  logic [NumThreads-1:0][NumSlots-1:0] counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][CounterRowBits-1:0] counter_rd_row;
  hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write;
  hlv_victim_req_t [NumThreads-1:0] victim_req;
  hlv_victim_rsp_t [NumThreads-1:0] victim_rsp;
  hlv_nru_touch_t [NumThreads-1:0] nru_touch;
  logic [NumThreads-1:0][$clog2(NumWays * (1 << Cfg.SetBits) + 1)-1:0] occupancy;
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
      .meta_rd_data_i   (meta_rd_data_i),
      .value_rd_data_i  (value_rd_data_i),
      .table_write_o    (table_write),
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
      .partition_clear_i (partition_clear_i),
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

  // Keep the initialization sweep to the cycles after reset, as the mode
  // sequencing proof shows of hlv_ctx. No commit is taken in the first cycle,
  // while ready is low, or during the sweep, when the VPQ is empty.
  logic first_q;
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      init_done_q <= 1'b0;
    end else begin
      first_q <= 1'b0;
      if (!init_busy_i && !first_q) begin
        init_done_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(init_done_q && init_busy_i));
      for (int port = 0; port < NumCommitPorts; port++) begin
        assume (!((first_q || init_busy_i) && push_i[port].valid));
      end
    end
  end

  // Grant only requests, and an urgent update within the denials the arbiter allows
  logic [NumThreads-1:0][1:0] denied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denied_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (lane_req[thread].urgent && !lane_grant_i[thread]) begin
          denied_q[thread] <= denied_q[thread] + 1'b1;
        end else begin
          denied_q[thread] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        assume (!lane_grant_i[lane] || lane_req[lane].valid);
      end
    end
  end

  // The lane proof goes without the denial limit, because the arbiter proof
  // rests on the walk's wait that the lane proof shows
`ifdef HLV_FORMAL_CUT
  always_comb begin
    if (rst_ni) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        assume (!(lane_req[thread].urgent && !lane_grant_i[thread] &&
                  32'(denied_q[thread]) >= UrgentDenials));
      end
    end
  end
`endif

  // Count the cycles the walk operation waits, as the arbiter proof does
  logic [WalkWaitBits-1:0] walk_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else if (lane_grant_i[WalkLane] || !lane_req[WalkLane].valid) begin
      walk_wait_q <= '0;
    end else if (32'(walk_wait_q) != Cfg.WalkWait) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end

  // A walk operation is urgent only after waiting, which the arbiter proof assumes
  a_walk_urgent_waited :
  assert property (@(posedge clk_i) !rst_ni || !lane_req[WalkLane].urgent ||
      (lane_req[WalkLane].valid && 32'(walk_wait_q) >= Cfg.WalkWait));

  // Tie the lane's keep decision to an operation in S1. The bound proof frees this
  // decision with a cutpoint and assumes the link, which the lane proof asserts.
  logic [NumThreads-1:0] keep_issued;

  assign keep_issued[0] = !u_train.g_thread[0].u_lane.s1_keep ||
      u_train.g_thread[0].u_lane.s1_valid_q;
  assign keep_issued[1] = !u_train.g_thread[1].u_lane.s1_keep ||
      u_train.g_thread[1].u_lane.s1_valid_q;

`ifdef HLV_FORMAL_CUT
  always_comb begin
    if (rst_ni) begin
      assume (&keep_issued);
    end
  end
`else
  a_keep_issued :
  assert property (@(posedge clk_i) !rst_ni || &keep_issued);
`endif

  // Pick one pushed update to follow
  typedef enum logic [2:0] {
    WatchIdle,
    WatchStage,
    WatchQueue,
    WatchLane,
    WatchDone
  } watch_state_e;

  watch_state_e                    watch_state_q;
  logic                            watch_thread_q;
  logic                            watch_slot_q;
  hlv_train_entry_t                watch_entry_q;
  age_t                            age_q;
  logic             [FillBits-1:0] ahead_q;
  logic             [         1:0] lane_stage_q;

  logic                            start;
  logic                            start_thread;
  logic                            start_slot;
  hlv_train_entry_t                start_entry;

  always_comb begin
    start = 1'b0;
    start_thread = 1'b0;
    start_slot = 1'b0;
    start_entry = '0;
    for (int port = 0; port < NumCommitPorts; port++) begin
      if (!start && watch_i[port] && push_i[port].valid) begin
        start = 1'b1;
        start_thread = push_i[port].thread;
        start_entry = push_i[port].entry;
        start_slot = (port == 1) && push_i[0].valid && (push_i[0].thread == push_i[1].thread);
      end
    end
  end

  // Observe the watched thread's queue and lane
  logic             [FillBits-1:0] count;
  logic             [ PtrBits-1:0] read_ptr;
  logic             [ PtrBits-1:0] write_ptr;
  hlv_train_entry_t [   Depth-1:0] fifo;
  logic             [         1:0] stage_valid;
  hlv_train_entry_t [         1:0] stage_entry;
  hlv_train_entry_t                head;
  logic                            pop;
  logic                            pop_fifo;
  logic                            pop_stage;
  logic             [         1:0] drop_full;
  logic                            lane_stale;
  logic                            lane_refusal;
  logic                            lane_cancel;
  logic                            lane_written;

  always_comb begin
    if (watch_thread_q) begin
      count = u_train.g_thread[1].u_queue.count_q;
      read_ptr = u_train.g_thread[1].u_queue.read_ptr_q;
      write_ptr = u_train.g_thread[1].u_queue.write_ptr_q;
      fifo = u_train.g_thread[1].u_queue.fifo_q;
      stage_valid = u_train.g_thread[1].u_queue.stage_valid_q;
      stage_entry = u_train.g_thread[1].u_queue.stage_entry_q;
      head = u_train.g_thread[1].u_queue.head_o;
      pop = u_train.g_thread[1].u_queue.pop;
      pop_fifo = u_train.g_thread[1].u_queue.pop_fifo;
      pop_stage = u_train.g_thread[1].u_queue.pop_stage;
      drop_full = u_train.g_thread[1].u_queue.drop_full_o;
      lane_stale = u_train.g_thread[1].u_lane.stale_o;
      lane_refusal = u_train.g_thread[1].u_lane.refusal_o;
      lane_cancel = u_train.g_thread[1].u_lane.cancel_o;
      lane_written = u_train.g_thread[1].u_lane.written_o;
    end else begin
      count = u_train.g_thread[0].u_queue.count_q;
      read_ptr = u_train.g_thread[0].u_queue.read_ptr_q;
      write_ptr = u_train.g_thread[0].u_queue.write_ptr_q;
      fifo = u_train.g_thread[0].u_queue.fifo_q;
      stage_valid = u_train.g_thread[0].u_queue.stage_valid_q;
      stage_entry = u_train.g_thread[0].u_queue.stage_entry_q;
      head = u_train.g_thread[0].u_queue.head_o;
      pop = u_train.g_thread[0].u_queue.pop;
      pop_fifo = u_train.g_thread[0].u_queue.pop_fifo;
      pop_stage = u_train.g_thread[0].u_queue.pop_stage;
      drop_full = u_train.g_thread[0].u_queue.drop_full_o;
      lane_stale = u_train.g_thread[0].u_lane.stale_o;
      lane_refusal = u_train.g_thread[0].u_lane.refusal_o;
      lane_cancel = u_train.g_thread[0].u_lane.cancel_o;
      lane_written = u_train.g_thread[0].u_lane.written_o;
    end
  end

  // Decide where the watched update goes this cycle
  logic watch_head;
  logic watch_popped;
  logic watch_full_drop;
  logic watch_finished;
  logic [FillBits-1:0] ahead_next;

  always_comb begin
    watch_head = (watch_state_q == WatchStage) ? (!watch_slot_q && count == '0) :
                 (watch_state_q == WatchQueue) && (ahead_q == '0);
    watch_popped = watch_head && pop;
    watch_full_drop = (watch_state_q == WatchStage) && !watch_popped &&
        (32'(drop_full) > ((!watch_slot_q && stage_valid[1]) ? 32'd1 : 32'd0));
    ahead_next = count - FillBits'(pop_fifo) + FillBits'(watch_slot_q && !pop_stage);
    watch_finished = watch_full_drop || (watch_popped && !u_train.issue[watch_thread_q]) ||
        ((watch_state_q == WatchLane) &&
         ((lane_stage_q == 2'd1 && (lane_stale || lane_refusal)) ||
          (lane_stage_q == 2'd2 && lane_cancel) || (lane_stage_q == 2'd3)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_state_q <= WatchIdle;
      watch_thread_q <= 1'b0;
      watch_slot_q <= 1'b0;
      age_q <= '0;
      ahead_q <= '0;
      lane_stage_q <= '0;
    end else begin
      if (watch_state_q != WatchIdle && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      case (watch_state_q)
        WatchIdle: begin
          if (start) begin
            watch_state_q <= WatchStage;
            watch_thread_q <= start_thread;
            watch_slot_q <= start_slot;
            age_q <= age_t'(1);
          end
        end
        WatchStage, WatchQueue: begin
          if (watch_finished) begin
            watch_state_q <= WatchDone;
          end else if (watch_popped) begin
            watch_state_q <= WatchLane;
            lane_stage_q  <= 2'd1;
          end else if (watch_state_q == WatchStage) begin
            watch_state_q <= WatchQueue;
            ahead_q <= ahead_next;
          end else if (pop) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        WatchLane: begin
          if (watch_finished) begin
            watch_state_q <= WatchDone;
          end else begin
            lane_stage_q <= lane_stage_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_state_q == WatchIdle && start) begin
      watch_entry_q <= start_entry;
    end
  end

  // The watched update is finished within the bound
  a_update_bound :
  assert property (@(posedge clk_i) !rst_ni || watch_state_q == WatchIdle ||
      watch_state_q == WatchDone || 32'(age_q) <= WriteBound);

  a_head_bound :
  assert property (@(posedge clk_i) !rst_ni ||
      !(watch_state_q == WatchStage || watch_state_q == WatchQueue) || 32'(age_q) <= HeadBound);

  // An issued update that was not dropped is written three cycles after issue
  a_written :
  assert property (@(posedge clk_i) !rst_ni ||
      !(watch_state_q == WatchLane && lane_stage_q == 2'd3) || lane_written);

  // Reach a written update, and one issued behind two urgent updates
  c_written :
  cover property (@(posedge clk_i) rst_ni && watch_state_q == WatchLane && lane_stage_q == 2'd3 &&
      lane_written);

  c_issued_late :
  cover property (@(posedge clk_i) rst_ni && watch_state_q == WatchLane && lane_stage_q == 2'd1 &&
      32'(age_q) > 2 * IssueWait);

  // The watched update keeps its place and its contents
  a_stage_entry :
  assert property (@(posedge clk_i) !rst_ni || watch_state_q != WatchStage ||
      (stage_valid[watch_slot_q] && stage_entry[watch_slot_q] == watch_entry_q));

  a_queue_entry :
  assert property (@(posedge clk_i) !rst_ni ||
      !(watch_state_q == WatchQueue && ahead_q == '0) || (count != '0 && head == watch_entry_q));

  // Keep the pointers apart by the count, and the watched update in its slot
  function automatic logic [PtrBits-1:0] ptr_add(logic [PtrBits-1:0] ptr, logic [FillBits-1:0] add);
    return PtrBits'((32'(ptr) + 32'(add)) % Depth);
  endfunction

  // Check both queues, so that a newly watched thread starts from a sound queue
  logic [NumThreads-1:0] pointers_apart;

  assign pointers_apart[0] = 32'(u_train.g_thread[0].u_queue.count_q) <= Depth &&
      u_train.g_thread[0].u_queue.write_ptr_q ==
      ptr_add(
      u_train.g_thread[0].u_queue.read_ptr_q, u_train.g_thread[0].u_queue.count_q
  );
  assign pointers_apart[1] = 32'(u_train.g_thread[1].u_queue.count_q) <= Depth &&
      u_train.g_thread[1].u_queue.write_ptr_q ==
      ptr_add(
      u_train.g_thread[1].u_queue.read_ptr_q, u_train.g_thread[1].u_queue.count_q
  );

  a_queue_pointers :
  assert property (@(posedge clk_i) !rst_ni || &pointers_apart);

  a_queue_slot :
  assert property (@(posedge clk_i) !rst_ni || watch_state_q != WatchQueue || fifo[ptr_add(
      read_ptr, ahead_q
  )] == watch_entry_q);

  a_ahead_in_queue :
  assert property (@(posedge clk_i) !rst_ni || watch_state_q != WatchQueue || ahead_q < count);

endmodule
