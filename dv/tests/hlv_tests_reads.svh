// Shared reads, followers and the walk after the sweep

localparam bit [DomainBits-1:0] ReadsDomain = 20;
localparam bit [DomainBits-1:0] ReadsDomainWalk = 21;
localparam bit [DomainBits-1:0] ReadsDomainSweep = 22;
localparam int FreshCounterMax = 15;

// Lookup of the next cycle with its response checked against an expected reason and value
typedef struct {
  bit [RobIdBits-1:0] rob_id;
  longint presented;
  hlv_reason_e reason;
  bit [63:0] value;
  string what;
} tb_expected_rsp_t;

tb_expected_rsp_t expected_rsps[$];

function automatic void expect_lookup(int port, bit [DomainBits-1:0] domain, bit [63:0] pc,
                                      bit [63:0] value, hlv_reason_e reason, string what,
                                      int offset = 0);
  tb_expected_rsp_t e;
  e.rob_id = stage_lookup(port, 0, domain, pc, value, offset);
  e.presented = cycle;
  e.reason = reason;
  e.value = reason == ReasonPredicted ? domain_value(domain, value) : '0;
  e.what = what;
  expected_rsps.push_back(e);
endfunction

// Compare the responses of the lookups staged by expect_lookup
task automatic check_expected_lookups();
  tb_ext_pair_t pair;
  wait_cycles(4);
  foreach (expected_rsps[i]) begin
    tb_expected_rsp_t e;
    e = expected_rsps[i];
    if (!ext_find_pair(0, e.rob_id, pair) || pair.cycle != e.presented) begin
      test_check(0, $sformatf("%s: no response to the lookup of cycle %0d", e.what, e.presented));
      continue;
    end
    test_check(pair.rsp.valid && pair.rsp.reason == e.reason && pair.rsp.value == e.value, $sformatf(
               "%s: lookup of cycle %0d got %s 0x%016x, expected %s 0x%016x", e.what, e.presented,
               rsp_text(pair.rsp), pair.rsp.value, reason_name(e.reason), e.value));
  end
  expected_rsps.delete();
endtask

// Free every entry of thread 0 from a ROB id on, without training
task automatic flush_from(bit [RobIdBits-1:0] rob_id);
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: rob_id};
  @(cycle_end);
  wait_cycles(2);
endtask

// Bring counter 0 of thread 0's slot-0 table at history 0 to 15 in the 4-bit profile. A new line
// of thread 0 then predicts its value at once, and loses the prediction with its first matching
// update, whose history 1 selects a counter at 0. Each step below shows in a response.
task automatic prime_fresh_lines();
  hlv_reason_e reason;
  tb_ext_pair_t pair;
  set_mode(1, 0, 0, 0);
  for (int k = 0; k < FreshCounterMax; k++) begin
    train_load(0, ReadsDomain, set_pc(160 + k, 30), 64'hF000 + 64'(k), reason);
    hold_load(0, ReadsDomain, set_pc(160 + k, 30), 64'hF000 + 64'(k), pair);
    test_check(is_hit(pair.rsp.reason) && pair.rsp.predicted == (k >= 9), $sformatf(
               "priming: second lookup of line %0d got %s, %s expected", k, rsp_text(pair.rsp),
               k >= 9 ? "a prediction" : "low confidence"));
    stage_commit(0, 0);
    @(cycle_end);
    wait_cycles(8);
  end
  test_check(model.counters[ViewTrain][0][0][0] == FreshCounterMax, $sformatf(
             "priming: model counter at %0d", model.counters[ViewTrain][0][0][0]));
  $display("[%0d] %s: new lines of thread 0 now predict at once", cycle, test_name);
endtask

