// Ordering tests

localparam bit [DomainBits-1:0] OrderDomain0 = 2;
localparam bit [DomainBits-1:0] OrderDomain1 = 3;
localparam bit [DomainBits-1:0] OrderDomainFill = 4;
localparam bit [DomainBits-1:0] OrderDomainInval = 7;

// Wait until the given cycle is the next one driven
task automatic wait_until(longint target);
  test_check(cycle <= target, $sformatf("schedule: cycle %0d already passed (now %0d)", target, cycle));
  while (cycle < target) @(cycle_end);
endtask

// Lookup on a port in the cycle driven next; returns its ROB id
function automatic bit [RobIdBits-1:0] stage_lookup(int port, int thread, bit [DomainBits-1:0] domain,
                                                    bit [63:0] pc, bit [63:0] value, int offset = 0);
  bit [RobIdBits-1:0] rob_id;
  rob_id = core.next_rob_id[thread] + offset;
  core.forced_lookup_valid[port] = 1;
  core.forced_lookup[port] = '{
      valid: 1,
      thread: thread[0],
      domain: domain,
      pc: pc,
      rob_id: rob_id
  };
  core.forced_value[thread] = value;
  return rob_id;
endfunction

// Commit of a thread's oldest load on a port in the cycle driven next
function automatic void stage_commit(int port, int thread);
  core.retire_silent(thread);
  if (core.rob[thread].size() == 0 || !core.rob[thread][0].has_entry ||
      core.rob[thread][0].wb_cycle < 0 || core.rob[thread][0].wb_cycle >= cycle) begin
    test_check(0, $sformatf("no written-back load of thread %0d to commit in cycle %0d", thread, cycle));
    return;
  end
  core.forced_commit_valid[port] = 1;
  core.forced_commit[port] = '{
      valid: 1,
      thread: thread[0],
      vpq_idx: core.rob[thread][0].vpq_idx,
      rob_id: core.rob[thread][0].rob_id
  };
  void'(core.rob[thread].pop_front());
endfunction

// Load looked up now and written back by the core model, committed later by the test
task automatic hold_load(int thread, bit [DomainBits-1:0] domain, bit [63:0] pc, bit [63:0] value,
                         output tb_ext_pair_t pair, input int port = 0);
  bit [RobIdBits-1:0] rob_id;
  rob_id = stage_lookup(port, thread, domain, pc, value);
  @(cycle_end);
  wait_cycles(5);
  if (!ext_find_pair(thread, rob_id, pair)) begin
    test_check(0, $sformatf("no response for thread %0d rob_id 0x%0h", thread, rob_id));
    pair = '{default: 0};
  end
endtask

// Load looked up, written back and committed, then left to land
task automatic train_load(int thread, bit [DomainBits-1:0] domain, bit [63:0] pc, bit [63:0] value,
                          output hlv_reason_e reason);
  tb_ext_pair_t pair;
  hold_load(thread, domain, pc, value, pair);
  reason = pair.rsp.reason;
  stage_commit(0, thread);
  @(cycle_end);
  wait_cycles(8);
endtask

function automatic string hit_text(bit hit);
  return hit ? "a hit" : "a miss";
endfunction

// Probe a line and compare hit or miss with the rule's expectation
task automatic expect_line(int thread, bit [DomainBits-1:0] domain, bit [63:0] pc, bit hit, string what);
  hlv_reason_e reason;
  ext_probe(thread, domain, pc, reason);
  test_check(is_hit(reason) == hit, $sformatf("%s: thread %0d pc 0x%0h got %s, expected %s", what,
                                             thread, pc, reason_name(reason), hit_text(hit)));
endtask

task automatic expect_occupancy(int expected0, int expected1, string what);
  bit [31:0] data[NumThreads];
  reg_read(KeyRegOcc0, data[0]);
  reg_read(KeyRegOcc1, data[1]);
  test_check(data[0] == expected0 && data[1] == expected1, $sformatf(
             "%s: OCC0 %0d OCC1 %0d, expected %0d and %0d", what, data[0], data[1], expected0,
             expected1));
endtask

task automatic counter_delta_start(int thread, int index, output longint value);
  counter_read(thread, index, value);
endtask

task automatic expect_counter_delta(int thread, int index, longint start, longint delta, string what);
  longint value;
  counter_read(thread, index, value);
  test_check(value - start == delta, $sformatf("%s: thread %0d counter %0d rose by %0d, expected %0d",
                                               what, thread, index, value - start, delta));
endtask

