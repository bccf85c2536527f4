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
  localparam longint GlobalCycleLimit = 400000;
  localparam int unsigned DrainLimit = 4000;
  localparam int unsigned MaxMessages = 12;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Unit ports
  hlv_mode_t mode;
  logic init_busy;
  logic [NumDomains-1:0] suppress;
  hlv_train_push_t [NumCommitPorts-1:0] push;
  hlv_lane_req_t [NumLanes-1:0] lane_req;
  logic [NumLanes-1:0] lane_grant;
  logic [NumLanes-1:0] lane_ride;
  hlv_lane_value_read_t [NumLanes-1:0] lane_value_read;
  hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data;
  hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data;
  hlv_hb_write_t [NumHalfBanks-1:0] table_write;
  logic [NumThreads-1:0][NumSlots-1:0] counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][CounterRowBits-1:0] counter_rd_row;
  hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] counter_rd_data;
  hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write;
  hlv_victim_req_t [NumThreads-1:0] victim_req;
  hlv_victim_rsp_t [NumThreads-1:0] victim_rsp;
  hlv_nru_touch_t [NumThreads-1:0] nru_touch;
  logic [NumThreads-1:0] occupancy_add;
  logic [NumThreads-1:0][2:0] occupancy_sub;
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
      .counter_rd_en_o  (counter_rd_en),
      .counter_rd_row_o (counter_rd_row),
      .counter_rd_data_i(counter_rd_data),
      .counter_write_o  (counter_write),
      .victim_req_o     (victim_req),
      .victim_rsp_i     (victim_rsp),
      .nru_touch_o      (nru_touch),
      .occupancy_add_o  (occupancy_add),
      .occupancy_sub_o  (occupancy_sub),
      .walk_req_i       (walk_req),
      .walk_issue_o     (walk_issue),
      .walk_busy_o      (walk_busy),
      .train_event_o    (train_event)
  );

  hlv_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .victim_req_i   (victim_req),
      .victim_rsp_o   (victim_rsp),
      .nru_touch_i    (nru_touch),
      .occupancy_add_i(occupancy_add),
      .occupancy_sub_i(occupancy_sub),
      .occupancy_o    (occupancy)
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
    bit thread;
    hlv_train_entry_t entry;
    hlv_mode_t mode;
    int unsigned set;
    int unsigned bank;
    int unsigned row;
    bit [1:0] halves;
    bit copy;
    bit partition;
    bit [NumDomains-1:0] domains;
    longint push_cycle;
    longint grant_cycle;
  } operation_t;

  function automatic operation_t empty_operation();
    operation_t operation;
    operation.valid = 1'b0;
    operation.walk = 1'b0;
    operation.read = 1'b0;
    operation.thread = 1'b0;
    operation.entry = '0;
    operation.mode = '0;
    operation.set = 0;
    operation.bank = 0;
    operation.row = 0;
    operation.halves = '0;
    operation.copy = 1'b0;
    operation.partition = 1'b0;
    operation.domains = '0;
    operation.push_cycle = 0;
    operation.grant_cycle = 0;
    return operation;
  endfunction

  typedef struct {
    int unsigned set;
    hlv_meta_t   meta[NumWays];
    hlv_values_t values[NumWays];
  } snapshot_t;

  typedef struct {
    bit valid;
    int unsigned row;
    hlv_counter_row_t data;
  } counter_expect_t;

  // Environment arrays, one copy each because both read copies are written together
  hlv_meta_t meta_array[NumHalfBanks][WaysPerHalf][MetaRows];
  hlv_values_t value_array[NumHalfBanks][ValueRows];
  hlv_counter_row_t counter_array[NumThreads][NumSlots][CounterRows];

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

  // Test controls
  int unsigned busy_percent;
  bit [NumLanes-1:0] withhold;
  bit withhold_urgent;
  bit check_latency_one;
  bit check_exact_request;
  bit favourite;
  bit [NumReadCopies-1:0][NumHalfBanks-1:0] lookup_busy;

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

  // Walk sequencer
  bit walk_active;
  bit walk_issued_all;
  int unsigned walk_set;
  bit walk_partition;
  bit [NumDomains-1:0] walk_domains;
  bit pend_valid;
  bit pend_partition;
  bit [NumDomains-1:0] pend_domains;
  bit [NumDomains-1:0] test_suppress;
  bit [NumDomains-1:0] arm_suppress;
  bit walk_command;
  bit walk_command_partition;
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

  // An update right behind one of the same line takes that line and reads nothing. When
  // it needs a half that the previous update did not read, either choice is accepted.
  function automatic bit same_line_behind(bit thread, hlv_train_entry_t entry);
    return previous_issue[thread] == cycle - 1 && previous_entry[thread].set == entry.set &&
        previous_entry[thread].tag == entry.tag &&
        previous_entry[thread].domain == entry.domain && previous_sharing[thread] == mode.sharing;
  endfunction

  function automatic bit update_reads(bit thread, hlv_train_entry_t entry);
    return !same_line_behind(thread, entry);
  endfunction

  function automatic bit read_is_free(bit thread, hlv_train_entry_t entry);
    bit [1:0] needed;
    needed = thread_halves(thread, mode.sharing, entry);
    return same_line_behind(thread, entry) && (previous_halves[thread] & needed) != needed;
  endfunction

  // Arbiter with lookups modelled as busy read ports
  function automatic logic [NumLanes-1:0] arbitrate(
      hlv_lane_req_t [NumLanes-1:0] requests, bit [NumReadCopies-1:0][NumHalfBanks-1:0] busy,
      bit [NumLanes-1:0] held, bit held_urgent, bit first);
    logic [NumLanes-1:0] grants;
    bit [NumReadCopies-1:0][NumHalfBanks-1:0] read_taken;
    bit [NumHalfBanks-1:0] slot_taken;
    int unsigned step_lane[7];
    bit step_urgent[7];
    grants = '0;
    read_taken = '0;
    slot_taken = '0;
    step_lane = '{WalkLane, 32'(first), 32'(!first), 0, 32'(first), 32'(!first), WalkLane};
    step_urgent = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0};
    for (int step = 0; step < 7; step++) begin
      int unsigned lane;
      bit fits;
      if (step == 3) begin
        // Lookups take their ports between urgent and other lane requests
        read_taken = read_taken | busy;
        continue;
      end
      lane = step_lane[step];
      if (!requests[lane].valid || requests[lane].urgent != step_urgent[step]) continue;
      if (held[lane] && (held_urgent || !step_urgent[step])) continue;
      fits = 1'b1;
      for (int half = 0; half < 2; half++) begin
        int unsigned hb;
        hb = 2 * requests[lane].bank + half;
        if (requests[lane].halves[half] &&
            ((requests[lane].read && read_taken[requests[lane].copy][hb]) || slot_taken[hb]))
          fits = 1'b0;
      end
      if (!fits) continue;
      grants[lane] = 1'b1;
      for (int half = 0; half < 2; half++) begin
        int unsigned hb;
        hb = 2 * requests[lane].bank + half;
        if (requests[lane].halves[half]) begin
          if (requests[lane].read) read_taken[requests[lane].copy][hb] = 1'b1;
          slot_taken[hb] = 1'b1;
        end
      end
    end
    return grants;
  endfunction

  // Lookups never share their reads with an update here
  assign lane_ride = '0;

  always_comb begin
    lane_grant = '0;
    if (!init_busy && rst_n)
      lane_grant = arbitrate(lane_req, lookup_busy, withhold, withhold_urgent, favourite);
  end

  // Walk request
  always_comb begin
    walk_req = '0;
    walk_req.valid = walk_active && !walk_issued_all;
    walk_req.set = walk_set[MaxSetBits-1:0];
    walk_req.partition = walk_partition;
    walk_req.domains = walk_domains;
  end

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
        if (suppress != '0) check_request_fields(thread, head);
        previous_issue[thread] = cycle;
        previous_entry[thread] = head.entry;
        previous_sharing[thread] = mode.sharing;
        previous_halves[thread] = lane_req[thread].halves;
        operation.copy = thread;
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

  // Apply the operations that reach S2 to the reference
  task automatic apply_stage_two();
    for (int lane = 0; lane < NumLanes; lane++) begin
      operation_t operation;
      operation = pipe[lane][2];
      if (!operation.valid) continue;
      if (operation.walk) begin
        model.apply_walk(operation.set, operation.partition, operation.domains);
      end else begin
        ref_counter_write_t writes[NumSlots];
        ref_outcome_e outcome;
        outcome = model.apply_update(
            operation.thread,
            operation.entry,
            operation.mode,
            suppress[operation.entry.domain],
            writes
        );
        for (int slot = 0; slot < NumSlots; slot++) begin
          counter_expect_t expect_write;
          expect_write.valid = writes[slot].valid;
          expect_write.row = writes[slot].row;
          expect_write.data = writes[slot].data;
          counter_due[cycle+2][operation.thread][slot] = expect_write;
        end
      end
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      snapshot_t snapshot;
      if (!pipe[lane][2].valid) continue;
      snapshot.set = pipe[lane][2].set;
      for (int way = 0; way < NumWays; way++) begin
        snapshot.meta[way]   = model.meta[snapshot.set][way];
        snapshot.values[way] = model.values[snapshot.set][way];
      end
      snapshot_due.push_back(snapshot);
      snapshot_cycle.push_back(cycle + 1);
    end
  endtask

  // Compare one set of the arrays with the reference words
  function automatic int unsigned compare_set(int unsigned set, hlv_meta_t meta[NumWays],
                                              hlv_values_t values[NumWays], string context_name);
    int unsigned mismatches;
    mismatches = 0;
    for (int way = 0; way < NumWays; way++) begin
      hlv_meta_t actual;
      hlv_meta_t expected;
      int unsigned hb;
      int unsigned count;
      bit differs;
      hb = 2 * set_bank(set) + way / 2;
      actual = meta_array[hb][way%2][set_row(set)];
      expected = meta[way];
      differs = actual.valid !== expected.valid;
      count = expected.count_m1 + 1;
      if (!differs && expected.valid) begin
        differs = actual.owner !== expected.owner || actual.domain !== expected.domain ||
            actual.tag !== expected.tag || actual.gen !== expected.gen ||
            actual.count_m1 !== expected.count_m1;
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (slot < count) begin
            if (actual.hist[slot] !== expected.hist[slot]) differs = 1'b1;
            if (value_array[hb][set_row(set)*2+way%2][slot] !== values[way][slot]) differs = 1'b1;
          end
        end
      end
      if (differs) begin
        mismatches++;
        error($sformatf(
              "%s set %0d way %0d: table %p values %p, expected %p values %p",
              context_name,
              set,
              way,
              actual,
              value_array[hb][set_row(
                  set
              )*2+way%2],
              expected,
              values[way]
              ));
      end
    end
    return mismatches;
  endfunction

  // Environment: arrays, read data, checks and the reference, once per cycle
  always @(posedge clk) begin
    hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] next_meta;
    hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] next_values;
    hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] next_counters;
    bit [NumLanes-1:0] granted;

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
      walk_partition <= 1'b0;
      walk_domains <= '0;
      walk_wait_since <= 0;
      pend_valid <= 1'b0;
      pend_partition <= 1'b0;
      pend_domains <= '0;
      suppress <= '0;
      favourite <= 1'b0;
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
            ) || lane_req[WalkLane].copy != walk_set[0] || lane_req[WalkLane].halves != 2'b11 ||
                !lane_req[WalkLane].read)
          error($sformatf(
                "walk lane request bank %0d row %0d copy %0d halves %b for set %0d",
                lane_req[WalkLane].bank,
                lane_req[WalkLane].row,
                lane_req[WalkLane].copy,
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
      end
      if (walk_issue != granted[WalkLane])
        error($sformatf("walk issue %0d with walk lane grant %0d", walk_issue, granted[WalkLane]));

      // Check value reads against the operations in S1
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!lane_value_read[lane].valid) continue;
        if (!pipe[lane][1].valid) error($sformatf("lane %0d value read outside S1", lane));
        else if (!pipe[lane][1].read)
          error($sformatf("lane %0d value read without a granted read port", lane));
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

      // Check that table writes use the write slots of operations in S3
      begin
        bit any_write;
        any_write = 1'b0;
        for (int hb = 0; hb < NumHalfBanks; hb++) begin
          bit owned;
          if (table_write[hb].meta_en == '0 && !table_write[hb].value_en) continue;
          any_write = 1'b1;
          owned = 1'b0;
          for (int lane = 0; lane < NumLanes; lane++) begin
            if (pipe[lane][3].valid && pipe[lane][3].bank == hb / 2 &&
                pipe[lane][3].halves[hb%2] && pipe[lane][3].row == table_write[hb].row[RowBits-1:0])
              owned = 1'b1;
          end
          if (!owned)
            error($sformatf(
                  "table write to half-bank %0d row %0d without an operation in S3",
                  hb,
                  table_write[hb].row
                  ));
        end
        if (any_write) table_write_cycles++;
      end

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

      // Check occupancy against the table
      if (!init_busy && init_row >= InitCycles) begin
        int unsigned count[NumThreads];
        count = '{0, 0};
        for (int hb = 0; hb < NumHalfBanks; hb++) begin
          for (int way = 0; way < WaysPerHalf; way++) begin
            for (int row = 0; row < MetaRows; row++) begin
              if (meta_array[hb][way][row].valid) count[meta_array[hb][way][row].owner]++;
            end
          end
        end
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (occupancy[thread] != count[thread])
            error($sformatf(
                  "occupancy of thread %0d is %0d, table holds %0d",
                  thread,
                  occupancy[thread],
                  count[thread]
                  ));
        end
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
        for (int half = 0; half < 2; half++) begin
          int unsigned hb;
          int unsigned row;
          if (!lane_req[lane].halves[half]) continue;
          hb  = 2 * lane_req[lane].bank + half;
          row = lane_req[lane].row;
          for (int way = 0; way < WaysPerHalf; way++) begin
            if (table_write[hb].meta_en[way] && table_write[hb].row == row) begin
              next_meta[lane_req[lane].copy][hb][way] = random_meta();
              undefined_reads[0]++;
            end else next_meta[lane_req[lane].copy][hb][way] = meta_array[hb][way][row];
          end
        end
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        int unsigned hb;
        int unsigned row;
        if (!lane_value_read[lane].valid || !pipe[lane][1].valid || !pipe[lane][1].read) continue;
        hb  = 2 * pipe[lane][1].bank + lane_value_read[lane].half;
        row = lane_value_read[lane].row;
        if (table_write[hb].value_en && {table_write[hb].row, table_write[hb].value_way} == row)
        begin
          next_values[pipe[lane][1].copy][hb] = random_values();
          undefined_reads[1]++;
        end else next_values[pipe[lane][1].copy][hb] = value_array[hb][row];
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
      for (int hb = 0; hb < NumHalfBanks; hb++) begin
        int unsigned row;
        row = table_write[hb].row[RowBits-1:0];
        for (int way = 0; way < WaysPerHalf; way++) begin
          if (table_write[hb].meta_en[way]) meta_array[hb][way][row] = table_write[hb].meta[way];
        end
        if (table_write[hb].value_en)
          value_array[hb][{row[RowBits-1:0], table_write[hb].value_way}] = table_write[hb].values;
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
          for (int hb = 0; hb < NumHalfBanks; hb++) begin
            for (int way = 0; way < WaysPerHalf; way++) meta_array[hb][way][row] = '0;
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
        void'(compare_set(snapshot.set, snapshot.meta, snapshot.values, "after write"));
      end

      // Reference in issue order
      apply_stage_two();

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
        operation.copy = walk_set[0];
        operation.partition = walk_partition;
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

      // Walk sequencer
      begin
        bit active;
        bit [NumDomains-1:0] pending;
        bit pending_partition;
        bit pending_valid;
        active = walk_active;
        pending = pend_domains | (walk_command ? walk_command_domains : '0);
        pending_partition = pend_partition | (walk_command && walk_command_partition);
        pending_valid = pend_valid | walk_command;
        if (walk_active && !walk_issued_all && walk_issue) begin
          if (walk_set == NumSets - 1) walk_issued_all <= 1'b1;
          else walk_set <= walk_set + 1;
          walk_wait_since <= cycle + 1;
        end else if (walk_active && walk_issued_all && !walk_busy &&
                     !pipe[WalkLane][1].valid && !pipe[WalkLane][2].valid &&
                     !pipe[WalkLane][3].valid) begin
          active = 1'b0;
          walks_done++;
        end
        if (!active && pending_valid) begin
          active = 1'b1;
          walk_issued_all <= 1'b0;
          walk_set <= 0;
          walk_partition <= pending_partition;
          walk_domains <= pending;
          walk_wait_since <= cycle + 1;
          suppress <= test_suppress | arm_suppress | pending;
          pending = '0;
          pending_partition = 1'b0;
          pending_valid = 1'b0;
        end else begin
          suppress <= test_suppress | arm_suppress | (active ? walk_domains : '0) | pending;
        end
        walk_active <= active;
        pend_domains <= pending;
        pend_partition <= pending_partition;
        pend_valid <= pending_valid;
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

      // Round-robin favourite between the thread lanes
      if (lane_req[0].valid && lane_req[1].valid && granted[favourite] && !granted[!favourite])
        favourite <= !favourite;

      // Shift the lane pipelines
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int stage = 4; stage > 0; stage--) pipe[lane][stage] = pipe[lane][stage-1];
        pipe[lane][0] = empty_operation();
      end
    end

    // Busy ports of lookups for the next cycle
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int hb = 0; hb < NumHalfBanks; hb++)
      lookup_busy[copy][hb] <= ($urandom_range(99) < busy_percent);
    end
  end

  // Drive one cycle of pushes. The caller clears push before waiting on anything else,
  // because two nonblocking writes of push in one time step lose the later one here.
  task automatic cycle_push(input bit valid0, input bit thread0, input hlv_train_entry_t entry0,
                            input bit valid1 = 1'b0, input bit thread1 = 1'b0,
                            input hlv_train_entry_t entry1 = '0);
    hlv_train_push_t [NumCommitPorts-1:0] next;
    next[0] = '{valid: valid0, thread: thread0, entry: entry0};
    next[1] = '{valid: valid1, thread: thread1, entry: entry1};
    push <= next;
    @(posedge clk);
  endtask

  task automatic idle(int unsigned cycles);
    if (cycles == 0) return;
    push <= '0;
    repeat (cycles) @(posedge clk);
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

  function automatic bit queues_empty();
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (fifo[thread].size() > 0 || input_stage[thread].size() > 0) return 1'b0;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int stage = 0; stage < 5; stage++) if (pipe[lane][stage].valid) return 1'b0;
    end
    return !walk_active && !pend_valid && !walk_busy && snapshot_cycle.size() == 0;
  endfunction

  // Wait until every update and walk has landed
  task automatic drain();
    int unsigned waited;
    push <= '0;
    @(posedge clk);
    waited = 0;
    while (!queues_empty()) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        error($sformatf("watchdog: training did not drain in %0d cycles", DrainLimit));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Reset, initialization sweep and a clean reference
  task automatic start_test(string name, hlv_mode_t start_mode);
    test_name   = name;
    test_errors = 0;
    $display("RUN  %s", name);
    mode <= start_mode;
    busy_percent = 0;
    withhold <= '0;
    withhold_urgent <= 1'b0;
    check_latency_one = 1'b0;
    check_exact_request = 1'b0;
    arm_requests = 0;
    test_suppress <= '0;
    walk_command <= 1'b0;
    walk_command_partition <= 1'b0;
    walk_command_domains <= '0;
    forbidden_set = -1;
    restart(1'b0);
  endtask

  // Reset the unit, keep the test, and optionally leave the last cycle to the caller
  task automatic restart(bit open_end);
    rst_n <= 1'b0;
    push <= '0;
    init_busy <= 1'b0;
    repeat (3) @(posedge clk);
    model.clear();
    for (int thread = 0; thread < NumThreads; thread++) begin
      fifo[thread].delete();
      input_stage[thread].delete();
      dut_events[thread] = '{default: 0};
      pushes[thread] = 0;
    end
    snapshot_due.delete();
    snapshot_cycle.delete();
    counter_due.delete();
    last_suppress = -100;
    table_write_cycles = 0;
    undefined_reads = '{0, 0, 0};
    walks_done = 0;
    for (int hb = 0; hb < NumHalfBanks; hb++) begin
      for (int row = 0; row < MetaRows; row++) begin
        for (int way = 0; way < WaysPerHalf; way++) meta_array[hb][way][row] = random_meta();
      end
      for (int row = 0; row < ValueRows; row++) value_array[hb][row] = random_values();
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        for (int row = 0; row < CounterRows; row++)
        counter_array[thread][slot][row] = random_counter_row();
      end
    end
    rst_n <= 1'b1;
    init_busy <= 1'b1;
    repeat (InitCycles) @(posedge clk);
    init_busy <= 1'b0;
    if (!open_end) @(posedge clk);
  endtask

  // Events, where a suppressed stale or refused update may count either way
  function automatic bit events_match(ref_events_t actual, ref_events_t expected,
                                      int unsigned ambiguous_stale, int unsigned ambiguous_refusal);
    int unsigned moved_stale;
    int unsigned moved_refusal;
    if (actual.queue_full != expected.queue_full || actual.allocation != expected.allocation ||
        actual.written != expected.written)
      return 1'b0;
    if (actual.stale > expected.stale || actual.refusal > expected.refusal) return 1'b0;
    moved_stale   = expected.stale - actual.stale;
    moved_refusal = expected.refusal - actual.refusal;
    if (moved_stale > ambiguous_stale || moved_refusal > ambiguous_refusal) return 1'b0;
    return actual.suppressed == expected.suppressed + moved_stale + moved_refusal;
  endfunction

  // Final comparison of the arrays, counters and events
  task automatic finish_test();
    drain();
    for (int set = 0; set < NumSets; set++) begin
      void'(compare_set(set, model.meta[set], model.values[set], "final"));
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
      if (!events_match(
              actual, expected, model.ambiguous_stale[thread], model.ambiguous_refusal[thread]
          ))
        error($sformatf("events of thread %0d: %p, expected %p", thread, actual, expected));
      if (occupancy[thread] != model.occupancy[thread])
        error($sformatf(
              "final occupancy of thread %0d is %0d, expected %0d",
              thread,
              occupancy[thread],
              model.occupancy[thread]
              ));
      if (pushes[thread] != expected.queue_full + expected.suppressed + expected.stale +
          expected.refusal + expected.written)
        error($sformatf("reference lost updates of thread %0d", thread));
    end
    if (model.multiple_matches != 0)
      error($sformatf("reference met %0d lines matching twice", model.multiple_matches));
    $display("     undefined reads: meta %0d, values %0d, counters %0d; walks %0d",
             undefined_reads[0], undefined_reads[1], undefined_reads[2], walks_done);
    for (int thread = 0; thread < NumThreads; thread++) begin
      $display(
          "     thread %0d: pushed %0d, written %0d, allocated %0d, queue full %0d, stale %0d, suppressed %0d, refused %0d",
          thread, pushes[thread], dut_events[thread].written, dut_events[thread].allocation,
          dut_events[thread].queue_full, dut_events[thread].stale, dut_events[thread].suppressed,
          dut_events[thread].refusal);
    end
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // Start a walk now or behind the running one
  task automatic request_walk(bit [NumDomains-1:0] domains, bit partition);
    push <= '0;
    walk_command <= 1'b1;
    walk_command_domains <= domains;
    walk_command_partition <= partition;
    @(posedge clk);
    walk_command <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_walks();
    int unsigned waited;
    waited = 0;
    push <= '0;
    @(posedge clk);
    while (walk_active || pend_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 3 * NumSets * (WalkWait + 1)) begin
        error("watchdog: walk did not end");
        return;
      end
    end
  endtask

  `include "hlv_train_tests.svh"

endmodule