// A lookup of thread 0 on port 1 that loses its read port to a killed lookup on port 0
task automatic conflict_lookup(bit [DomainBits-1:0] domain, bit [63:0] pc, bit [63:0] value,
                               bit [63:0] pc_other, output tb_ext_pair_t pair);
  bit [RobIdBits-1:0] older;
  longint presented;
  older = core.next_rob_id[0];
  core.forced_lookup_valid[0] = 1;
  core.forced_lookup[0] = '{valid: 1, thread: 0, domain: domain, pc: pc_other, rob_id: older + 1};
  core.forced_lookup_valid[1] = 1;
  core.forced_lookup[1] = '{valid: 1, thread: 0, domain: domain, pc: pc, rob_id: older};
  core.forced_value[0] = value;
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: older + 1};
  presented = cycle;
  @(cycle_end);

  // Drop the killed load from the ROB model, which squashes from its young end
  foreach (core.rob[0][i])
    if (core.rob[0][i].rob_id == older + 1 && core.rob[0][i].lookup_cycle == presented) begin
      core.rob[0].delete(i);
      break;
    end
  wait_cycles(5);
  pair = '{default: 0};
  if (!ext_find_pair(0, older, pair))
    test_check(0, $sformatf("no response to the port 1 lookup of cycle %0d", presented));
endtask

// W1: an update shares the reads of a group that wins its port but is killed or refused
task automatic shared_read_round(int kind, int set);
  bit [63:0] pc_x;
  bit [63:0] pc_block;
  bit [63:0] pc_fill;
  bit [63:0] value;
  bit [RobIdBits-1:0] first;
  bit [RobIdBits-1:0] killed;
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  longint trained;
  longint c;
  string what;
  what = kind == 0 ? "group killed in its own cycle" :
         kind == 1 ? "group killed in the next cycle" : "group refused a VPQ entry";
  pc_x = set_pc(set, 0);
  pc_block = set_pc(set + 8, 1);
  pc_fill = set_pc(set + 1, 2);
  value = 64'h5100 + 64'(set);

  // A new line of pc_x, and a held load whose lookup names it
  train_load(0, ReadsDomain, pc_x, value, reason);
  hold_load(0, ReadsDomain, pc_x, value, pair);
  test_check(pair.rsp.predicted && pair.rsp.value == domain_value(ReadsDomain, value), $sformatf(
             "W1 %s: setup lookup got %s", what, rsp_text(pair.rsp)));
  first = core.next_rob_id[0];
  if (kind == 2) begin
    for (int k = 0; k < VpqPerThreadTb - 1; k++) begin
      void'(stage_lookup(0, 0, ReadsDomain, pc_fill, 64'h77));
      @(cycle_end);
    end
    wait_cycles(5);
    test_check(model.used[0] == VpqPerThreadTb, $sformatf(
               "W1 %s: thread 0 holds %0d entries, %0d expected", what, model.used[0], VpqPerThreadTb));
  end
  counter_read(0, CntTrained, trained);

  // Commit in c; the update is the oldest from c + 1 and waits while lookups need its port
  c = cycle;
  stage_commit(0, 0);
  @(cycle_end);
  case (kind)
    0, 1: begin
      for (int k = 1; k <= 2; k++) begin
        void'(stage_lookup(1, 0, ReadsDomain, pc_block, 64'h66));
        @(cycle_end);
      end

      // Issue in c + 3 with the group of pc_x, which a flush kills in c + 3 or c + 4
      killed = stage_lookup(0, 0, ReadsDomain, pc_x, value);
      if (kind == 0) begin
        core.forced_flush_valid[0] = 1;
        core.forced_flush[0] = '{valid: 1, rob_id: killed};
        @(cycle_end);
        expect_lookup(0, ReadsDomain, pc_x, value, ReasonPredicted, {"W1 ", what, ", c + 4"});
      end else begin
        @(cycle_end);
        void'(stage_lookup(0, 0, ReadsDomain, pc_x, value));
        core.forced_flush_valid[0] = 1;
        core.forced_flush[0] = '{valid: 1, rob_id: killed};
      end
      @(cycle_end);

      // The line lands in c + 6 with history 1, seen from the lookup of c + 5
      expect_lookup(0, ReadsDomain, pc_x, value, ReasonLowConf, {"W1 ", what, ", c + 5"});
      @(cycle_end);
      expect_lookup(0, ReadsDomain, pc_x, value, ReasonLowConf, {"W1 ", what, ", c + 6"});
      @(cycle_end);
    end
    default: begin
      // Port 0 takes the entry freed by the commit; port 1 is refused and shares its read
      void'(stage_lookup(0, 0, ReadsDomain, pc_fill, 64'h77));
      expect_lookup(1, ReadsDomain, pc_x, value, ReasonNoVpq, {"W1 ", what, ", c + 1"}, 1);
      @(cycle_end);

      // Free one entry for c + 3 by committing the oldest filler
      stage_commit(0, 0);
      @(cycle_end);

      // The line lands in c + 4, seen from the lookup of c + 3
      expect_lookup(0, ReadsDomain, pc_x, value, ReasonLowConf, {"W1 ", what, ", c + 3"});
      @(cycle_end);
      first = core.rob[0][0].rob_id;
    end
  endcase
  check_expected_lookups();
  flush_from(first);
  wait_cycles(8);
  expect_counter_delta(0, CntTrained, trained, kind == 2 ? 2 : 1, {"W1 ", what});
  $display("[%0d] W1 %s: the update of pc_x issued with the group's reads in cycle %0d", cycle, what,
           kind == 2 ? c + 1 : c + 3);
