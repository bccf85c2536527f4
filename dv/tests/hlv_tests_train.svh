// Training and allocation tests

// PC of a set with a tag chosen by a small number
function automatic bit [63:0] set_pc(int set, int tag_number);
  return 64'(set << 1) | (64'(tag_number + 1) << 20);
endfunction

// Lookup without training: the load is squashed before it writes back
task automatic ext_probe(int thread, bit [DomainBits-1:0] domain, bit [63:0] pc,
                         output hlv_reason_e reason);
  bit [RobIdBits-1:0] rob_id;
  tb_ext_pair_t pair;
  bit wb;
  wb = core.wb_on;
  core.wb_on = 0;
  ext_lookup(thread, domain, pc, 0, rob_id);
  wait_cycles(4);
  reason = ReasonOff;
  if (ext_find_pair(thread, rob_id, pair)) reason = pair.rsp.reason;
  else test_check(0, $sformatf("probe of pc 0x%0h got no response", pc));
  core.forced_flush_valid[thread] = 1;
  core.forced_flush[thread] = '{valid: 1, rob_id: rob_id};
  @(cycle_end);
  core.wb_on = wb;
endtask

function automatic bit is_hit(hlv_reason_e reason);
  return reason inside {ReasonPredicted, ReasonLowConf};
endfunction

// Allocation rule of the specification for one set, for the expected victims
typedef struct {
  bit valid[NumWays];
  bit owner[NumWays];
  int line[NumWays];
  bit nru[NumWays];
} tb_set_state_t;

function automatic int expect_allocate(ref tb_set_state_t state, input int thread, bit shared_mode,
                                       int cap, int line_id);
  bit [3:0] allowed;
  bit [3:0] candidates;
  int own;
  int victim;
  bit all_set;
  allowed = shared_mode ? 4'b1111 : (thread ? 4'b1100 : 4'b0011);
  own = 0;
  for (int w = 0; w < NumWays; w++) if (state.valid[w] && state.owner[w] == thread) own++;
  if (!shared_mode) candidates = allowed;
  else if (own < cap) candidates = 4'b1111;
  else for (int w = 0; w < NumWays; w++) candidates[w] = state.valid[w] && state.owner[w] == thread;
  if (candidates == 0) return -1;
  victim = -1;
  for (int w = 0; w < NumWays && victim < 0; w++) if (candidates[w] && !state.valid[w]) victim = w;
  for (int w = 0; w < NumWays && victim < 0; w++) if (candidates[w] && !state.nru[w]) victim = w;
  for (int w = 0; w < NumWays && victim < 0; w++) if (candidates[w]) victim = w;
  state.valid[victim] = 1;
  state.owner[victim] = thread;
  state.line[victim] = line_id;
  state.nru[victim] = 1;
  all_set = 1;
  for (int w = 0; w < NumWays; w++) if (allowed[w] && !state.nru[w]) all_set = 0;
  if (all_set) for (int w = 0; w < NumWays; w++) if (allowed[w] && w != victim) state.nru[w] = 0;
  return victim;
endfunction

