// Training unit testbench

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module hlv_train_tb;
  import hlv_pkg::*;
  import hlv_train_ref_pkg::*;

  localparam hlv_cfg_t Cfg = HlvCfgDefault;
  localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg);
  localparam int unsigned NumBanks = hlv_num_banks(Cfg);
  localparam int unsigned NumSets = 1 << Cfg.SetBits;
  localparam int unsigned RowBits = hlv_row_bits(Cfg);
  localparam int unsigned MetaRows = 1 << RowBits;
  localparam int unsigned ValueRows = MetaRows * WaysPerHalf;
  localparam int unsigned QueueDepth = Cfg.TrainQueueDepth;
  localparam int unsigned UrgentLevel = Cfg.UrgentLevel;
  localparam int unsigned UrgentWait = Cfg.UrgentWait;
  localparam int unsigned WalkWait = Cfg.WalkWait;
  localparam int unsigned InitCycles = CounterRows;
  localparam int unsigned OccupancyBits = $clog2(NumWays * NumSets + 1);
  localparam longint GlobalCycleLimit = 600000;
  localparam int unsigned DrainLimit = 4000;
  localparam int unsigned MaxMessages = 12;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Unit ports
  // Tests write the mode and the environment releases a held return to shared mode
  /* verilator lint_off MULTIDRIVEN */
  hlv_mode_t mode;
  /* verilator lint_on MULTIDRIVEN */
  logic init_busy;
  logic [NumDomains-1:0] suppress;
  hlv_train_push_t [NumCommitPorts-1:0] push;
  hlv_lane_req_t [NumLanes-1:0] lane_req;
  logic [NumLanes-1:0] lane_grant;
  logic [NumLanes-1:0] lane_ride;
  hlv_lane_value_read_t [NumLanes-1:0] lane_value_read;
  hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data;
  hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data;
  hlv_hb_write_t [NumReadCopies-1:0][NumHalfBanks-1:0] table_write;
  logic [NumThreads-1:0][NumSlots-1:0] counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][CounterRowBits-1:0] counter_rd_row;
  hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] counter_rd_data;
  hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write;
  logic [NumLanes-1:0][MaxSetBits-1:0] lane_flags_set;
  hlv_line_flags_t [NumLanes-1:0] lane_flags;
  hlv_line_change_t [NumLanes-1:0] line_change;
  hlv_victim_req_t [NumThreads-1:0] victim_req;
  hlv_victim_rsp_t [NumThreads-1:0] victim_rsp;
  hlv_nru_touch_t [NumThreads-1:0] nru_touch;
  logic [NumLookupPorts-1:0][MaxSetBits-1:0] lookup_flags_set;
  hlv_line_flags_t [NumLookupPorts-1:0] lookup_flags;
  logic partition_clear;
  logic [NumThreads-1:0][OccupancyBits-1:0] occupancy;
  hlv_walk_req_t walk_req;
  logic walk_issue;
  logic walk_busy;
  hlv_train_event_t [NumThreads-1:0] train_event;

  hlv_train #(
      .Cfg(Cfg)
  ) u_train (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mode_i           (mode),
      .init_busy_i      (init_busy),
      .suppress_i       (suppress),
      .push_i           (push),
      .lane_req_o       (lane_req),
      .lane_grant_i     (lane_grant),
      .lane_ride_i      (lane_ride),
      .lane_value_read_o(lane_value_read),
      .meta_rd_data_i   (meta_rd_data),
      .value_rd_data_i  (value_rd_data),
      .table_write_o    (table_write),
      .lookup_write_o   (),
      .lookup_meta_en_o (),
      .lookup_value_en_o(),
      .counter_rd_en_o  (counter_rd_en),
      .counter_rd_row_o (counter_rd_row),
      .counter_rd_data_i(counter_rd_data),
      .counter_write_o  (counter_write),
      .lane_flags_set_o (lane_flags_set),
      .lane_flags_i     (lane_flags),
      .line_change_o    (line_change),
      .victim_req_o     (victim_req),
      .victim_rsp_i     (victim_rsp),
      .nru_touch_o      (nru_touch),
      .walk_req_i       (walk_req),
      .walk_issue_o     (walk_issue),
      .walk_busy_o      (walk_busy),
      .train_event_o    (train_event)
  );

  hlv_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .lookup_flags_set_i(lookup_flags_set),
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

  // Bookkeeping types
  typedef struct {
    hlv_train_entry_t entry;
    int unsigned id;
    longint push_cycle;
    longint head_since;
  } queued_t;

  typedef struct {
    bit valid;
    bit walk;
    bit read;
    bit ride;
    bit thread;
    hlv_train_entry_t entry;
    hlv_mode_t mode;
    int unsigned set;
    int unsigned bank;
    int unsigned row;
    bit [1:0] halves;
    bit [NumDomains-1:0] domains;
    longint push_cycle;
    longint grant_cycle;
    // Decision of the reference, filled in stage 2
    ref_outcome_e outcome;
    int way;
    bit write;
    bit allocate;
    bit [NumWays-1:0] clear;
  } operation_t;

  function automatic operation_t empty_operation();
    operation_t operation;
    operation.valid = 1'b0;
    operation.walk = 1'b0;
    operation.read = 1'b0;
    operation.ride = 1'b0;
    operation.thread = 1'b0;
    operation.entry = '0;
    operation.mode = '0;
    operation.set = 0;
    operation.bank = 0;
    operation.row = 0;
    operation.halves = '0;
    operation.domains = '0;
    operation.push_cycle = 0;
    operation.grant_cycle = 0;
    operation.outcome = OutcomeNone;
    operation.way = -1;
    operation.write = 1'b0;
    operation.allocate = 1'b0;
    operation.clear = '0;
    return operation;
  endfunction

  typedef struct {
    bit copy;
    int unsigned set;
    hlv_meta_t meta[NumWays];
    hlv_values_t values[NumWays];
    bit filled[NumWays];
  } snapshot_t;

  typedef struct {
    bit valid;
    int unsigned row;
    hlv_counter_row_t data;
  } counter_expect_t;

  // Environment arrays, one meta and value copy per thread
  hlv_meta_t meta_array[NumReadCopies][NumHalfBanks][WaysPerHalf][MetaRows];
  hlv_values_t value_array[NumReadCopies][NumHalfBanks][ValueRows];
  hlv_counter_row_t counter_array[NumThreads][NumSlots][CounterRows];

  // Line flops as they have landed, for the read ports and the occupancy
  bit landed_valid[NumSets][NumWays];
  bit landed_owner[NumSets][NumWays];
  int unsigned landed_count[NumThreads];

  // Reference and bookkeeping
  hlv_train_ref model;
  queued_t fifo[NumThreads][$];
  queued_t input_stage[NumThreads][$];
  operation_t pipe[NumLanes][5];
  snapshot_t snapshot_due[$];
  longint snapshot_cycle[$];
  counter_expect_t counter_due[longint][NumThreads][NumSlots];
  ref_events_t dut_events[NumThreads];
  int unsigned pushes[NumThreads];
  int unsigned next_id;
  longint cycle;
  int unsigned table_write_cycles;
  longint last_suppress;
  int unsigned flag_checks;

  // Test controls
  int unsigned busy_percent;
  int unsigned ride_percent;
  bit [NumThreads-1:0] ride_offer;
  int unsigned ride_issues[NumThreads];
  int unsigned ride_hits;
  bit [NumLanes-1:0] withhold;
  bit withhold_urgent;
  int walk_hold_set;
  bit check_latency_one;
  bit check_exact_request;
  bit [NumReadCopies-1:0][NumHalfBanks-1:0] lookup_busy;
  int sweep_set;

  // Mode changes and the partition clear
  longint clear_cycle;
  bit share_pending;
  hlv_mode_t pending_mode;

  // In-flight suppression hook
  int unsigned arm_requests;
  int unsigned arm_served;
  bit [DomainBits-1:0] arm_domain;
  int unsigned arm_offset;
  longint arm_cycle;
  longint last_grant[NumLanes];
  longint last_push[NumThreads];
  longint previous_issue[NumThreads];
  hlv_train_entry_t previous_entry[NumThreads];
  hlv_sharing_e previous_sharing[NumThreads];
  bit [1:0] previous_halves[NumThreads];
  bit trace;
  int unsigned undefined_reads[3];
  int unsigned unread_issues[NumThreads];

  // Walk sequencer
  bit walk_active;
  bit walk_issued_all;
  int unsigned walk_set;
  longint walk_last_issue;
  bit [NumDomains-1:0] walk_domains;
  bit [NumDomains-1:0] pend_domains;
  bit [NumDomains-1:0] test_suppress;
  bit [NumDomains-1:0] arm_suppress;
  bit walk_command;
  bit [NumDomains-1:0] walk_command_domains;
  int forbidden_set;
  int unsigned init_row;
  longint walk_wait_since;
  int unsigned walks_done;

  // Results
  int unsigned test_errors;
  int unsigned passed;
  int unsigned failed;
  string test_name;

  function automatic void error(string message);
    test_errors++;
    if (test_errors <= MaxMessages) $display("  ERROR [%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic hlv_meta_t random_meta();
    return hlv_meta_t'(random64());
  endfunction

  function automatic hlv_values_t random_values();
    return {random64(), random64(), random64(), random64()};
  endfunction

  function automatic hlv_counter_row_t random_counter_row();
    return hlv_counter_row_t'(random64());
  endfunction

  function automatic int unsigned set_bank(int unsigned set);
    return set % NumBanks;
  endfunction

  function automatic int unsigned set_row(int unsigned set);
    return set / NumBanks;
  endfunction

  // Halves of an update: its thread's half, the matched way's half, or both
  function automatic bit [1:0] thread_halves(bit thread, hlv_sharing_e sharing,
                                             hlv_train_entry_t entry);
    if (sharing == SharingShared) return entry.hit ? (entry.way[1] ? 2'b10 : 2'b01) : 2'b11;
    return thread ? 2'b10 : 2'b01;
  endfunction

  // An update right behind one of the same line and lookup outcome takes that line and
  // reads nothing. When it needs a half that the previous update did not read, either
  // choice is accepted.
  function automatic bit same_line_behind(bit thread, hlv_train_entry_t entry);
    return previous_issue[thread] == cycle - 1 && previous_entry[thread].set == entry.set &&
        previous_entry[thread].tag == entry.tag &&
        previous_entry[thread].domain == entry.domain && previous_sharing[thread] == mode.sharing &&
        previous_entry[thread].hit == entry.hit && (!entry.hit || previous_entry[thread].way == entry.way);
  endfunction

  function automatic bit update_reads(bit thread, hlv_train_entry_t entry);
    return !same_line_behind(thread, entry);
  endfunction

  function automatic bit read_is_free(bit thread, hlv_train_entry_t entry);
    bit [1:0] needed;
    needed = thread_halves(thread, mode.sharing, entry);
    return same_line_behind(thread, entry) && (previous_halves[thread] & needed) != needed;
  endfunction

  // Arbiter with lookups modelled as busy read ports of each copy. A thread lane offered
  // a ride shares the reads of a lookup group of its line, which wins its ports unless an
  // urgent walk operation takes one of them.
  function automatic logic [NumLanes-1:0] arbitrate(
      hlv_lane_req_t [NumLanes-1:0] requests, bit [NumReadCopies-1:0][NumHalfBanks-1:0] busy,
      bit [NumLanes-1:0] held, bit held_urgent, bit walk_held, bit [NumThreads-1:0] offer,
      output logic [NumLanes-1:0] rides);
    logic [NumLanes-1:0] grants;
    bit [NumReadCopies-1:0][NumHalfBanks-1:0] taken;
    int unsigned step_lane[6];
    bit step_urgent[6];
    grants = '0;
    rides = '0;
    taken = '0;
    step_lane = '{WalkLane, 0, 1, 0, 1, WalkLane};
    step_urgent = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
    for (int step = 0; step < 6; step++) begin
      int unsigned lane;
      bit fits;
      // Riders join the groups that won their trial against the urgent walk
      if (step == 1) begin
        for (int thread = 0; thread < NumThreads; thread++) begin
          bit free;
          if (!offer[thread] || !requests[thread].valid || !requests[thread].read ||
              held[thread])
            continue;
          free = 1'b1;
          for (int half = 0; half < 2; half++) begin
            if (requests[thread].halves[half] &&
                taken[thread][2*requests[thread].bank+half])
              free = 1'b0;
          end
          if (!free) continue;
          grants[thread] = 1'b1;
          rides[thread]  = 1'b1;
          for (int half = 0; half < 2; half++) begin
            if (requests[thread].halves[half]) taken[thread][2*requests[thread].bank+half] = 1'b1;
          end
        end
      end
      // Lookups take their ports between urgent and other lane requests
      if (step == 3) taken = taken | busy;
      lane = step_lane[step];
      if (rides[lane]) continue;
      if (!requests[lane].valid || requests[lane].urgent != step_urgent[step]) continue;
      if (held[lane] && (held_urgent || !step_urgent[step])) continue;
      if (lane == WalkLane && walk_held) continue;
      fits = 1'b1;
      for (int copy = 0; copy < NumReadCopies; copy++) begin
        for (int half = 0; half < 2; half++) begin
          int unsigned hb;
          hb = 2 * requests[lane].bank + half;
          if ((lane == WalkLane || (requests[lane].read && copy == lane)) &&
              requests[lane].halves[half] && taken[copy][hb])
            fits = 1'b0;
        end
      end
      if (!fits) continue;
      grants[lane] = 1'b1;
      for (int copy = 0; copy < NumReadCopies; copy++) begin
        for (int half = 0; half < 2; half++) begin
          int unsigned hb;
          hb = 2 * requests[lane].bank + half;
          if ((lane == WalkLane || (requests[lane].read && copy == lane)) &&
              requests[lane].halves[half])
            taken[copy][hb] = 1'b1;
        end
      end
    end
    return grants;
  endfunction

  always_comb begin
    lane_grant = '0;
    lane_ride  = '0;
    if (!init_busy && rst_n)
      lane_grant = arbitrate(
        lane_req,
        lookup_busy,
        withhold,
        withhold_urgent,
        walk_hold_set == int'(walk_set),
        ride_offer,
        lane_ride
      );
  end

  // Walk request
  always_comb begin
    walk_req = '0;
    walk_req.valid = walk_active && !walk_issued_all;
    walk_req.set = walk_set[MaxSetBits-1:0];
    walk_req.domains = walk_domains;
  end

  // Value read of the lookup group whose reads a lane in S1 shares. The group read its
  // halves of the lane's set in C0, as every lookup of the mode does, and in C1 it reads the
  // row of the line that it hits there: the flops with this cycle's changes, and the meta
  // words with this cycle's write of the copy.
  task automatic lookup_value_read(
      int unsigned lane, inout hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] values);
    operation_t operation;
    bit [1:0] halves;
    operation = pipe[lane][1];
    halves = (operation.mode.sharing == SharingShared) ? 2'b11 : (lane != 0 ? 2'b10 : 2'b01);
    for (int way = 0; way < NumWays; way++) begin
      int unsigned hb;
      int unsigned row;
      hlv_meta_t word;
      if (!halves[way/2] || !landed_valid[operation.set][way] ||
          landed_owner[operation.set][way] != lane)
        continue;
      hb   = 2 * operation.bank + way / 2;
      word = meta_array[lane][hb][way%2][operation.row];
      if (table_write[lane][hb].meta_en[way%2] && table_write[lane][hb].row == operation.row)
        word = table_write[lane][hb].meta[way%2];
      if (word.domain != operation.entry.domain || word.tag != operation.entry.tag) continue;
      row = 2 * operation.row + way % 2;
      ride_hits++;
      if (table_write[lane][hb].value_en &&
          {table_write[lane][hb].row, table_write[lane][hb].value_way} == row) begin
        values[lane][hb] = random_values();
        undefined_reads[1]++;
      end else values[lane][hb] = value_array[lane][hb][row];
      return;
    end
  endtask

  // Fields of a thread lane request. The partitioned half is exact, and in shared mode
  // a request may cover more halves than it needs unless the exact check is on.
  task automatic check_request_fields(bit thread, queued_t head);
    bit [1:0] needed;
    needed = thread_halves(thread, mode.sharing, head.entry);
    if (lane_req[thread].copy != thread || lane_req[thread].bank != set_bank(
            head.entry.set
        ) || lane_req[thread].row != set_row(
            head.entry.set
        ))
      error($sformatf(
            "lane %0d requests copy %0d bank %0d row %0d for update %0d of set %0d",
            thread,
            lane_req[thread].copy,
            lane_req[thread].bank,
            lane_req[thread].row,
            head.id,
            head.entry.set
            ));
    if (lane_req[thread].read != update_reads(
            thread, head.entry
        ) && !read_is_free(
            thread, head.entry
        ))
      error($sformatf(
            "lane %0d requests read %0d for update %0d, expected %0d",
            thread,
            lane_req[thread].read,
            head.id,
            update_reads(
                thread, head.entry
            )
            ));
    if ((mode.sharing == SharingPartitioned || check_exact_request) ?
        lane_req[thread].halves != needed : (lane_req[thread].halves & needed) != needed)
      error($sformatf(
            "lane %0d requests halves %b for update %0d (hit %0d way %0d), expected %b",
            thread,
            lane_req[thread].halves,
            head.id,
            head.entry.hit,
            head.entry.way,
            needed
            ));
    if (check_exact_request &&
        (lane_req[thread].tag != head.entry.tag || lane_req[thread].domain != head.entry.domain))
      error($sformatf(
            "lane %0d requests tag %h domain %0d for update %0d of tag %h domain %0d",
            thread,
            lane_req[thread].tag,
            lane_req[thread].domain,
            head.id,
            head.entry.tag,
            head.entry.domain
            ));
  endtask

  // Expected urgency and request of a thread lane
  task automatic check_thread_request(bit thread);
    queued_t head;
    bit have_head;
    bit head_suppressed;
    int unsigned level;
    longint waited;
    bit must_urgent;
    bit may_urgent;
    have_head = 1'b0;
    if (fifo[thread].size() > 0) begin
      if (fifo[thread][0].head_since < 0) fifo[thread][0].head_since = cycle;
      head = fifo[thread][0];
      have_head = 1'b1;
    end else if (input_stage[thread].size() > 0) begin
      if (input_stage[thread][0].head_since < 0) input_stage[thread][0].head_since = cycle;
      head = input_stage[thread][0];
      have_head = 1'b1;
    end

    if (!have_head) begin
      if (lane_req[thread].valid) error($sformatf("lane %0d requests with an empty queue", thread));
      return;
    end
    head_suppressed = suppress[head.entry.domain];
    if (head_suppressed || init_busy) return;

    if (!lane_req[thread].valid) begin
      error($sformatf("lane %0d does not request its head (update %0d)", thread, head.id));
      return;
    end
    check_request_fields(thread, head);

    // Skip urgency where the drop cycle of a suppressed head is open
    if (head.head_since <= last_suppress + 1) return;

    // Queue level is read as the FIFO alone or with the input stage
    level = fifo[thread].size();
    waited = cycle - head.head_since;
    must_urgent = (level >= UrgentLevel) || (waited >= UrgentWait);
    may_urgent = must_urgent || (level + input_stage[thread].size() >= UrgentLevel);
    if (must_urgent && !lane_req[thread].urgent)
      error($sformatf(
            "lane %0d not urgent: head waited %0d cycles, queue holds %0d", thread, waited, level));
    if (!may_urgent && lane_req[thread].urgent)
      error($sformatf(
            "lane %0d urgent too early: head waited %0d cycles, queue holds %0d",
            thread,
            waited,
            level
            ));
  endtask

  // Advance a thread queue by one cycle
  task automatic step_queue(bit thread, bit granted);
    bit from_fifo;
    bit popped;
    queued_t head;
    operation_t operation;
    // Drop suppressed heads, one a cycle unless the lane issues past them
    popped = 1'b0;
    while (!init_busy && (fifo[thread].size() > 0 || input_stage[thread].size() > 0)) begin
      from_fifo = fifo[thread].size() > 0;
      head = from_fifo ? fifo[thread][0] : input_stage[thread][0];
      if (!suppress[head.entry.domain] || (popped && !granted)) break;
      model.events[thread].suppressed++;
      popped = 1'b1;
      if (from_fifo) void'(fifo[thread].pop_front());
      else void'(input_stage[thread].pop_front());
    end

    // Issue the head
    if (granted) begin
      if (fifo[thread].size() == 0 && input_stage[thread].size() == 0) begin
        error($sformatf("lane %0d granted with an empty queue", thread));
      end else begin
        from_fifo = fifo[thread].size() > 0;
        head = from_fifo ? fifo[thread][0] : input_stage[thread][0];
        if (lane_req[thread].bank != set_bank(
                head.entry.set
            ) || lane_req[thread].row != set_row(
                head.entry.set
            ))
          error($sformatf(
                "lane %0d issued bank %0d row %0d, expected update %0d of set %0d",
                thread,
                lane_req[thread].bank,
                lane_req[thread].row,
                head.id,
                head.entry.set
                ));
        operation = empty_operation();
        operation.valid = 1'b1;
        operation.thread = thread;
        operation.entry = head.entry;
        operation.mode = mode;
        operation.set = head.entry.set;
        operation.bank = set_bank(head.entry.set);
        operation.row = set_row(head.entry.set);
        operation.halves = lane_req[thread].halves;
        operation.read = lane_req[thread].read;
        operation.ride = lane_ride[thread];
        if (!lane_req[thread].read) unread_issues[thread]++;
        if (lane_ride[thread]) ride_issues[thread]++;
        if (suppress != '0) check_request_fields(thread, head);
        previous_issue[thread] = cycle;
        previous_entry[thread] = head.entry;
        previous_sharing[thread] = mode.sharing;
        previous_halves[thread] = lane_req[thread].halves;
        operation.push_cycle = head.push_cycle;
        operation.grant_cycle = cycle;
        pipe[thread][0] = operation;
        if (check_latency_one && cycle != head.push_cycle + 1)
          error($sformatf("update %0d pushed in %0d issued in %0d", head.id, head.push_cycle, cycle
                ));
        if (from_fifo) void'(fifo[thread].pop_front());
        else void'(input_stage[thread].pop_front());
      end
    end

    // Move the input stage into the FIFO
    while (input_stage[thread].size() > 0) begin
      queued_t entry;
      entry = input_stage[thread].pop_front();
      if (fifo[thread].size() < QueueDepth) fifo[thread].push_back(entry);
      else model.events[thread].queue_full++;
    end

    // Load the input stage from this cycle's commits
    for (int port = 0; port < NumCommitPorts; port++) begin
      if (push[port].valid && push[port].thread == thread) begin
        queued_t entry;
        entry.entry = push[port].entry;
        entry.id = next_id++;
        entry.push_cycle = cycle;
        entry.head_since = -1;
        input_stage[thread].push_back(entry);
        pushes[thread]++;
        last_push[thread] = cycle;
      end
    end
  endtask

  // Apply the operations that reach S2 to the reference, one issue cycle at a time
  task automatic apply_stage_two();
    ref_update_t updates[NumThreads];
    ref_result_t results[NumThreads];
    bit [NumWays-1:0] walk_clear;
    operation_t walk;

    for (int thread = 0; thread < NumThreads; thread++) begin
      updates[thread].valid = pipe[thread][2].valid;
      updates[thread].entry = pipe[thread][2].entry;
      updates[thread].mode  = pipe[thread][2].mode;
    end
    walk = pipe[WalkLane][2];
    model.apply_cycle(updates, walk.valid, walk.set, walk.domains, suppress, results, walk_clear);
    pipe[WalkLane][2].clear = walk_clear;

    for (int thread = 0; thread < NumThreads; thread++) begin
      snapshot_t snapshot;
      if (!pipe[thread][2].valid) continue;
      pipe[thread][2].outcome  = results[thread].outcome;
      pipe[thread][2].way      = results[thread].way;
      pipe[thread][2].write    = results[thread].write;
      pipe[thread][2].allocate = results[thread].allocate;
      for (int slot = 0; slot < NumSlots; slot++) begin
        counter_expect_t expect_write;
        expect_write.valid = results[thread].counters[slot].valid;
        expect_write.row = results[thread].counters[slot].row;
        expect_write.data = results[thread].counters[slot].data;
        counter_due[cycle+2][thread][slot] = expect_write;
      end
      if (!results[thread].write) continue;
      snapshot.copy = thread[0];
      snapshot.set  = pipe[thread][2].set;
      for (int way = 0; way < NumWays; way++) begin
        snapshot.meta[way]   = model.meta[thread][snapshot.set][way];
        snapshot.values[way] = model.values[thread][snapshot.set][way];
        snapshot.filled[way] = model.filled[thread][snapshot.set][way];
      end
      snapshot_due.push_back(snapshot);
      snapshot_cycle.push_back(cycle + 1);
    end
  endtask

  // Compare one set of one copy with the reference words
  function automatic int unsigned compare_set(bit copy, int unsigned set, hlv_meta_t meta[NumWays],
                                              hlv_values_t values[NumWays], bit filled[NumWays],
                                              string context_name);
    int unsigned mismatches;
    mismatches = 0;
    for (int way = 0; way < NumWays; way++) begin
      hlv_meta_t actual;
      hlv_meta_t expected;
      hlv_values_t actual_values;
      int unsigned hb;
      int unsigned count;
      bit differs;
      hb = 2 * set_bank(set) + way / 2;
      actual = meta_array[copy][hb][way%2][set_row(set)];
      actual_values = value_array[copy][hb][set_row(set)*2+way%2];
      expected = meta[way];
      count = expected.count_m1 + 1;
      differs = actual.domain !== expected.domain || actual.tag !== expected.tag ||
          actual.gen !== expected.gen || actual.count_m1 !== expected.count_m1;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (slot < count) begin
          if (actual.hist[slot] !== expected.hist[slot]) differs = 1'b1;
          if (filled[way] && actual_values[slot] !== values[way][slot]) differs = 1'b1;
        end
      end
      if (differs) begin
        mismatches++;
        error($sformatf(
              "%s copy %0d set %0d way %0d: table %p values %p, expected %p values %p",
              context_name,
              copy,
              set,
              way,
              actual,
              actual_values,
              expected,
              values[way]
              ));
      end
    end
    return mismatches;
  endfunction

  // Table writes of the operations in S3: lane T writes only copy T, and only its line
  task automatic check_table_writes();
    bit any_write;
    any_write = 1'b0;
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      operation_t operation;
      bit seen_meta;
      operation = pipe[copy][3];
      seen_meta = 1'b0;
      for (int hb = 0; hb < NumHalfBanks; hb++) begin
        hlv_hb_write_t write;
        bit [WaysPerHalf-1:0] expected_en;
        write = table_write[copy][hb];
        if (write.meta_en == '0 && !write.value_en) continue;
        any_write   = 1'b1;
        expected_en = '0;
        if (operation.valid && operation.write && hb == 2 * operation.bank + operation.way / 2)
          expected_en[operation.way%2] = 1'b1;
        if (expected_en == '0 || write.row[RowBits-1:0] != operation.row ||
            (write.meta_en & ~expected_en) != '0 ||
            (write.value_en && write.value_way != operation.way % 2))
          error($sformatf(
                "copy %0d write to half-bank %0d row %0d ways %b value %0d/%0d, expected %s",
                copy,
                hb,
                write.row,
                write.meta_en,
                write.value_en,
                write.value_way,
                operation.valid && operation.write ? $sformatf(
                    "set %0d way %0d", operation.set, operation.way
                ) : "no write"
                ));
        if ((write.meta_en & expected_en) != '0) seen_meta = 1'b1;
      end
      if (operation.valid && operation.write && !seen_meta)
        error($sformatf(
              "lane %0d did not write set %0d way %0d (%s)",
              copy,
              operation.set,
              operation.way,
              operation.outcome.name()
              ));
    end
    if (any_write) table_write_cycles++;
  endtask

  // Line flop changes of the operations in S3, then the flops as the lookup ports see them
  task automatic land_flops();
    int unsigned count[NumThreads];
    for (int thread = 0; thread < NumThreads; thread++) begin
      operation_t operation;
      operation = pipe[thread][3];
      if (line_change[thread].clear != '0)
        error($sformatf("lane %0d clears ways %b", thread, line_change[thread].clear));
      if (line_change[thread].allocate != (operation.valid && operation.allocate))
        error($sformatf(
              "lane %0d line change allocate %0d, expected %0d (%s)",
              thread,
              line_change[thread].allocate,
              operation.valid && operation.allocate,
              operation.valid ? operation.outcome.name() : "idle"
              ));
      else if (line_change[thread].allocate &&
               (line_change[thread].set != operation.set || line_change[thread].way != operation.way))
        error($sformatf(
              "lane %0d allocates set %0d way %0d, expected set %0d way %0d",
              thread,
              line_change[thread].set,
              line_change[thread].way,
              operation.set,
              operation.way
              ));
    end
    if (line_change[WalkLane].allocate) error("walk lane allocates");
    if (pipe[WalkLane][3].valid) begin
      operation_t walk;
      walk = pipe[WalkLane][3];
      if (line_change[WalkLane].set != walk.set && line_change[WalkLane].clear != '0)
        error(
            $sformatf(
            "walk clears set %0d in the write stage of set %0d", line_change[WalkLane].set, walk.set
            ));
      for (int way = 0; way < NumWays; way++) begin
        if (landed_valid[walk.set][way] && line_change[WalkLane].clear[way] != walk.clear[way])
          error($sformatf(
                "walk of set %0d clears ways %b, expected %b",
                walk.set,
                line_change[WalkLane].clear,
                walk.clear
                ));
      end
      for (int way = 0; way < NumWays; way++)
      if (walk.clear[way]) landed_valid[walk.set][way] = 1'b0;
    end else if (line_change[WalkLane].clear != '0) begin
      error($sformatf(
            "walk clears ways %b with no walk operation in S3", line_change[WalkLane].clear));
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      operation_t operation;
      operation = pipe[thread][3];
      if (!operation.valid || !operation.allocate) continue;
      landed_valid[operation.set][operation.way] = 1'b1;
      landed_owner[operation.set][operation.way] = thread;
    end
    if (partition_clear) begin
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          if (landed_owner[set][way] != way / 2) landed_valid[set][way] = 1'b0;
        end
      end
    end

    // Lookup read ports include the changes of this cycle
    for (int port = 0; port < NumLookupPorts; port++) begin
      int unsigned set;
      set = lookup_flags_set[port];
      flag_checks++;
      for (int way = 0; way < NumWays; way++) begin
        if (lookup_flags[port].valid[way] !== landed_valid[set][way] ||
            (landed_valid[set][way] && lookup_flags[port].owner[way] !== landed_owner[set][way]))
        begin
          error($sformatf(
                "lookup port %0d flags of set %0d: valid %b owner %b, expected way %0d valid %0d owner %0d",
                port,
                set,
                lookup_flags[port].valid,
                lookup_flags[port].owner,
                way,
                landed_valid[set][way],
                landed_owner[set][way]
                ));
          break;
        end
      end
    end

    // Occupancy reads the flops at the start of the cycle
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (occupancy[thread] != landed_count[thread])
        error($sformatf(
              "occupancy of thread %0d is %0d, the flops hold %0d",
              thread,
              occupancy[thread],
              landed_count[thread]
              ));
    end
    count = '{0, 0};
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++)
      if (landed_valid[set][way]) count[landed_owner[set][way]]++;
    end
    landed_count = count;
  endtask

  // Environment: arrays, read data, checks and the reference, once per cycle
  always @(posedge clk) begin
    hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] next_meta;
    hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] next_values;
    hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] next_counters;
    bit [NumLanes-1:0] granted;
    logic [NumLookupPorts-1:0][MaxSetBits-1:0] next_sets;

    cycle++;
    if (cycle > GlobalCycleLimit) begin
      $display("  ERROR watchdog: %0d cycles without finishing", cycle);
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    if (!rst_n) begin
      init_row = 0;
      arm_cycle = -1;
      arm_served = 0;
      previous_issue = '{-10, -10};
      arm_suppress = '0;
      walk_active <= 1'b0;
      walk_issued_all <= 1'b0;
      walk_set <= 0;
      walk_domains <= '0;
      walk_wait_since <= 0;
      walk_last_issue = -100;
      pend_domains <= '0;
      suppress <= '0;
      partition_clear <= 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int stage = 0; stage < 5; stage++) pipe[lane][stage] = empty_operation();
      end
    end else begin
      for (int lane = 0; lane < NumLanes; lane++)
      granted[lane] = lane_grant[lane] && lane_req[lane].valid;
      if (suppress != '0) last_suppress = cycle;
      if (trace)
        $display(
            "  trace %0d: request %p grant %b fifo %0d input %0d",
            cycle,
            lane_req[0],
            lane_grant,
            fifo[0].size(),
            input_stage[0].size()
        );

      // Check requests
      if (!init_busy) begin
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (suppress == '0) check_thread_request(thread[0]);
        end
      end
      if (lane_req[WalkLane].valid) begin
        if (!walk_req.valid) error("walk lane requests without a walk request");
        else if (lane_req[WalkLane].bank != set_bank(
                walk_set
            ) || lane_req[WalkLane].row != set_row(
                walk_set
            ) || lane_req[WalkLane].halves != 2'b11 || !lane_req[WalkLane].read)
          error($sformatf(
                "walk lane request bank %0d row %0d halves %b for set %0d",
                lane_req[WalkLane].bank,
                lane_req[WalkLane].row,
                lane_req[WalkLane].halves,
                walk_set
                ));
        if (walk_req.valid) begin
          bit must_urgent;
          must_urgent = (cycle - walk_wait_since) >= WalkWait;
          if (must_urgent != lane_req[WalkLane].urgent)
            error($sformatf(
                  "walk urgent %0d after waiting %0d cycles",
                  lane_req[WalkLane].urgent,
                  cycle - walk_wait_since
                  ));
        end
      end else if (walk_req.valid && !init_busy) begin
        error($sformatf("walk lane does not request set %0d", walk_set));
      end
      if (walk_issue != granted[WalkLane])
        error($sformatf("walk issue %0d with walk lane grant %0d", walk_issue, granted[WalkLane]));

      // Check value reads against the operations in S1
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!lane_value_read[lane].valid) continue;
        if (lane == WalkLane) error("walk lane reads values");
        else if (!pipe[lane][1].valid) error($sformatf("lane %0d value read outside S1", lane));
        else if (!pipe[lane][1].read)
          error($sformatf("lane %0d value read without a granted read port", lane));
        else if (pipe[lane][1].ride)
          error($sformatf("lane %0d value read while sharing a lookup's reads", lane));
        else if (!pipe[lane][1].halves[lane_value_read[lane].half] ||
                 lane_value_read[lane].row[RowBits:1] != pipe[lane][1].row)
          error($sformatf(
                "lane %0d value read half %0d row %0d for set %0d",
                lane,
                lane_value_read[lane].half,
                lane_value_read[lane].row,
                pipe[lane][1].set
                ));
      end

      // Check the writes of the operations in S3
      check_table_writes();
      land_flops();

      // Check counter writes against the reference rows
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          counter_expect_t expected;
          expected = '{default: 0};
          if (counter_due.exists(cycle)) expected = counter_due[cycle][thread][slot];
          if (counter_write[thread][slot].en) begin
            if (!expected.valid)
              error($sformatf(
                    "unexpected counter write thread %0d slot %0d row %0d",
                    thread,
                    slot,
                    counter_write[thread][slot].row
                    ));
            else if (counter_write[thread][slot].row != expected.row ||
                     counter_write[thread][slot].data !== expected.data)
              error($sformatf(
                    "counter write thread %0d slot %0d row %0d data %h, expected row %0d %h",
                    thread,
                    slot,
                    counter_write[thread][slot].row,
                    counter_write[thread][slot].data,
                    expected.row,
                    expected.data
                    ));
          end else if (expected.valid &&
                       counter_array[thread][slot][expected.row] !== expected.data) begin
            error($sformatf(
                  "missing counter write thread %0d slot %0d row %0d", thread, slot, expected.row));
          end
        end
      end
      if (counter_due.exists(cycle)) counter_due.delete(cycle);

      // Count events
      for (int thread = 0; thread < NumThreads; thread++) begin
        dut_events[thread].queue_full += train_event[thread].queue_full;
        dut_events[thread].stale += train_event[thread].stale;
        dut_events[thread].suppressed += train_event[thread].suppressed;
        dut_events[thread].allocation += train_event[thread].allocation;
        dut_events[thread].refusal += train_event[thread].refusal;
        dut_events[thread].written += train_event[thread].written;
      end

      // Check that the walk stays busy while its operations are in flight
      for (int stage = 1; stage <= 3; stage++) begin
        if (pipe[WalkLane][stage].valid && !walk_busy)
          error($sformatf("walk busy low with a walk operation in S%0d", stage));
      end

      // Read data for the next cycle, undefined where the row is written now
      for (int copy = 0; copy < NumReadCopies; copy++) begin
        for (int hb = 0; hb < NumHalfBanks; hb++) begin
          next_values[copy][hb] = random_values();
          for (int way = 0; way < WaysPerHalf; way++) next_meta[copy][hb][way] = random_meta();
        end
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!granted[lane] || !lane_req[lane].read) continue;
        for (int copy = 0; copy < NumReadCopies; copy++) begin
          if (lane != WalkLane && copy != lane) continue;
          for (int half = 0; half < 2; half++) begin
            int unsigned hb;
            int unsigned row;
            if (!lane_req[lane].halves[half]) continue;
            hb  = 2 * lane_req[lane].bank + half;
            row = lane_req[lane].row;
            for (int way = 0; way < WaysPerHalf; way++) begin
              if (table_write[copy][hb].meta_en[way] && table_write[copy][hb].row == row) begin
                next_meta[copy][hb][way] = random_meta();
                undefined_reads[0]++;
              end else next_meta[copy][hb][way] = meta_array[copy][hb][way][row];
            end
          end
        end
      end
      for (int lane = 0; lane < NumThreads; lane++) begin
        int unsigned hb;
        int unsigned row;
        if (!lane_value_read[lane].valid || !pipe[lane][1].valid || !pipe[lane][1].read) continue;
        hb  = 2 * pipe[lane][1].bank + lane_value_read[lane].half;
        row = lane_value_read[lane].row;
        if (table_write[lane][hb].value_en &&
            {table_write[lane][hb].row, table_write[lane][hb].value_way} == row) begin
          next_values[lane][hb] = random_values();
          undefined_reads[1]++;
        end else next_values[lane][hb] = value_array[lane][hb][row];
      end
      for (int lane = 0; lane < NumThreads; lane++) begin
        if (pipe[lane][1].valid && pipe[lane][1].ride) lookup_value_read(lane, next_values);
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          int unsigned row;
          row = counter_rd_row[thread][slot];
          if (!counter_rd_en[thread][slot]) next_counters[thread][slot] = random_counter_row();
          else if (counter_write[thread][slot].en && counter_write[thread][slot].row == row) begin
            next_counters[thread][slot] = random_counter_row();
            undefined_reads[2]++;
          end else next_counters[thread][slot] = counter_array[thread][slot][row];
        end
      end
      meta_rd_data <= next_meta;
      value_rd_data <= next_values;
      counter_rd_data <= next_counters;

      // Land this cycle's writes
      for (int copy = 0; copy < NumReadCopies; copy++) begin
        for (int hb = 0; hb < NumHalfBanks; hb++) begin
          hlv_hb_write_t write;
          int unsigned   row;
          write = table_write[copy][hb];
          row   = write.row[RowBits-1:0];
          for (int way = 0; way < WaysPerHalf; way++) begin
            if (write.meta_en[way]) meta_array[copy][hb][way][row] = write.meta[way];
          end
          if (write.value_en)
            value_array[copy][hb][{row[RowBits-1:0], write.value_way}] = write.values;
        end
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (counter_write[thread][slot].en)
            counter_array[thread][slot][counter_write[thread][slot].row] =
                counter_write[thread][slot].data;
        end
      end
      if (init_busy) begin
        int unsigned row;
        row = init_row++;
        if (row < MetaRows) begin
          for (int copy = 0; copy < NumReadCopies; copy++) begin
            for (int hb = 0; hb < NumHalfBanks; hb++) begin
              for (int way = 0; way < WaysPerHalf; way++) meta_array[copy][hb][way][row] = '0;
            end
          end
        end
        if (row < CounterRows) begin
          for (int thread = 0; thread < NumThreads; thread++) begin
            for (int slot = 0; slot < NumSlots; slot++) counter_array[thread][slot][row] = '0;
          end
        end
      end

      // Compare the sets written now with the reference
      while (snapshot_cycle.size() > 0 && snapshot_cycle[0] <= cycle) begin
        snapshot_t snapshot;
        void'(snapshot_cycle.pop_front());
        snapshot = snapshot_due.pop_front();
        void'(compare_set(
            snapshot.copy,
            snapshot.set,
            snapshot.meta,
            snapshot.values,
            snapshot.filled,
            "after write"
        ));
      end

      // Reference in issue order, and the partition clear after the operations it covers
      apply_stage_two();
      if (partition_clear) model.partition_clear();

      // Queues
      for (int thread = 0; thread < NumThreads; thread++) step_queue(thread[0], granted[thread]);
      if (granted[WalkLane]) begin
        operation_t operation;
        operation = empty_operation();
        operation.valid = 1'b1;
        operation.walk = 1'b1;
        operation.set = walk_set;
        operation.bank = set_bank(walk_set);
        operation.row = set_row(walk_set);
        operation.halves = 2'b11;
        operation.read = 1'b1;
        operation.domains = walk_domains;
        operation.grant_cycle = cycle;
        pipe[WalkLane][0] = operation;
      end

      // In-flight suppression hook
      if (arm_requests > arm_served) begin
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (granted[thread] && pipe[thread][0].entry.domain == arm_domain && arm_cycle < 0)
            arm_cycle = cycle + arm_offset;
        end
        if (arm_cycle >= 0 && cycle + 1 == arm_cycle) begin
          arm_suppress[arm_domain] = 1'b1;
          arm_cycle = -1;
          arm_served++;
        end
      end
      for (int lane = 0; lane < NumLanes; lane++) if (granted[lane]) last_grant[lane] = cycle;

      // Walk sequencer: an INVAL in cycle a is pending from a + 1, a walk ends at the
      // end of j + 4 after its last issue in j, and the next one starts in a cycle in
      // which none runs
      begin
        bit active;
        bit [NumDomains-1:0] pending;
        bit [NumDomains-1:0] command;
        command = walk_command ? walk_command_domains : '0;
        active  = walk_active;
        pending = pend_domains | command;
        if (walk_active && !walk_issued_all && granted[WalkLane]) begin
          if (walk_set == NumSets - 1) begin
            walk_issued_all <= 1'b1;
            walk_last_issue = cycle;
          end else walk_set <= walk_set + 1;
          walk_wait_since <= cycle + 1;
        end
        if (walk_active && walk_issued_all && cycle == walk_last_issue + 4) begin
          active = 1'b0;
          walks_done++;
        end
        if (!walk_active && !init_busy && pend_domains != '0) begin
          active = 1'b1;
          walk_issued_all <= 1'b0;
          walk_set <= 0;
          walk_domains <= pend_domains;
          walk_wait_since <= cycle + 1;
          suppress <= test_suppress | arm_suppress | pend_domains | command;
          pending = command;
        end else begin
          suppress <= test_suppress | arm_suppress | (active ? walk_domains : '0) | pending;
        end
        walk_active  <= active;
        pend_domains <= pending;
      end

      // Refuse issue of a set whose updates are suppressed
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (forbidden_set >= 0 && granted[thread] && lane_req[thread].bank == set_bank(
                forbidden_set
            ) && lane_req[thread].row == set_row(
                forbidden_set
            ))
          error($sformatf("lane %0d issued an update of suppressed set %0d", thread, forbidden_set
                ));
      end

      // Mode return held behind the partition clear, and the clear itself
      if (share_pending && cycle >= clear_cycle) begin
        mode <= pending_mode;
        share_pending = 1'b0;
      end
      partition_clear <= clear_cycle == cycle + 1;

      // Shift the lane pipelines
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int stage = 4; stage > 0; stage--) pipe[lane][stage] = pipe[lane][stage-1];
        pipe[lane][0] = empty_operation();
      end
    end

    // Busy ports of lookups, and the sets shown on the lookup flag ports, for the next cycle
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int hb = 0; hb < NumHalfBanks; hb++)
      lookup_busy[copy][hb] <= ($urandom_range(99) < busy_percent);
    end
    for (int thread = 0; thread < NumThreads; thread++)
    ride_offer[thread] <= ($urandom_range(99) < ride_percent);
    for (int port = 0; port < NumLookupPorts; port++) begin
      if (sweep_set >= 0) next_sets[port] = (sweep_set + port) % NumSets;
      else if (pipe[port][3].valid) next_sets[port] = pipe[port][3].set;
      else next_sets[port] = $urandom_range(NumSets - 1);
    end
    if (sweep_set >= 0)
      sweep_set = (sweep_set + NumLookupPorts < NumSets) ? sweep_set + NumLookupPorts : -1;
    lookup_flags_set <= next_sets;
  end

  // Wait for the next clock edge and let the environment finish with it. After this,
  // cycle is the cycle that has just ended and what is driven now applies to cycle + 1.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Drive one cycle of pushes. Whatever waits next clears push first, and never in the
  // same time step as another write of push, because Verilator keeps only the first of two
  // nonblocking writes made there by a suspended process.
  task automatic cycle_push(input bit valid0, input bit thread0, input hlv_train_entry_t entry0,
                            input bit valid1 = 1'b0, input bit thread1 = 1'b0,
                            input hlv_train_entry_t entry1 = '0);
    hlv_train_push_t [NumCommitPorts-1:0] next;
    next[0] = '{valid: valid0, thread: thread0, entry: entry0};
    next[1] = '{valid: valid1, thread: thread1, entry: entry1};
    push <= next;
    step();
  endtask

  task automatic idle(int unsigned cycles);
    if (cycles == 0) return;
    push <= '0;
    repeat (cycles) step();
  endtask

  function automatic hlv_train_entry_t miss_entry(int unsigned domain, int unsigned set,
                                                  int unsigned tag, logic [63:0] value);
    hlv_train_entry_t entry;
    entry = '0;
    entry.domain = domain[DomainBits-1:0];
    entry.set = set[7:0];
    entry.tag = tag[TagBits-1:0];
    entry.value = value;
    return entry;
  endfunction

  // Entry as a lookup of the current table would record it
  function automatic hlv_train_entry_t lookup_entry(
      bit thread, int unsigned domain, int unsigned set, int unsigned tag, logic [63:0] value);
    hlv_train_entry_t entry;
    int unsigned way;
    bit [GenBits-1:0] gen;
    entry = miss_entry(domain, set, tag, value);
    if (model.lookup(
            thread, mode.sharing, domain[DomainBits-1:0], set, tag[TagBits-1:0], way, gen
        )) begin
      entry.hit = 1'b1;
      entry.way = way[1:0];
      entry.gen = gen;
    end
    return entry;
  endfunction

  function automatic hlv_mode_t make_mode(bit last_value, hlv_profile_e profile,
                                          hlv_sharing_e sharing, int unsigned cap0,
                                          int unsigned cap1);
    hlv_mode_t value;
    value.enable = 1'b1;
    value.last_value = last_value;
    value.profile = profile;
    value.sharing = sharing;
    value.cap[0] = cap0[2:0];
    value.cap[1] = cap1[2:0];
    return value;
  endfunction

  // Mode write in cycle cycle + 1. A change to partitioned mode written in cycle a clears
  // the lines outside their owner's half at the end of a + 3, and a return to shared
  // mode written before then is held until a + 4.
  task automatic set_mode(hlv_mode_t next);
    if (next.sharing == SharingShared && clear_cycle >= 0 && cycle + 1 <= clear_cycle) begin
      hlv_mode_t held;
      held = next;
      held.sharing = SharingPartitioned;
      pending_mode = next;
      share_pending = 1'b1;
      mode <= held;
    end else begin
      if (mode.sharing == SharingShared && next.sharing == SharingPartitioned && !share_pending)
        clear_cycle = cycle + 1 + 2;
      share_pending = 1'b0;
      mode <= next;
    end
  endtask

  function automatic bit queues_empty();
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (fifo[thread].size() > 0 || input_stage[thread].size() > 0) return 1'b0;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int stage = 0; stage < 5; stage++) if (pipe[lane][stage].valid) return 1'b0;
    end
    return !walk_active && pend_domains == '0 && !walk_busy && snapshot_cycle.size() == 0 &&
        !share_pending;
  endfunction

  // Wait until every update and walk has landed
  task automatic drain();
    int unsigned waited;
    push <= '0;
    step();
    waited = 0;
    while (!queues_empty()) begin
      step();
      waited++;
      if (waited > DrainLimit) begin
        error($sformatf("watchdog: training did not drain in %0d cycles", DrainLimit));
        return;
      end
    end
    repeat (4) step();
  endtask

  // Reset, initialization sweep and a clean reference
  task automatic start_test(string name, hlv_mode_t start_mode);
    test_name   = name;
    test_errors = 0;
    $display("RUN  %s", name);
    mode <= start_mode;
    busy_percent = 0;
    ride_percent = 0;
    withhold <= '0;
    withhold_urgent <= 1'b0;
    walk_hold_set <= -1;
    check_latency_one = 1'b0;
    check_exact_request = 1'b0;
    arm_requests = 0;
    test_suppress <= '0;
    walk_command <= 1'b0;
    walk_command_domains <= '0;
    forbidden_set = -1;
    restart(1'b0);
  endtask

  // Reset the unit, keep the test, and optionally leave the last cycle to the caller
  task automatic restart(bit open_end);
    rst_n <= 1'b0;
    push <= '0;
    init_busy <= 1'b0;
    repeat (3) step();
    model.clear();
    for (int thread = 0; thread < NumThreads; thread++) begin
      fifo[thread].delete();
      input_stage[thread].delete();
      dut_events[thread] = '{default: 0};
      pushes[thread] = 0;
      landed_count[thread] = 0;
    end
    snapshot_due.delete();
    snapshot_cycle.delete();
    counter_due.delete();
    last_suppress = -100;
    table_write_cycles = 0;
    flag_checks = 0;
    undefined_reads = '{0, 0, 0};
    unread_issues = '{0, 0};
    ride_issues = '{0, 0};
    ride_hits = 0;
    walks_done = 0;
    clear_cycle = -1;
    share_pending = 1'b0;
    sweep_set = -1;
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        landed_valid[set][way] = 1'b0;
        landed_owner[set][way] = 1'b0;
      end
    end
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int hb = 0; hb < NumHalfBanks; hb++) begin
        for (int row = 0; row < MetaRows; row++) begin
          for (int way = 0; way < WaysPerHalf; way++)
          meta_array[copy][hb][way][row] = random_meta();
        end
        for (int row = 0; row < ValueRows; row++) value_array[copy][hb][row] = random_values();
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        for (int row = 0; row < CounterRows; row++)
        counter_array[thread][slot][row] = random_counter_row();
      end
    end
    rst_n <= 1'b1;
    init_busy <= 1'b1;
    repeat (InitCycles) step();
    init_busy <= 1'b0;
    if (!open_end) step();
  endtask

  function automatic bit events_equal(ref_events_t actual, ref_events_t expected);
    return actual.queue_full == expected.queue_full && actual.stale == expected.stale &&
        actual.suppressed == expected.suppressed && actual.allocation == expected.allocation &&
        actual.refusal == expected.refusal && actual.written == expected.written;
  endfunction

  // Final comparison of both copies, the flops, the counters and the events
  task automatic finish_test();
    drain();
    sweep_set = 0;
    while (sweep_set >= 0) step();
    repeat (2) step();
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int set = 0; set < NumSets; set++) begin
        void'(compare_set(
            copy[0],
            set,
            model.meta[copy][set],
            model.values[copy][set],
            model.filled[copy][set],
            "final"
        ));
      end
    end
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        if (landed_valid[set][way] != model.valid[set][way] ||
            (model.valid[set][way] && landed_owner[set][way] != model.owner[set][way]))
          error($sformatf("final flops of set %0d way %0d differ from the reference", set, way));
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        for (int row = 0; row < CounterRows; row++) begin
          hlv_counter_row_t expected;
          expected = model.counter_row(thread[0], slot, row);
          if (counter_array[thread][slot][row] !== expected)
            error($sformatf(
                  "final counters thread %0d slot %0d row %0d: %h, expected %h",
                  thread,
                  slot,
                  row,
                  counter_array[thread][slot][row],
                  expected
                  ));
        end
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      ref_events_t expected;
      ref_events_t actual;
      expected = model.events[thread];
      actual   = dut_events[thread];
      if (!events_equal(actual, expected))
        error($sformatf("events of thread %0d: %p, expected %p", thread, actual, expected));
      if (occupancy[thread] != model.occupancy(thread[0]))
        error($sformatf(
              "final occupancy of thread %0d is %0d, expected %0d",
              thread,
              occupancy[thread],
              model.occupancy(
                  thread[0]
              )
              ));
      if (pushes[thread] != expected.queue_full + expected.suppressed + expected.stale +
          expected.refusal + expected.written)
        error($sformatf("reference lost updates of thread %0d", thread));
    end
    if (model.multiple_matches != 0)
      error($sformatf("reference met %0d lines matching twice", model.multiple_matches));
    $display(
        "     undefined reads: meta %0d, values %0d, counters %0d; flag checks %0d; walks %0d; same-cycle victim pairs %0d, held exclusions %0d, partition clears %0d",
        undefined_reads[0], undefined_reads[1], undefined_reads[2], flag_checks, walks_done,
        model.same_cycle_pairs, model.held_exclusions, model.partition_clears);
    if (ride_issues[0] + ride_issues[1] > 0)
      $display("     shared lookup reads: %0d, of which the lookup hit %0d", ride_issues[0] +
               ride_issues[1], ride_hits);
    for (int thread = 0; thread < NumThreads; thread++) begin
      $display(
          "     thread %0d: pushed %0d, written %0d, allocated %0d, queue full %0d, stale %0d, suppressed %0d, refused %0d, issued without a read %0d, sharing a lookup's reads %0d",
          thread, pushes[thread], dut_events[thread].written, dut_events[thread].allocation,
          dut_events[thread].queue_full, dut_events[thread].stale, dut_events[thread].suppressed,
          dut_events[thread].refusal, unread_issues[thread], ride_issues[thread]);
    end
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // Write INVAL in the next cycle
  task automatic request_walk(bit [NumDomains-1:0] domains);
    push <= '0;
    walk_command <= 1'b1;
    walk_command_domains <= domains;
    step();
    walk_command <= 1'b0;
  endtask

  task automatic wait_walks();
    int unsigned waited;
    waited = 0;
    push <= '0;
    step();
    while (walk_active || pend_domains != '0) begin
      step();
      waited++;
      if (waited > 3 * NumSets * (WalkWait + 1)) begin
        error("watchdog: walk did not end");
        return;
      end
    end
  endtask

  `include "hlv_train_tests.svh"

endmodule