endtask

task automatic test_w1_shared_read_of_stopped_group();
  longint shared;
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;
  prime_fresh_lines();
  shared = model.stat_shared_reads[0];
  shared_read_round(0, 17);
  shared_read_round(1, 18);
  shared_read_round(2, 19);

  // A suppressed group cannot meet an update of its domain, which the same mask drops first
  $display("[%0d] W1: %s", cycle, model.summary());
  test_check(model.stat_shared_reads[0] - shared == 3, $sformatf(
             "the model saw %0d updates share a lookup's reads, 3 expected",
             model.stat_shared_reads[0] - shared));
endtask

// W2: the second of two updates of one line, issued in consecutive cycles, with another lookup
// outcome, needs its own read port
task automatic test_w2_follower_other_outcome();
  bit [63:0] pc_x;
  bit [63:0] pc_other;
  bit [63:0] pc_block;
  bit [63:0] value_a;
  bit [63:0] value_b;
  bit [RobIdBits-1:0] first;
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  longint follows;
  longint trained;
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;
  prime_fresh_lines();
  pc_x = set_pc(41, 0);
  pc_other = set_pc(49, 1);
  pc_block = set_pc(57, 2);
  value_a = 64'hA0A0;
  value_b = 64'hB0B0;

  // The first lookup names the line, the second loses its read port and names none
  train_load(0, ReadsDomain, pc_x, value_a, reason);
  hold_load(0, ReadsDomain, pc_x, value_a, pair);
  test_check(pair.rsp.predicted, $sformatf("W2: first lookup got %s", rsp_text(pair.rsp)));
  conflict_lookup(ReadsDomain, pc_x, value_b, pc_other, pair);
  test_check(pair.rsp.reason == ReasonBankConflict, $sformatf("W2: second lookup got %s",
                                                             rsp_text(pair.rsp)));
  follows = model.stat_follows[0];
  counter_read(0, CntTrained, trained);

  // Commits in c; the first update issues in c + 1 and the second waits for a read port
  stage_commit(0, 0);
  stage_commit(1, 0);
  @(cycle_end);
  @(cycle_end);
  first = core.next_rob_id[0];
  for (int k = 2; k <= 3; k++) begin
    void'(stage_lookup(1, 0, ReadsDomain, pc_block, 64'h66));
    @(cycle_end);
  end

  // The lookup of c + 4 carries the second update; the first lands in c + 4 with history 1
  expect_lookup(0, ReadsDomain, pc_x, value_a, ReasonLowConf, "W2 other outcome, c + 4");
  @(cycle_end);
  expect_lookup(0, ReadsDomain, pc_x, value_a, ReasonLowConf, "W2 other outcome, c + 5");
  @(cycle_end);

  // The second update lands in c + 7: value B in slot 0 at history 0
  expect_lookup(0, ReadsDomain, pc_x, value_b, ReasonPredicted, "W2 other outcome, c + 6");
  @(cycle_end);
  check_expected_lookups();
  flush_from(first);
  wait_cycles(8);
  expect_counter_delta(0, CntTrained, trained, 2, "W2 other outcome");
  $display("[%0d] W2 other outcome: %s", cycle, model.summary());
  test_check(model.stat_follows[0] == follows, "the model let the second update follow the first");