// Shared mode: thread 1 reallocates the line that thread 0's held load names
task automatic test_train_reallocated_by_other_thread();
  tb_ext_pair_t pair;
  bit [RobIdBits-1:0] rob_id;
  hlv_reason_e reason;
  longint stale_before;
  longint stale_after;
  longint trained_before;
  longint trained_after;
  longint alloc_before;
  longint alloc_after;
  bit [63:0] value_t1;
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);

  // Thread 0 allocates way 0 of set 77, then looks it up again and does not commit yet
  ext_load(0, 2, set_pc(77, 0), 64'h0A0A, pair);
  core.commit_on = 0;
  ext_lookup(0, 2, set_pc(77, 0), 64'h0A0A, rob_id);
  wait_cycles(5);
  test_check(ext_find_pair(0, rob_id, pair) && is_hit(pair.rsp.reason), $sformatf(
             "thread 0's second lookup did not hit its line: %s", reason_name(pair.rsp.reason)));
  wait_cycles(WriteMax);

  // Thread 1 takes ways 1 to 3, then its fourth line replaces way 0
  value_t1 = 64'h0000_1111_2222_0004;
  for (int k = 1; k <= 4; k++) begin
    ext_load(1, 2, set_pc(77, k), k == 4 ? value_t1 : 64'h1000 + 64'(k), pair, 6);
    ext_commit_head(1);
    wait_cycles(30);
  end
  wait_cycles(WriteMax);
  ext_probe(0, 2, set_pc(77, 0), reason);
  test_check(reason == ReasonTagMiss, $sformatf(
             "thread 0's line still hits after the reallocation: %s", reason_name(reason)));

  // The held update names a way whose generation has moved on
  counter_read(0, CntDropStale, stale_before);
  counter_read(0, CntTrained, trained_before);
  counter_read(0, CntAllocations, alloc_before);
  ext_commit_head(0);
  wait_cycles(40);
  counter_read(0, CntDropStale, stale_after);
  counter_read(0, CntTrained, trained_after);
  counter_read(0, CntAllocations, alloc_after);
  $display("[%0d] realloc: thread 0 stale %0d, trained %0d, allocations %0d after the held commit",
           cycle, stale_after - stale_before, trained_after - trained_before,
           alloc_after - alloc_before);
  test_check(stale_after - stale_before == 1, "the held update was not dropped as stale");
  test_check(trained_after == trained_before && alloc_after == alloc_before,
             "the held update wrote the table");

  // Thread 1's line holds only its own value and trains on
  core.commit_on = 1;
  for (int i = 0; i < 40; i++) ext_load(1, 2, set_pc(77, 4), value_t1, pair, 8);
  wait_cycles(20);
  ext_load(1, 2, set_pc(77, 4), value_t1, pair);
  test_check(pair.rsp.predicted && pair.rsp.value == domain_value(2, value_t1), $sformatf(
             "thread 1's line: %s 0x%016x, expected predicted 0x%016x",
             reason_name(
                 pair.rsp.reason
             ),
             pair.rsp.value,
             domain_value(
                 2, value_t1
             )
             ));
  foreach (ext_pairs[i])
    if (ext_pairs[i].req.thread == 1 && ext_pairs[i].rsp.predicted)
      test_check(ext_pairs[i].rsp.value != domain_value(2, 64'h0A0A), $sformatf(
                 "thread 1 predicted thread 0's value in cycle %0d", ext_pairs[i].cycle));
endtask

// Two PCs of one thread with equal set and tag fold share one line
task automatic test_train_partial_tag_alias();
  tb_ext_pair_t pair;
  bit [63:0] pc_a;
  bit [63:0] pc_b;
  bit [9:0] flip;
  longint allocations;
  bit [31:0] occupancy;
  ext_monitor_start();
  ext_directed_core();
  pc_a = 64'h0000_0000_0012_3456;
  flip = 10'h2A5;
  pc_b = pc_a ^ (64'(flip) << 9) ^ (64'(flip) << 19);
  test_check(pc_a != pc_b && pc_set(pc_a) == pc_set(pc_b) && pc_tag(pc_a) == pc_tag(pc_b),
             "setup: the two PCs do not alias");
  start_block(0);
  for (int i = 0; i < 40; i++) ext_load(0, 1, pc_a, 64'hAAAA, pair, 8);
  wait_cycles(20);
  ext_load(0, 1, pc_a, 64'hAAAA, pair);
  test_check(pair.rsp.predicted && pair.rsp.value == domain_value(1, 64'hAAAA), $sformatf(
             "setup: pc_a not predicted: %s 0x%016x", reason_name(pair.rsp.reason), pair.rsp.value
             ));

  // The alias hits the line of pc_a and predicts its value
  ext_load(0, 1, pc_b, 64'hBBBB, pair);
  $display("[%0d] alias: first lookup of pc_b: %s 0x%0h", cycle, reason_name(pair.rsp.reason),
           pair.rsp.value);
  test_check(is_hit(pair.rsp.reason), "pc_b did not hit the line of pc_a");
  test_check(!pair.rsp.predicted || pair.rsp.value == domain_value(1, 64'hAAAA), $sformatf(
             "pc_b predicted 0x%016x, which was never trained", pair.rsp.value));

  // Interleaved, both values live in one line
  for (int i = 0; i < 60; i++)
    ext_load(0, 1, i % 2 ? pc_b : pc_a, i % 2 ? 64'hBBBB : 64'hAAAA, pair, 8);
  ext_quiesce();
  counter_read(0, CntAllocations, allocations);
  reg_read(KeyRegOcc0, occupancy);
  $display("[%0d] alias: allocations %0d, OCC0 %0d", cycle, allocations, occupancy);
  test_check(allocations == 1 && occupancy == 1, "the aliasing PCs did not share one line");
endtask

// Counters reach zero under penalty 16 and stay there
task automatic test_train_counter_floor_penalty16();
  tb_ext_pair_t pair;
  bit [63:0] pcs[12];
  int predicted;
  int expected;
  int counter;
  ext_monitor_start();
  ext_directed_core();
  for (int i = 0; i < 12; i++) begin
    pcs[i] = 64'h0000_0000_0066_0000 + 64'(i * 42);
    core.add_load(0, pcs[i], PatternConstant, 64'hC000_0000_0000_0000 + 64'(i), 0, 0);
  end
  core.thread_percent = '{100, 0};
  core.lookup_percent = 8;
  start_block(0);
  core.lookups_on = 1;
  wait_cycles(5000);
  ext_quiesce();
  core.lookups_on = 0;
  test_check(model.counters[ViewTrain][0][0][10'h3FF] == 31,
             "setup: the shared counter did not saturate at 31");

  // Every load changes value once: 31, 15, then zero for good
  counter  = 31;
  expected = 0;
  while (counter >= 16) begin
    expected++;
    counter = counter > 16 ? counter - 16 : 0;
  end
  predicted = 0;
  for (int i = 0; i < 12; i++) begin
    ext_load(0, 0, pcs[i], 64'hD000_0000_0000_0000 + 64'(i), pair, 30);
    if (pair.rsp.predicted) predicted++;
    $display("[%0d] floor: load %0d after its change: %s", cycle, i, reason_name(pair.rsp.reason));
  end
  $display("[%0d] floor: %0d of 12 changed loads predicted, %0d expected; model counter %0d",
           cycle, predicted, expected, model.counters[ViewTrain][0][0][10'h3FF]);
  test_check(predicted == expected, $sformatf(
             "%0d changed loads predicted, %0d expected", predicted, expected));
  test_check(model.counters[ViewTrain][0][0][10'h3FF] == 0, "model counter not at the floor");
endtask

// A thread's 32 entries committed at two per cycle
task automatic drain_full_vpq(bit sharing);
  longint drops_before;
  longint drops_after;
  longint trained_before;
  longint trained_after;
  int entries;
  ext_monitor_start();
  ext_directed_core();
  start_block(sharing);
  core.max_inflight = 32;
  core.commit_width = 2;
  for (int t = 0; t < NumThreads; t++) begin
    for (int round = 0; round < 3; round++) begin
      core.loads[t].delete();
      core.load_pos[t] = 0;
      if (round < 2)
        for (int i = 0; i < 32; i++)
        core.add_load(t, 64'h0000_0000_0044_0000 + 64'(t) * 64'h100_0000 + 64'(i * 18),
                      PatternConstant, 64'hE000 + 64'(i), 0, 0);
      else
        core.add_load(t, 64'h0000_0000_0045_1236 + 64'(t) * 64'h100_0000, PatternConstant, 64'hF00D,
                      0, 0);
      counter_read(t, CntDropQueueFull, drops_before);
      counter_read(t, CntTrained, trained_before);

      // Fill the thread's entries and let every load write back
      core.commit_on = 0;
      core.thread_percent = t == 0 ? '{100, 0} : '{0, 100};
      core.lookup_percent = 100;
      core.lookups_on = 1;
      while (core.lookups_sent[t] % 32 != 0 || core.rob[t].size() == 0) @(cycle_end);
      core.lookups_on = 0;
      wait_cycles(20);
      entries = 0;
      foreach (core.rob[t][i])
      if (core.rob[t][i].has_entry && core.rob[t][i].wb_count > 0) entries++;
      test_check(entries == 32, $sformatf(
                 "thread %0d holds %0d written-back entries, 32 expected", t, entries));

      // Commit two per cycle
      core.commit_on = 1;
      wait_cycles(WriteMax);
      counter_read(t, CntDropQueueFull, drops_after);
      counter_read(t, CntTrained, trained_after);
      $display("[%0d] drain %s thread %0d round %0d: DROP_QUEUE_FULL %0d, TRAINED %0d of 32",
               cycle, sharing ? "shared" : "partitioned", t, round, drops_after - drops_before,
               trained_after - trained_before);
      test_check(drops_after == drops_before, "updates dropped while draining a full VPQ");
      test_check(trained_after - trained_before == 32, "not every update of the drain was written");
    end
  end
  core.max_inflight = 96;
endtask

// Shared mode: caps per set, own-line replacement and refusals
task automatic test_train_caps_and_refusals();
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  longint refusals[NumThreads];
  longint refusals_now;
  bit [31:0] occupancy;
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0402);

  // Thread 0 at cap 2 in set 10 replaces its own line
  for (int k = 0; k < 3; k++) ext_load(0, 3, set_pc(10, k), 64'h100 + 64'(k), pair);
  wait_cycles(WriteMax);
  ext_probe(0, 3, set_pc(10, 0), reason);
  test_check(reason == ReasonTagMiss, $sformatf(
             "set 10: first line of thread 0 still hits (%s)", reason_name(reason)));
  ext_probe(0, 3, set_pc(10, 1), reason);
  test_check(is_hit(reason), $sformatf(
             "set 10: second line of thread 0 missing (%s)", reason_name(reason)));
  ext_probe(0, 3, set_pc(10, 2), reason);
  test_check(is_hit(reason), $sformatf(
             "set 10: third line of thread 0 missing (%s)", reason_name(reason)));
  reg_read(KeyRegOcc0, occupancy);
  test_check(occupancy == 2, $sformatf("OCC0 %0d with thread 0 at its cap of 2", occupancy));

  // Thread 1 at cap 4 fills set 30, then thread 0 takes two ways and replaces its own
  for (int k = 0; k < 4; k++) ext_load(1, 3, set_pc(30, k), 64'h300 + 64'(k), pair);
  wait_cycles(WriteMax);
  for (int k = 0; k < 3; k++) ext_load(0, 3, set_pc(30, 10 + k), 64'h400 + 64'(k), pair);
  wait_cycles(WriteMax);
  reg_read(KeyRegOcc0, occupancy);
  test_check(occupancy == 4, $sformatf("OCC0 %0d after set 30, 4 expected", occupancy));
  reg_read(KeyRegOcc1, occupancy);
  test_check(occupancy == 2, $sformatf("OCC1 %0d after set 30, 2 expected", occupancy));
  for (int k = 0; k < 2; k++) begin
    ext_probe(1, 3, set_pc(30, k), reason);
    test_check(reason == ReasonTagMiss, $sformatf(
               "set 30: thread 1 line %0d survived (%s)", k, reason_name(reason)));
  end
  for (int k = 2; k < 4; k++) begin
    ext_probe(1, 3, set_pc(30, k), reason);
    test_check(is_hit(reason), $sformatf(
               "set 30: thread 1 line %0d missing (%s)", k, reason_name(reason)));
  end

  // A cap of 0 refuses where the thread owns nothing and still replaces its own lines
  for (int t = 0; t < NumThreads; t++) counter_read(t, CntRefusals, refusals[t]);
  reg_write(KeyRegCaps, 32'h0000_0002);
  ext_load(1, 3, set_pc(50, 0), 64'h500, pair);
  ext_load(1, 3, set_pc(30, 20), 64'h501, pair);
  wait_cycles(WriteMax);
  counter_read(1, CntRefusals, refusals_now);
  test_check(refusals_now == refusals[1] + 1, $sformatf(
             "thread 1 refusals rose by %0d, 1 expected", refusals_now - refusals[1]));
  ext_probe(1, 3, set_pc(50, 0), reason);
  test_check(reason == ReasonTagMiss, "a refused allocation wrote a line");
  ext_probe(1, 3, set_pc(30, 20), reason);
  test_check(is_hit(reason), "thread 1 at cap 0 did not replace its own line");
  reg_read(KeyRegOcc1, occupancy);
  test_check(occupancy == 2, $sformatf("OCC1 %0d after own-line replacement, 2 expected", occupancy
             ));
  reg_write(KeyRegCaps, 32'h0000_0400);
  ext_load(0, 3, set_pc(90, 0), 64'h600, pair);
  wait_cycles(WriteMax);
  counter_read(0, CntRefusals, refusals_now);
  test_check(refusals_now == refusals[0] + 1, $sformatf(
             "thread 0 refusals rose by %0d, 1 expected", refusals_now - refusals[0]));
  $display("[%0d] caps: refusals t0 %0d t1 %0d", cycle, refusals_now, refusals[1] + 1);
endtask

// A stream of misses into one set, victims by the NRU rule (design review F5)
task automatic stream_one_set(int thread, int set, bit shared_mode, int cap, int count,
                              int first_id, ref tb_set_state_t state);
  tb_ext_pair_t pair;
  hlv_reason_e reason;
  int victim;
  bit resident;
  for (int k = 0; k < count; k++) begin
    victim = expect_allocate(state, thread, shared_mode, cap, first_id + k);
    ext_load(thread, 8, set_pc(set, first_id + k), 64'h7000 + 64'(first_id + k), pair, 20);
    for (int j = first_id; j <= first_id + k; j++) begin
      resident = 0;
      for (int w = 0; w < NumWays; w++)
      if (state.valid[w] && state.owner[w] == thread && state.line[w] == j) resident = 1;
      ext_probe(thread, 8, set_pc(set, j), reason);
      test_check(is_hit(reason) == resident, $sformatf(
                 "set %0d thread %0d after line %0d: line %0d %s, expected %s",
                 set,
                 thread,
                 first_id + k,
                 j,
                 reason_name(
                     reason
                 ),
                 resident ? "a hit" : "a miss"
                 ));
    end
    $display("[%0d] stream: thread %0d set %0d line %0d expected in way %0d", cycle, thread, set,
             first_id + k, victim);
  end
endtask

task automatic test_train_miss_stream_one_set();
  tb_set_state_t state;
  longint allocations;
  longint refusals;
  ext_monitor_start();
  ext_directed_core();
  start_block(0);

  // Partitioned, thread 1 idle
  state = '{default: 0};
  stream_one_set(0, 50, 0, 4, 8, 0, state);
  wait_cycles(WriteMax);
  stream_one_set(1, 50, 0, 4, 5, 20, state);
  wait_cycles(WriteMax);
  stream_one_set(0, 50, 0, 4, 1, 8, state);
  counter_read(0, CntAllocations, allocations);
  counter_read(0, CntRefusals, refusals);
  test_check(allocations == 9 && refusals == 0, $sformatf(
             "thread 0: %0d allocations and %0d refusals, 9 and 0 expected", allocations, refusals
             ));

  // Shared, caps 4 and 2: one thread alone, then both in one set
  ext_quiesce();
  set_mode(1, 0, 1, 1);
  wait_sharing_effective(1);
  reg_write(KeyRegCaps, 32'h0000_0204);
  state = '{default: 0};
  stream_one_set(0, 60, 1, 4, 10, 40, state);
  state = '{default: 0};
  stream_one_set(1, 70, 1, 2, 2, 60, state);
  wait_cycles(WriteMax);
  stream_one_set(0, 70, 1, 4, 6, 70, state);
  wait_cycles(WriteMax);
  stream_one_set(1, 70, 1, 2, 3, 80, state);
endtask

// Shared mode: thread 1 holds its 32 entries and thread 0 still gets 32
task automatic test_vpq_shared_pool_limit();
  int with_entry[NumThreads];
  int without_entry[NumThreads];
  bit used[VpqEntries];
  ext_monitor_start();
  ext_directed_core();
  core.make_program(0, 64'h0000_0000_8000_1000, 8, 100, 0, 0);
  core.make_program(1, 64'h0000_0004_2000_3000, 8, 100, 0, 0);
  start_block(1);
  ext_pairs.delete();
  core.wb_on = 0;
  core.commit_on = 0;
  core.lookup_percent = 100;
  for (int t = NumThreads - 1; t >= 0; t--) begin
    core.thread_percent = t == 0 ? '{100, 0} : '{0, 100};
    core.lookups_on = 1;
    while (core.lookups_sent[t] < 40) @(cycle_end);
    core.lookups_on = 0;
    wait_cycles(6);
  end
  for (int t = 0; t < NumThreads; t++) begin
    with_entry[t] = 0;
    without_entry[t] = 0;
  end
  for (int i = 0; i < VpqEntries; i++) used[i] = 0;
  foreach (ext_pairs[i]) begin
    int t;
    t = ext_pairs[i].req.thread;
    if (!ext_pairs[i].rsp.valid) continue;
    if (ext_pairs[i].rsp.vpq_valid) begin
      with_entry[t]++;
      test_check(!used[ext_pairs[i].rsp.vpq_idx], $sformatf(
                 "VPQ index %0d given twice", ext_pairs[i].rsp.vpq_idx));
      used[ext_pairs[i].rsp.vpq_idx] = 1;
    end else begin
      without_entry[t]++;
      test_check(ext_pairs[i].rsp.reason == ReasonNoVpq, $sformatf(
                 "lookup without entry got %s", reason_name(ext_pairs[i].rsp.reason)));
    end
  end
  $display("[%0d] pool: entries t1 %0d (refused %0d), then t0 %0d (refused %0d)", cycle,
           with_entry[1], without_entry[1], with_entry[0], without_entry[0]);
  for (int t = 0; t < NumThreads; t++)
    test_check(with_entry[t] == 32, $sformatf(
               "thread %0d got %0d entries, 32 expected", t, with_entry[t]));
  core.wb_on = 1;
  core.commit_on = 1;
  wait_cycles(300);
endtask

// Three lookups, three writebacks and two commits, one per thread, every cycle
task automatic test_throughput_full_rate();
  longint start_value[NumThreads][NumCounters];
  longint end_value[NumThreads][NumCounters];
  longint start_cycle;
  longint cycles;
  longint trained;
  longint committed;
  longint issued;
  bit driving;
  standard_programs(24);
  core.gap_percent = 0;
  core.flush_percent = 0;
  core.branch_percent = 0;
  core.lookup_percent = 100;
  core.wb_percent = 100;
  core.wb_again_percent = 5;
  core.max_inflight = 200;
  core.commit_on = 0;
  start_block(0);

  // Commit the head load of each thread in every cycle that it is ready
  driving = 1;
  fork
    while (driving) begin
      for (int t = 0; t < NumThreads; t++) begin
        core.retire_silent(t);
        if (core.rob[t].size() > 0 && core.rob[t][0].is_load && core.rob[t][0].has_entry &&
            core.rob[t][0].wb_cycle >= 0 && core.rob[t][0].wb_cycle < cycle) begin
          core.forced_commit_valid[t] = 1;
          core.forced_commit[t] = '{
              valid: 1,
              thread: t[0],
              vpq_idx: core.rob[t][0].vpq_idx,
              rob_id: core.rob[t][0].rob_id
          };
          void'(core.rob[t].pop_front());
        end
      end
      @(cycle_end);
    end
  join_none
  wait_cycles(500);
  for (int t = 0; t < NumThreads; t++)
    for (int i = 0; i < NumCounters; i++) counter_read(t, i, start_value[t][i]);
  start_cycle = cycle;
  wait_cycles(3000);
  for (int t = 0; t < NumThreads; t++)
    for (int i = 0; i < NumCounters; i++) counter_read(t, i, end_value[t][i]);
  cycles  = cycle - start_cycle;
  driving = 0;
  wait_cycles(2);
  core.commit_on = 1;
  trained = 0;
  committed = 0;
  issued = 0;
  for (int t = 0; t < NumThreads; t++) begin
    $display(
        "[%0d] throughput thread %0d: lookups %0d, predictions %0d, committed %0d, trained %0d, queue-full %0d, stale %0d, suppressed %0d, refused %0d",
        cycle, t, end_value[t][CntLookups] - start_value[t][CntLookups],
        end_value[t][CntPredictions] - start_value[t][CntPredictions],
        end_value[t][CntCommitted] - start_value[t][CntCommitted],
        end_value[t][CntTrained] - start_value[t][CntTrained],
        end_value[t][CntDropQueueFull] - start_value[t][CntDropQueueFull],
        end_value[t][CntDropStale] - start_value[t][CntDropStale],
        end_value[t][CntDropSuppressed] - start_value[t][CntDropSuppressed],
        end_value[t][CntRefusals] - start_value[t][CntRefusals]);
    $display(
        "[%0d] throughput thread %0d: lookup drops by reason: no VPQ %0d, bank conflict %0d, tag miss %0d, low confidence %0d",
        cycle, t, end_value[t][CntRsnBase+4] - start_value[t][CntRsnBase+4],
        end_value[t][CntRsnBase+5] - start_value[t][CntRsnBase+5],
        end_value[t][CntRsnBase+6] - start_value[t][CntRsnBase+6],
        end_value[t][CntRsnBase+7] - start_value[t][CntRsnBase+7]);
    trained += end_value[t][CntTrained] - start_value[t][CntTrained];
    committed += end_value[t][CntCommitted] - start_value[t][CntCommitted];
    issued += end_value[t][CntTrained] - start_value[t][CntTrained] +
              end_value[t][CntDropStale] - start_value[t][CntDropStale] +
              end_value[t][CntRefusals] - start_value[t][CntRefusals];
  end
  $display(
      "[%0d] throughput: %0d cycles, lookups %0.3f per cycle, commits %0.3f per cycle, training writes %0.3f per cycle",
      cycle, cycles,
      real'(end_value[0][CntLookups] - start_value[0][CntLookups] + end_value[1][CntLookups] - start_value[1][CntLookups]) / real'(cycles),
      real'(committed) / real'(cycles), real'(trained) / real'(cycles));
  test_check(real'(committed) / real'(cycles) >= 1.9,
             "the stimulus did not reach two commits per cycle");
  test_check(real'(issued) >= 0.99 * real'(committed), $sformatf(
             "only %0d of %0d committed updates were issued to the table", issued, committed));
endtask

task automatic run_train_test(string name, output bit found);
  found = 1;
  case (name)
    "train_reallocated_by_other_thread": test_train_reallocated_by_other_thread();
    "train_partial_tag_alias": test_train_partial_tag_alias();
    "train_counter_floor_penalty16": test_train_counter_floor_penalty16();
    "train_drain_full_vpq_partitioned": drain_full_vpq(0);
    "train_drain_full_vpq_shared": drain_full_vpq(1);
    "train_caps_and_refusals": test_train_caps_and_refusals();
    "train_miss_stream_one_set": test_train_miss_stream_one_set();
    "vpq_shared_pool_limit": test_vpq_shared_pool_limit();
    "throughput_full_rate": test_throughput_full_rate();
    default: found = 0;
  endcase
endtask