// Both threads miss in one set in one cycle and commit in one cycle, so both allocate together
task automatic allocate_pair(int set, int tag0, int tag1, bit [63:0] value0, bit [63:0] value1);
  bit [RobIdBits-1:0] rob_id[NumThreads];
  rob_id[0] = stage_lookup(0, 0, OrderDomain0, set_pc(set, tag0), value0);
  rob_id[1] = stage_lookup(1, 1, OrderDomain1, set_pc(set, tag1), value1);
  @(cycle_end);
  wait_cycles(5);
  stage_commit(0, 0);
  stage_commit(1, 1);
  @(cycle_end);
  wait_cycles(10);
endtask

// Same-cycle allocations: favourite first, alternation, and a refusal of a thread at its cap
task automatic test_v2_alloc_same_set_same_cycle();
  hlv_reason_e reason;
  longint refusals[NumThreads];
  longint same_before;
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;
  same_before = model.stat_same_cycle_sets;

  // Empty set 21: thread 0 is the favourite and takes way 0, thread 1 way 1
  allocate_pair(21, 0, 1, 64'h2100, 64'h2101);
  expect_line(0, OrderDomain0, set_pc(21, 0), 1, "first pair");
  expect_line(1, OrderDomain1, set_pc(21, 1), 1, "first pair");
  expect_occupancy(1, 1, "first pair");

  // Thread 1 is the favourite now and takes way 2, thread 0 way 3
  allocate_pair(21, 2, 3, 64'h2102, 64'h2103);
  for (int k = 0; k < 4; k++)
    expect_line(k % 2, k % 2 ? OrderDomain1 : OrderDomain0, set_pc(21, k), 1, "second pair");
  expect_occupancy(2, 2, "second pair");

  // Thread 0 alone replaces way 0, the lowest way whose NRU bit is clear, which holds its first line
  train_load(0, OrderDomain0, set_pc(21, 4), 64'h2104, reason);
  expect_line(0, OrderDomain0, set_pc(21, 0), 0, "way 0 after thread 0's single allocation");
  for (int k = 1; k < 5; k++)
    expect_line(k % 2, k % 2 ? OrderDomain1 : OrderDomain0, set_pc(21, k), 1, "set 21 after the single allocation");
  $display("[%0d] v2 same cycle: two pairs allocated in set 21", cycle);

  // Set 45: thread 1 line in way 0, thread 0 lines in ways 1 to 3, NRU bit of way 3 only
  train_load(1, OrderDomain1, set_pc(45, 10), 64'h4510, reason);
  for (int k = 11; k < 14; k++) train_load(0, OrderDomain0, set_pc(45, k), 64'h4500 + 64'(k), reason);
  expect_occupancy(5, 3, "set 45 filled");

  // Thread 1 at its cap of 1: thread 0, the favourite again, takes thread 1's only line
  reg_write(KeyRegCaps, 32'h0000_0104);
  for (int t = 0; t < NumThreads; t++) counter_read(t, CntRefusals, refusals[t]);
  allocate_pair(45, 20, 21, 64'h4520, 64'h4521);
  expect_counter_delta(1, CntRefusals, refusals[1], 1, "thread 1 at its cap, only line taken by the favourite");
  expect_counter_delta(0, CntRefusals, refusals[0], 0, "favourite thread 0");
  expect_line(1, OrderDomain1, set_pc(45, 10), 0, "thread 1's line after the favourite's eviction");
  expect_line(0, OrderDomain0, set_pc(45, 20), 1, "favourite's new line");
  expect_line(1, OrderDomain1, set_pc(45, 21), 0, "refused line");
  expect_occupancy(6, 2, "after the refusal");

  // Thread 1 is the favourite: it takes way 1, thread 0 at its cap replaces way 2
  for (int t = 0; t < NumThreads; t++) counter_read(t, CntRefusals, refusals[t]);
  allocate_pair(45, 30, 31, 64'h4530, 64'h4531);
  expect_counter_delta(0, CntRefusals, refusals[0], 0, "thread 0 at its cap after the favourite");
  expect_counter_delta(1, CntRefusals, refusals[1], 0, "favourite thread 1");
  expect_line(0, OrderDomain0, set_pc(45, 11), 0, "way 1 taken by the favourite");
  expect_line(0, OrderDomain0, set_pc(45, 12), 0, "way 2 replaced by thread 0");
  expect_line(0, OrderDomain0, set_pc(45, 13), 1, "way 3");
  expect_line(0, OrderDomain0, set_pc(45, 30), 1, "thread 0's new line");
  expect_line(1, OrderDomain1, set_pc(45, 31), 1, "favourite's new line");
  expect_occupancy(5, 3, "after the fourth pair");

  // Later predictions of lines of both threads
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 1;
  for (int i = 0; i < 40; i++) begin
    tb_ext_pair_t pair;
    ext_load(0, OrderDomain0, set_pc(21, 4), 64'h2104, pair, 4);
    ext_load(1, OrderDomain1, set_pc(21, 3), 64'h2103, pair, 4);
  end
  $display("[%0d] v2 same cycle: %s", cycle, model.summary());
  test_check(model.stat_same_cycle_sets - same_before == 4, $sformatf(
             "%0d same-set allocation pairs in the model, 4 expected", model.stat_same_cycle_sets - same_before));
  test_check(model.stat_held_refusals >= 1, "no refusal for lack of a candidate in the model");
  test_check(core.predicted_seen[0] > 0 && core.predicted_seen[1] > 0,
             "a surviving line was never predicted");
endtask

// Allocations of both threads in one set in consecutive cycles: held victims
task automatic test_v2_alloc_same_set_consecutive();
  hlv_reason_e reason;
  tb_ext_pair_t pair;
  longint start;
  longint refusals;
  longint suppressed;
  longint held_before;
  int waited;
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;
  held_before = model.stat_held_victims;

  // Set 33: thread 0 one cycle ahead of thread 1, then thread 1 two cycles ahead of thread 0
  hold_load(0, OrderDomain0, set_pc(33, 0), 64'h3300, pair);
  hold_load(1, OrderDomain1, set_pc(33, 1), 64'h3301, pair);
  start = cycle;
  stage_commit(0, 0);
  @(cycle_end);
  stage_commit(0, 1);
  @(cycle_end);
  wait_cycles(10);
  hold_load(1, OrderDomain1, set_pc(33, 2), 64'h3302, pair);
  hold_load(0, OrderDomain0, set_pc(33, 3), 64'h3303, pair);
  stage_commit(0, 1);
  @(cycle_end);
  @(cycle_end);
  stage_commit(0, 0);
  @(cycle_end);
  wait_cycles(10);
  for (int k = 0; k < 4; k++)
    expect_line(k == 0 || k == 3 ? 0 : 1, k == 0 || k == 3 ? OrderDomain0 : OrderDomain1,
                set_pc(33, k), 1, "set 33");
  expect_occupancy(2, 2, "set 33");

  // Set 50: thread 0 lines in ways 0 to 2, thread 1 in way 3, NRU bits of ways 1 and 2
  for (int k = 0; k < 3; k++) train_load(0, OrderDomain0, set_pc(50, k), 64'h5000 + 64'(k), reason);
  train_load(1, OrderDomain1, set_pc(50, 3), 64'h5003, reason);
  train_load(0, OrderDomain0, set_pc(50, 0), 64'h5000, reason);
  train_load(0, OrderDomain0, set_pc(50, 2), 64'h5002, reason);
  train_load(0, OrderDomain0, set_pc(50, 1), 64'h5001, reason);
  train_load(0, OrderDomain0, set_pc(50, 2), 64'h5002, reason);
  test_check(is_hit(reason), "set 50: setup line missing");

  // Thread 0 allocates way 0 while thread 1 trains way 3, which clears the other NRU bits; thread
  // 1's allocation in the next cycle must skip way 0, which thread 0 holds
  hold_load(0, OrderDomain0, set_pc(50, 4), 64'h5004, pair);
  hold_load(1, OrderDomain1, set_pc(50, 3), 64'h5003, pair);
  test_check(is_hit(pair.rsp.reason), "set 50: thread 1's line missing");
  hold_load(1, OrderDomain1, set_pc(50, 5), 64'h5005, pair);
  stage_commit(0, 0);
  stage_commit(1, 1);
  @(cycle_end);
  stage_commit(0, 1);
  @(cycle_end);
  wait_cycles(10);
  expect_line(0, OrderDomain0, set_pc(50, 0), 0, "thread 0's line replaced in way 0");
  expect_line(0, OrderDomain0, set_pc(50, 4), 1, "thread 0's new line in the held way");
  expect_line(0, OrderDomain0, set_pc(50, 1), 0, "way 1, the victim after the held way");
  expect_line(1, OrderDomain1, set_pc(50, 5), 1, "thread 1's new line");
  expect_line(0, OrderDomain0, set_pc(50, 2), 1, "way 2");
  expect_line(1, OrderDomain1, set_pc(50, 3), 1, "way 3");
  expect_occupancy(4, 4, "set 50");

  // Set 60: thread 1's only line in way 0 at a cap of 1, thread 0 lines in ways 1 to 3
  train_load(1, OrderDomain1, set_pc(60, 0), 64'h6000, reason);
  for (int k = 1; k < 4; k++) train_load(0, OrderDomainFill, set_pc(60, k), 64'h6000 + 64'(k), reason);
  reg_write(KeyRegCaps, 32'h0000_0104);
  counter_read(1, CntRefusals, refusals);
  counter_read(0, CntDropSuppressed, suppressed);

  // Thread 0 chooses way 0 and is suppressed at its write; thread 1 in the next cycle sees its line
  // still there, at its cap, and its only candidate held
  hold_load(0, OrderDomainInval, set_pc(60, 4), 64'h6004, pair);
  hold_load(1, OrderDomain1, set_pc(60, 5), 64'h6005, pair);
  start = cycle;
  stage_commit(0, 0);
  @(cycle_end);
  stage_commit(0, 1);
  void'(apb.push(1, ApbAddrBits'(reg_key(KeyRegInval)), 32'(OrderDomainInval), 4'hF, 3'b001));
  @(cycle_end);
  wait_cycles(10);
  $display("[%0d] v2 consecutive: INVAL written in cycle %0d, thread 0 committed in cycle %0d",
           cycle, start + 2, start);
  ext_wait_walk_idle(4000, waited);
  expect_counter_delta(1, CntRefusals, refusals, 1, "thread 1 with its only candidate held");
  expect_counter_delta(0, CntDropSuppressed, suppressed, 1, "thread 0's allocation suppressed at its write");
  expect_line(1, OrderDomain1, set_pc(60, 0), 1, "thread 1's line, kept by the suppressed allocation");
  expect_line(1, OrderDomain1, set_pc(60, 5), 0, "thread 1's refused line");
  expect_occupancy(7, 5, "set 60");

  // Later predictions
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 1;
  for (int i = 0; i < 40; i++) begin
    ext_load(0, OrderDomain0, set_pc(33, 0), 64'h3300, pair, 4);
    ext_load(1, OrderDomain1, set_pc(33, 2), 64'h3302, pair, 4);
  end
  $display("[%0d] v2 consecutive: %s", cycle, model.summary());
  test_check(model.stat_held_victims - held_before >= 2, "the model removed no held victim");
  test_check(core.predicted_seen[0] > 0 && core.predicted_seen[1] > 0, "a line was never predicted");
endtask

// Thread 1 evicts a line of thread 0 while thread 0 looks it up in every cycle
task automatic evict_round(int set, int evictor, int port, bit [63:0] value);
  int victim_thread;
  bit [DomainBits-1:0] victim_domain;
  bit [DomainBits-1:0] evictor_domain;
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  bit [RobIdBits-1:0] rob_id[$];
  longint presented[$];
  bit [RobIdBits-1:0] first;
  longint commit_cycle;
  int checked;
  victim_thread = 1 - evictor;
  victim_domain = victim_thread ? OrderDomain1 : OrderDomain0;
  evictor_domain = evictor ? OrderDomain1 : OrderDomain0;

  // The victim thread fills the set; way 0 is the lowest with a clear NRU bit
  for (int k = 0; k < 4; k++) train_load(victim_thread, victim_domain, set_pc(set, k), value + 64'(k), reason);
  hold_load(evictor, evictor_domain, set_pc(set, 8), value ^ 64'hFF, pair);

  // Lookups of way 0's line in every cycle around the evicting commit
  first = core.next_rob_id[victim_thread];
  core.wb_on = 0;
  for (int k = -6; k <= 8; k++) begin
    rob_id.push_back(stage_lookup(port, victim_thread, victim_domain, set_pc(set, 0), value));
    presented.push_back(cycle);
    if (k == 0) begin
      commit_cycle = cycle;
      stage_commit(port == 0 ? 1 : 0, evictor);
    end
    @(cycle_end);
  end
  wait_cycles(4);

  // The line lands in cycle c + 4, so lookups of c + 2 and earlier hit and later ones miss
  checked = 0;
  foreach (rob_id[i]) begin
    bit expected_hit;
    int lands_in;
    expected_hit = presented[i] <= commit_cycle + 2;
    lands_in = int'(commit_cycle + 4 - presented[i]);
    if (!ext_find_pair(victim_thread, rob_id[i], pair)) begin
      test_check(0, $sformatf("evict: no response to the lookup of cycle %0d", presented[i]));
      continue;
    end
    test_check(is_hit(pair.rsp.reason) == expected_hit, $sformatf(
               "evict: lookup of cycle %0d with the eviction landing in C%0d: %s, expected %s",
               presented[i], lands_in, reason_name(pair.rsp.reason), hit_text(expected_hit)));
    if (lands_in >= 0 && lands_in <= 2) checked++;
  end
  test_check(checked == 3, "evict: the eviction did not land in C0, C1 and C2 of three lookups");
  $display("[%0d] evict: thread %0d took way 0 of set %0d, committed in cycle %0d; %0d lookups compared",
           cycle, evictor, set, commit_cycle, rob_id.size());

  // Free the victim thread's entries without training
  core.forced_flush_valid[victim_thread] = 1;
  core.forced_flush[victim_thread] = '{valid: 1, rob_id: first};
  @(cycle_end);
  core.wb_on = 1;
  wait_cycles(8);
endtask

task automatic test_evict_during_lookup();
  longint responses;
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;
  responses = model.stat_responses;
  evict_round(90, 1, 1, 64'h9000);
  evict_round(91, 1, 0, 64'h9100);
  evict_round(92, 0, 2, 64'h9200);
  $display("[%0d] evict: %0d responses compared; %s", cycle, model.stat_responses - responses,
           model.summary());
  test_check(model.stat_evictions[0] + model.stat_evictions[1] >= 3, "the model saw fewer than three evictions");
endtask

// An update issued 0 to 4 cycles before an INVAL write of its domain
task automatic inval_round(int thread, int set, int ahead, bit hit, bit [63:0] value);
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  longint trained;
  longint suppressed;
  longint commit_cycle;
  int waited;
  bit [63:0] pc;
  pc = set_pc(set, ahead + (hit ? 8 : 0));
  if (hit) begin
    train_load(thread, OrderDomainInval, pc, value, reason);
    wait_cycles(6);
  end
  hold_load(thread, OrderDomainInval, pc, value + 1, pair);
  test_check(is_hit(pair.rsp.reason) == hit, $sformatf(
             "inval: lookup before the command got %s, expected %s", reason_name(pair.rsp.reason),
             hit_text(hit)));
  counter_read(thread, CntTrained, trained);
  counter_read(thread, CntDropSuppressed, suppressed);

  // Commit in cycle c issues in c + 1; the INVAL write lands in c + 1 + ahead
  commit_cycle = cycle;
  stage_commit(0, thread);
  if (ahead == 0) void'(apb.push(1, ApbAddrBits'(reg_key(KeyRegInval)), 32'(OrderDomainInval), 4'hF, 3'b001));
  @(cycle_end);
  if (ahead > 0) begin
    wait_until(commit_cycle + ahead);
    void'(apb.push(1, ApbAddrBits'(reg_key(KeyRegInval)), 32'(OrderDomainInval), 4'hF, 3'b001));
    @(cycle_end);
  end
  wait_cycles(4);
  ext_wait_walk_idle(4000, waited);

  // Dropped when issued in the cycle of the write or one before, written otherwise
  expect_counter_delta(thread, CntDropSuppressed, suppressed, ahead <= 1 ? 1 : 0,
                       $sformatf("inval: %s issued %0d cycles before the command", hit ? "update" : "allocation", ahead));
  expect_counter_delta(thread, CntTrained, trained, ahead <= 1 ? 0 : 1,
                       $sformatf("inval: %s issued %0d cycles before the command", hit ? "update" : "allocation", ahead));
  expect_line(thread, OrderDomainInval, pc, 0, $sformatf("inval: reuse after an update issued %0d cycles before", ahead));
  $display("[%0d] inval: thread %0d %s issued %0d cycles before the command, walk took %0d cycles",
           cycle, thread, hit ? "update" : "allocation", ahead, waited);
endtask

task automatic test_v1_update_before_inval();
  tb_ext_pair_t pair;
  int old_predictions;
  int new_predictions;
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;
  for (int mode = 0; mode < 2; mode++) begin
    int thread;
    thread = mode;
    if (mode == 1) begin
      set_mode(1, 0, 1, 1);
      reg_write(KeyRegCaps, 32'h0000_0404);
    end
    for (int hit = 0; hit < 2; hit++)
      for (int ahead = 0; ahead <= 4; ahead++)
        inval_round(thread, 100 + 10 * mode + 5 * hit + ahead, ahead, hit[0],
                    64'h7000_0000 + 64'(100 * mode + 10 * hit + ahead));
  end

  // The domain is trained again with other values and never predicts an old one
  core.commit_on = 1;
  old_predictions = 0;
  new_predictions = 0;
  for (int i = 0; i < 30; i++) begin
    for (int ahead = 0; ahead <= 4; ahead++) begin
      ext_load(1, OrderDomainInval, set_pc(115 + ahead, ahead + 8), 64'h7100_0000 + 64'(ahead), pair, 2);
      if (pair.rsp.predicted) begin
        if (pair.rsp.value == domain_value(OrderDomainInval, 64'h7100_0000 + 64'(ahead))) new_predictions++;
        else old_predictions++;
      end
    end
  end
  $display("[%0d] inval: after reuse %0d predictions of new values, %0d of others; %s", cycle,
           new_predictions, old_predictions, model.summary());
  test_check(old_predictions == 0, "the reused domain predicted a value of its earlier use");
  test_check(new_predictions > 0, "the reused domain never predicted");
  test_check(model.stat_suppressed_late[0] == 4 && model.stat_suppressed_late[1] == 4, $sformatf(
             "model: %0d and %0d updates suppressed at their write, 4 and 4 expected",
             model.stat_suppressed_late[0], model.stat_suppressed_late[1]));
endtask

// Change to partitioned mode with allocations outside their owner's half in flight, and straight back
task automatic test_v3_partition_with_allocations_in_flight();
  tb_ext_pair_t pair;
  hlv_lookup_rsp_t low;
  hlv_lookup_rsp_t high;
  hlv_reason_e reason;
  longint base;
  int ids[$];
  bit [31:0] status;
  tb_apb_result_t result;
  bit [63:0] pc_x;
  longint lines_before;
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;
  lines_before = model.stat_partition_lines;

  // Thread 0 holds ways 0 and 1 of sets 130 to 133 and of set 140; pc_x goes to way 2 of set 140
  for (int s = 130; s < 134; s++)
    for (int k = 0; k < 2; k++) train_load(0, OrderDomain0, set_pc(s, k), 64'h1300 + 64'(k), reason);
  for (int k = 0; k < 2; k++) train_load(0, OrderDomain0, set_pc(140, k), 64'h1400 + 64'(k), reason);
  pc_x = set_pc(140, 5);
  core.commit_on = 1;
  for (int i = 0; i < 30; i++) ext_load(0, OrderDomain0, pc_x, 64'hAAAA, pair, 4);
  test_check(pair.rsp.predicted, "setup: pc_x not predicted in shared mode");
  core.commit_on = 0;
  expect_occupancy(11, 0, "setup");

  // Misses of both threads, held for their commits; pc_x loses its read port, so its update
  // searches for its line
  for (int s = 0; s < 4; s++) begin
    hold_load(0, OrderDomain0, set_pc(130 + s, 4), 64'h1304 + 64'(s), pair);
    hold_load(1, OrderDomain1, set_pc(150 + s, 4), 64'h1504 + 64'(s), pair, 1);
  end
  port_pair(OrderDomain0, set_pc(148, 1), OrderDomain0, pc_x, 1, low, high);
  test_check(high.valid && high.reason == ReasonBankConflict, "setup: pc_x did not lose its read port");
  wait_cycles(4);

  // Commits c to c + 4, partitioned write in c + 2 and shared write in c + 4
  base = cycle;
  for (int k = 0; k < 5; k++) begin
    stage_commit(0, 0);
    if (k < 4) stage_commit(1, 1);
    if (k == 1) begin
      ids.push_back(apb.push(1, ApbAddrBits'(reg_key(KeyRegCtrl)), ctrl_value(1, 0, 1, 0), 4'hF, 3'b001));
      ids.push_back(apb.push(1, ApbAddrBits'(reg_key(KeyRegCtrl)), ctrl_value(1, 0, 1, 1), 4'hF, 3'b001));
      ids.push_back(apb.push(0, ApbAddrBits'(reg_key(KeyRegStatus)), 0, 4'hF, 3'b001));
      ids.push_back(apb.push(0, ApbAddrBits'(reg_key(KeyRegOcc0)), 0, 4'hF, 3'b001));
      ids.push_back(apb.push(0, ApbAddrBits'(reg_key(KeyRegOcc1)), 0, 4'hF, 3'b001));
    end
    @(cycle_end);
  end
  foreach (ids[i]) begin
    while (!apb.take_result(ids[i], result)) @(cycle_end);
    if (i == 2) status = result.data;
  end
  $display("[%0d] v3: partitioned write in cycle %0d, shared write in cycle %0d, STATUS 0x%08h in cycle %0d",
           cycle, base + 2, base + 4, status, base + 6);
  test_check((status & reg_key(KeyStatusSharingEffective)) != 0 &&
             (status & reg_key(KeyStatusSharingPending)) == 0, $sformatf(
             "STATUS 0x%08h two cycles after the pending return to shared", status));
  wait_cycles(10);

  // Allocations issued up to the write landed outside their half and were cleared
  for (int s = 0; s < 4; s++) begin
    expect_line(0, OrderDomain0, set_pc(130 + s, 4), s >= 2, "thread 0's allocation around the change");
    expect_line(1, OrderDomain1, set_pc(150 + s, 4), s >= 2, "thread 1's allocation around the change");
  end

  // pc_x has one line, written under partitioned mode with its new value
  core.commit_on = 1;
  for (int i = 0; i < 30; i++) begin
    ext_load(0, OrderDomain0, pc_x, 64'hBBBB, pair, 4);
    test_check(is_hit(pair.rsp.reason), "pc_x missed after the quick change");
    test_check(!pair.rsp.predicted || pair.rsp.value != domain_value(OrderDomain0, 64'hAAAA), $sformatf(
               "pc_x predicted 0x%016x after the change, from its line cleared outside the half",
               pair.rsp.value));
  end
  $display("[%0d] v3: %s", cycle, model.summary());
  test_check(model.stat_partition_lines - lines_before == 5, $sformatf(
             "the clear removed %0d lines in the model, 5 expected", model.stat_partition_lines - lines_before));
endtask

// An urgent walk operation and an urgent update of the same copy and bank request in one cycle
task automatic test_urgent_walk_meets_urgent_update();
  tb_ext_pair_t pair;
  bit [RobIdBits-1:0] rob_id[$];
  longint presented[$];
  bit [RobIdBits-1:0] first;
  bit [63:0] pc_update;
  longint a;
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;
  pc_update = set_pc(32, 3);
  hold_load(0, OrderDomain0, pc_update, 64'hCAFE, pair);
  test_check(pair.rsp.reason == ReasonTagMiss, "setup: the update's lookup did not miss");

  // INVAL in cycle a: the walk requests set 0 from a + 2; the update is the oldest from a + 2,
  // and thread 0 looks up bank 0 in every cycle, so both wait 8 cycles and turn urgent in a + 10
  a = cycle + 3;
  first = core.next_rob_id[0];
  core.wb_on = 0;
  for (int d = -3; d <= 13; d++) begin
    bit [63:0] pc;
    pc = d >= 12 ? pc_update : set_pc(8 * (d + 5), 1);
    if (d == -1) void'(apb.push(1, ApbAddrBits'(reg_key(KeyRegInval)), 50, 4'hF, 3'b001));
    if (d == 1) stage_commit(1, 0);
    rob_id.push_back(stage_lookup(0, 0, OrderDomain0, pc, 64'h1234));
    presented.push_back(cycle);
    @(cycle_end);
  end
  wait_cycles(4);

  // Lookups lose to the walk in a + 10 and to the update in a + 11; the update's line lands in
  // a + 14, so the lookup of a + 12 misses it and the one of a + 13 hits it
  foreach (rob_id[i]) begin
    hlv_reason_e expected;
    bit known;
    known = 1;
    case (presented[i] - a)
      9: expected = ReasonTagMiss;
      10, 11: expected = ReasonBankConflict;
      12: expected = ReasonTagMiss;
      13: expected = ReasonLowConf;
      default: known = 0;
    endcase
    if (!known) continue;
    if (!ext_find_pair(0, rob_id[i], pair)) begin
      test_check(0, $sformatf("urgent: no response to the lookup of cycle %0d", presented[i]));
      continue;
    end
    test_check(pair.rsp.reason == expected || (expected == ReasonLowConf && pair.rsp.predicted), $sformatf(
               "urgent: lookup of cycle a + %0d got %s, expected %s", presented[i] - a,
               reason_name(pair.rsp.reason), reason_name(expected)));
  end
  $display("[%0d] urgent: INVAL in cycle %0d; %s", cycle, a, model.summary());
  test_check(model.stat_walk_over_update == 1, $sformatf(
             "the model saw %0d urgent walk operations beating an urgent update, 1 expected",
             model.stat_walk_over_update));

  // Free the lookups' entries without training
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: first};
  @(cycle_end);
  core.wb_on = 1;
  wait_cycles(300);
endtask

// An allocation over a line of the walked domain, issued one or two cycles before the walk
// operation of its set: the walk sees the new line and keeps it
task automatic walk_after_round(int set, int ahead, bit [DomainBits-1:0] walked,
                                bit [DomainBits-1:0] kept);
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  longint commit_cycle;
  int waited;

  // The walked domain's line in way 0, whose NRU bit is clear, another line in way 1
  train_load(0, walked, set_pc(set, 1), 64'h0A01, reason);
  train_load(0, kept, set_pc(set, 2), 64'h0A02, reason);
  hold_load(0, kept, set_pc(set, 3), 64'h0A03, pair);
  test_check(pair.rsp.reason == ReasonTagMiss, "walk after: setup lookup did not miss");

  // Commit in c, so the allocation issues in c + 1; INVAL in c + ahead - 2 - set, so that the
  // walk requests the set from c + ahead, one operation per cycle before it
  commit_cycle = cycle + set + 3;
  for (longint d = -set - 3; d <= 0; d++) begin
    if (d == ahead - 3 - set) void'(apb.push(1, ApbAddrBits'(reg_key(KeyRegInval)), 32'(walked), 4'hF, 3'b001));
    if (d == 0) stage_commit(1, 0);
    @(cycle_end);
  end
  ext_wait_walk_idle(4000, waited);
  expect_line(0, kept, set_pc(set, 3), 1, $sformatf("walk after: the new line, walk requesting set %0d from c + %0d", set, ahead));
  expect_line(0, kept, set_pc(set, 2), 1, "walk after: the other line");
  expect_line(0, walked, set_pc(set, 1), 0, "walk after: the replaced line of the walked domain");
  $display("[%0d] walk after: allocation in set %0d committed in cycle %0d, walk requesting the set from cycle %0d",
           cycle, set, commit_cycle, commit_cycle + ahead);
endtask

task automatic test_walk_after_allocation();
  longint clears;
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;
  walk_after_round(0, 1, 5, 9);
  walk_after_round(8, 2, 6, 10);
  walk_after_round(16, 3, 11, 12);
  walk_after_round(24, 1, 13, 14);
  $display("[%0d] walk after: %s", cycle, model.summary());
  test_check(model.stat_walks == 4, "the model ran fewer than four walks");
endtask

// Queue full while its oldest updates are suppressed: a suppressed drop frees its entry for the
// input stage in the same cycle
task automatic test_train_queue_full_during_suppression();
  tb_ext_pair_t pair;
  longint start[3];
  longint base;
  bit [RobIdBits-1:0] first;
  int waited;
  int counters[3] = '{CntDropQueueFull, CntTrained, CntDropSuppressed};
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;

  // Thread 0 holds 32 written-back misses of one domain in the 32 sets of bank 0
  for (int k = 0; k < VpqPerThreadTb; k++) hold_load(0, OrderDomainInval, set_pc(8 * k, 1), 64'h8000 + 64'(k), pair);
  foreach (counters[i]) counter_read(0, counters[i], start[i]);

  // Commits two per cycle in c to c + 15; lookups of another domain in bank 0 from c + 1 hold the
  // oldest update back until the queue holds 12, so one update leaves the queue in every cycle
  // from c + 7, and the INVAL write of c + 12 turns those into suppressed drops
  base = cycle;
  first = core.next_rob_id[0];
  core.wb_on = 0;
  for (int k = 0; k < 26; k++) begin
    if (k < 16) begin
      stage_commit(0, 0);
      stage_commit(1, 0);
    end
    if (k >= 1) void'(stage_lookup(2, 0, OrderDomain0, set_pc(8 * (k % 32), 2), 64'h1));
    if (k == 11) void'(apb.push(1, ApbAddrBits'(reg_key(KeyRegInval)), 32'(OrderDomainInval), 4'hF, 3'b001));
    @(cycle_end);
  end
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: first};
  @(cycle_end);
  core.wb_on = 1;
  ext_wait_walk_idle(4000, waited);

  // Six drops for lack of space, four updates written, the other 22 suppressed
  expect_counter_delta(0, CntDropQueueFull, start[0], 6, "queue full while suppressed drops free entries");
  expect_counter_delta(0, CntTrained, start[1], 4, "updates issued before the command");
  expect_counter_delta(0, CntDropSuppressed, start[2], 22, "updates suppressed before issue or at their write");
  $display("[%0d] queue full: commits from cycle %0d, INVAL in cycle %0d; %s", cycle, base, base + 12,
           model.summary());
endtask

task automatic run_order_test(string name, output bit found);
  found = 1;
  case (name)
    "v2_alloc_same_set_same_cycle": test_v2_alloc_same_set_same_cycle();
    "v2_alloc_same_set_consecutive": test_v2_alloc_same_set_consecutive();
    "evict_during_lookup": test_evict_during_lookup();
    "v1_update_before_inval": test_v1_update_before_inval();
    "v3_partition_with_allocations_in_flight": test_v3_partition_with_allocations_in_flight();
    "urgent_walk_meets_urgent_update": test_urgent_walk_meets_urgent_update();
    "walk_after_allocation": test_walk_after_allocation();
    "train_queue_full_during_suppression": test_train_queue_full_during_suppression();
    default: found = 0;
  endcase
endtask