endtask

// W2: a named update that turns out stale still reads its line, and the next update of the same
// way follows it
task automatic test_w2_stale_then_follower();
  bit [63:0] pc_x;
  bit [63:0] pc_block;
  bit [63:0] value;
  bit [RobIdBits-1:0] first;
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  longint follows;
  longint trained;
  longint stale;
  longint access;
  int waited;
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;
  prime_fresh_lines();
  pc_x = set_pc(43, 0);
  pc_block = set_pc(51, 2);
  value = 64'hC0C0;

  // Two misses of pc_x; the first allocates way 0 and a third lookup names it
  hold_load(0, ReadsDomainWalk, pc_x, value, pair);
  test_check(pair.rsp.reason == ReasonTagMiss, $sformatf("W2 stale: first lookup got %s",
                                                         rsp_text(pair.rsp)));
  hold_load(0, ReadsDomainWalk, pc_x, value, pair);
  stage_commit(0, 0);
  @(cycle_end);
  wait_cycles(8);
  hold_load(0, ReadsDomainWalk, pc_x, value, pair);
  test_check(pair.rsp.predicted, $sformatf("W2 stale: lookup of the first line got %s",
                                           rsp_text(pair.rsp)));

  // The walk clears the line; the second miss then allocates way 0 again, one generation on
  ext_inval(ReadsDomainWalk, access);
  ext_wait_walk_idle(4000, waited);
  ext_probe(0, ReadsDomainWalk, pc_x, reason);
  test_check(reason == ReasonTagMiss, $sformatf("W2 stale: the walk left pc_x (%s)", reason_name(reason)));
  stage_commit(0, 0);
  @(cycle_end);
  wait_cycles(8);
  hold_load(0, ReadsDomainWalk, pc_x, value, pair);
  test_check(pair.rsp.predicted, $sformatf("W2 stale: lookup of the second line got %s",
                                           rsp_text(pair.rsp)));
  follows = model.stat_follows[0];
  counter_read(0, CntTrained, trained);
  counter_read(0, CntDropStale, stale);

  // Commits in c: the stale update issues in c + 1, the second follows it in c + 2 without a port
  stage_commit(0, 0);
  stage_commit(1, 0);
  @(cycle_end);
  @(cycle_end);
  first = core.next_rob_id[0];
  void'(stage_lookup(1, 0, ReadsDomainWalk, pc_block, 64'h66));
  @(cycle_end);

  // The second update lands in c + 5 with history 1
  expect_lookup(0, ReadsDomainWalk, pc_x, value, ReasonPredicted, "W2 stale, c + 3");
  @(cycle_end);
  expect_lookup(0, ReadsDomainWalk, pc_x, value, ReasonLowConf, "W2 stale, c + 4");
  @(cycle_end);
  check_expected_lookups();
  flush_from(first);
  wait_cycles(8);
  expect_counter_delta(0, CntDropStale, stale, 1, "W2 stale: the update naming the old line");
  expect_counter_delta(0, CntTrained, trained, 1, "W2 stale: the follower");
  $display("[%0d] W2 stale: %s", cycle, model.summary());
  test_check(model.stat_follows[0] == follows + 1, "the model did not let the second update follow");
endtask

// W3: an INVAL written during the initialization sweep starts its walk after the sweep
task automatic sweep_inval_round(int target);
  bit [31:0] data;
  bit [31:0] pending;
  longint first_ready;
  longint start;
  longint walk_seen;
  longint idle_seen;
  tb_apb_result_t result;
  int id;
  int polls;
  bit [RobIdBits-1:0] lookups[$];
  longint presented[$];

  // Ready cycle n is cycle first_ready + n - 1; the write's access phase is ready cycle target
  first_ready = cycle - model.ready_cycles;
  test_check(model.ready_cycles <= target - 2, $sformatf("sweep: ready cycle %0d already passed",
                                                         target - 2));
  while (model.ready_cycles < target - 2) @(cycle_end);
  void'(apb.push(1, ApbAddrBits'(reg_key(KeyRegInval)), 32'(ReadsDomainSweep), 4'hF, 3'b001));

  // The pending mask becomes the walk's at the end of ready cycle 129 or later
  start = first_ready + (target + 1 > InitCycles + 1 ? target + 1 : InitCycles + 1) - 1;
  lookups.delete();
  walk_seen = -1;
  idle_seen = -1;
  polls = 0;
  while (idle_seen < 0 && cycle < start + 800) begin
    id = apb.push(0, ApbAddrBits'(reg_key(KeyRegWalkMaskLo)), 0, 4'hF, 3'b001);
    while (!apb.take_result(id, result)) @(cycle_end);
    data = result.data;
    polls++;
    if (result.cycle <= start)
      test_check(data == 0, $sformatf(
                 "sweep: WALK_MASK_LO 0x%08h in cycle %0d, before the walk may start in cycle %0d",
                 data, result.cycle, start + 1));
    else if (data != 0 && walk_seen < 0) walk_seen = result.cycle;
    else if (data == 0 && walk_seen >= 0) idle_seen = result.cycle;

    // Look up the domain once in the sweep, once as the walk starts and once after it ends
    if (polls == 1 || (walk_seen == result.cycle) || idle_seen == result.cycle) begin
      lookups.push_back(stage_lookup(0, 0, ReadsDomainSweep, set_pc(5, 0), 64'h22));
      presented.push_back(cycle);
    end
    if (result.cycle > first_ready + target - 1 && result.cycle <= start) begin
      reg_read(KeyRegPendMaskLo, pending);
      test_check(pending == 32'(1) << ReadsDomainSweep, $sformatf(
                 "sweep: PEND_MASK_LO 0x%08h while the sweep runs", pending));
    end
  end
  $display("[%0d] sweep: INVAL in ready cycle %0d, walk seen from cycle %0d (ready %0d), empty again in cycle %0d; %0d polls",
           cycle, target, walk_seen, walk_seen - first_ready + 1, idle_seen, polls);
  test_check(walk_seen > start && walk_seen <= start + 4, $sformatf(
             "sweep: walk mask first seen in cycle %0d, expected from cycle %0d", walk_seen, start + 1));

  // One operation per cycle with no lookups: set 255 issues in start + 256, the walk ends in
  // start + 260
  test_check(idle_seen > start + 260 && idle_seen <= start + 264, $sformatf(
             "sweep: walk mask empty again in cycle %0d, expected from cycle %0d", idle_seen,
             start + 261));

  // Initializing in the sweep, suppressed until the walk ends, then a miss
  wait_cycles(5);
  foreach (lookups[i]) begin
    tb_ext_pair_t pair;
    hlv_reason_e expected;
    expected = presented[i] < first_ready + InitCycles ? ReasonInit :
               presented[i] <= start + 260 ? ReasonSuppressed : ReasonTagMiss;
    if (!ext_find_pair(0, lookups[i], pair) || pair.cycle != presented[i])
      test_check(0, $sformatf("sweep: no response to the lookup of cycle %0d", presented[i]));
    else
      test_check(pair.rsp.reason == expected, $sformatf(
                 "sweep: lookup of the domain in cycle %0d got %s, expected %s", presented[i],
                 rsp_text(pair.rsp), reason_name(expected)));
  end
  test_check(lookups.size() >= 2, $sformatf("sweep: %0d lookups of the domain, 2 or 3 expected", lookups.size()));
  flush_from(lookups[0]);
endtask

task automatic test_w3_inval_during_sweep();
  hlv_reason_e reason;
  bit [31:0] status;
  int waited;
  ext_monitor_start();
  ext_directed_core();
  set_mode(1, 0, 1, 0);

  // Early in the sweep, in its last cycle and in the cycle after it
  sweep_inval_round(4);
  reset_block(3);
  set_mode(1, 0, 1, 0);
  sweep_inval_round(InitCycles);
  reset_block(4);
  set_mode(1, 0, 1, 0);
  sweep_inval_round(InitCycles + 1);

  // Lookups of the domain are suppressed from the write until the walk ends
  reg_write(KeyRegInval, 32'(ReadsDomainSweep));
  ext_probe(0, ReadsDomainSweep, set_pc(3, 0), reason);
  test_check(reason == ReasonSuppressed, $sformatf("sweep: lookup during the walk got %s",
                                                   reason_name(reason)));
  reg_read(KeyRegStatus, status);
  test_check((status & reg_key(KeyStatusWalkBusy)) != 0, $sformatf("sweep: STATUS 0x%08h", status));
  ext_wait_walk_idle(4000, waited);
endtask

// Shared mode with both threads in the same few sets: evictions, caps, held victims and walks
task automatic test_random_shared_contention();
  bit [31:0] caps_values[4] = '{32'h0000_0404, 32'h0000_0202, 32'h0000_0103, 32'h0000_0004};

  // Three lines of each thread in each of eight sets, one set per bank
  for (int t = 0; t < NumThreads; t++) begin
    core.loads[t].delete();
    core.load_pos[t] = 0;
    for (int i = 0; i < 24; i++)
      core.add_load(t, set_pc(3 + 9 * (i % 8), i / 8 + 12 * t),
                    i % 4 == 3 ? PatternRepeating : PatternConstant,
                    64'h0C00_0000_0000_0000 + 64'(i) + 64'(t) * 64'h100, 0, 2);
  end
  core.lookup_percent = 100;
  core.wb_again_percent = 2;
  core.flush_percent = 1;
  core.domain_pool[0] = '{0, 3};
  core.domain_pool[1] = '{1, 3};
  core.domain_change_percent = 5;
  start_block(1);
  watch_counters();
  for (int part = 0; part < 8; part++) begin
    reg_write(KeyRegCaps, caps_values[part % 4]);
    wait_cycles(1200);
    if (part == 3 || part == 6) reg_write(KeyRegInval, 32'h3);
    if (part == 5) begin
      set_mode(1, 0, 1, 0);
      wait_cycles(300);
      set_mode(1, 0, 1, 1);
    end
    $display("[%0d] %s: part %0d of 8, predictions t0 %0d t1 %0d, evictions %0d, same-set pairs %0d, held victims %0d",
             cycle, test_name, part + 1, core.predicted_seen[0], core.predicted_seen[1],
             model.stat_evictions[0] + model.stat_evictions[1], model.stat_same_cycle_sets,
             model.stat_held_victims);
  end
  counter_watch_on = 0;
  $display("[%0d] %s: %s", cycle, test_name, model.summary());
  test_check(model.stat_evictions[0] > 0 && model.stat_evictions[1] > 0,
             "a thread never evicted a line of the other");
  test_check(model.stat_refusals[1] > 0 && model.stat_walk_clears > 0,
             "no refusal at a cap of 0, or no line cleared by a walk");
  test_check(model.stat_table_checks[0] > 1000 && model.stat_table_checks[1] > 1000,
             "fewer than 1000 table outcomes of a thread were compared");
endtask

task automatic run_reads_test(string name, output bit found);
  found = 1;
  case (name)
    "w1_shared_read_of_stopped_group": test_w1_shared_read_of_stopped_group();
    "w2_follower_other_outcome": test_w2_follower_other_outcome();
    "w2_stale_then_follower": test_w2_stale_then_follower();
    "w3_inval_during_sweep": test_w3_inval_during_sweep();
    "random_shared_contention": test_random_shared_contention();
    default: found = 0;
  endcase
endtask
