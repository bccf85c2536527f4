// Replacement order tests

localparam bit [DomainBits-1:0] NruDomain0 = 12;
localparam bit [DomainBits-1:0] NruDomain1 = 13;

// Line of a set, named by its thread and tag number
typedef struct {
  int thread;
  int tag;
} nru_line_t;

// Load of a round, committed in cycle c + delay
typedef struct {
  int thread;
  int tag;
  int delay;
  bit hit;
} nru_commit_t;

function automatic bit [DomainBits-1:0] nru_domain(int thread);
  return thread ? NruDomain1 : NruDomain0;
endfunction

function automatic bit [63:0] nru_value(int set, int tag);
  return 64'h00C0_0000 + 64'(set << 8) + 64'(tag);
endfunction

// Train one line alone and require the outcome of its lookup
task automatic nru_train(int thread, int set, int tag, bit hit, string what);
  hlv_reason_e reason;
  train_load(thread, nru_domain(thread), set_pc(set, tag), nru_value(set, tag), reason);
  test_check(is_hit(reason) == hit, $sformatf(
             "%s: thread %0d tag %0d in set %0d looked up as %s, expected %s", what, thread, tag,
             set, reason_name(reason), hit_text(hit)));
endtask

// Fill ways 0 to 3 in order, with tag number w in way w
task automatic nru_fill(int set, int owner[NumWays]);
  for (int w = 0; w < NumWays; w++)
    nru_train(owner[w], set, w, 0, $sformatf("fill of set %0d", set));
endtask

// Look up every load of a round, then commit each in its planned cycle
task automatic nru_round(int set, nru_commit_t commits[$], string what);
  tb_ext_pair_t pair;
  longint base;
  longint issued[NumThreads];
  longint seen[NumThreads][$];
  int next[NumThreads];
  int last;

  // Hold the loads in commit order
  last = 0;
  foreach (commits[k]) begin
    hold_load(commits[k].thread, nru_domain(commits[k].thread), set_pc(set, commits[k].tag),
              nru_value(set, commits[k].tag), pair);
    test_check(is_hit(pair.rsp.reason) == commits[k].hit, $sformatf(
               "%s: lookup of thread %0d tag %0d got %s, expected %s", what, commits[k].thread,
               commits[k].tag, reason_name(pair.rsp.reason), hit_text(commits[k].hit)));
    if (commits[k].delay > last) last = commits[k].delay;
  end

  // Commit each load in cycle c + delay and note the model's issue cycles
  base = cycle;
  for (int d = 0; d <= last + 2; d++) begin
    foreach (commits[k]) if (commits[k].delay == d) stage_commit(commits[k].thread, commits[k].thread);
    for (int t = 0; t < NumThreads; t++) issued[t] = model.stat_issued[t];
    @(cycle_end);
    for (int t = 0; t < NumThreads; t++)
      if (model.stat_issued[t] != issued[t]) seen[t].push_back(cycle - 1);
  end
  wait_cycles(8);

  // Check that every update issued in the cycle after its commit
  for (int t = 0; t < NumThreads; t++) next[t] = 0;
  foreach (commits[k]) begin
    int t;
    t = commits[k].thread;
    test_check(next[t] < seen[t].size() && seen[t][next[t]] == base + commits[k].delay + 1, $sformatf(
               "%s: schedule: thread %0d tag %0d committed in cycle %0d did not issue in cycle %0d",
               what, t, commits[k].tag, base + commits[k].delay, base + commits[k].delay + 1));
    next[t]++;
  end
  $display("[%0d] %s: %s in set %0d, commits from cycle %0d", cycle, test_name, what, set, base);
endtask

// Probe every line that must stay or must be gone
task automatic nru_expect_lines(int set, nru_line_t ways[NumWays], nru_line_t gone[$], string what);
  foreach (ways[w])
    expect_line(ways[w].thread, nru_domain(ways[w].thread), set_pc(set, ways[w].tag), 1,
                $sformatf("%s: line of way %0d", what, w));
  foreach (gone[k])
    expect_line(gone[k].thread, nru_domain(gone[k].thread), set_pc(set, gone[k].tag), 0,
                $sformatf("%s: replaced line of thread %0d tag %0d", what, gone[k].thread, gone[k].tag));
endtask

// Compare the model's NRU bits with the ones worked out by hand
function automatic void nru_expect_model(int set, bit expected[NumWays], string what);
  bit same;
  same = 1;
  foreach (expected[w]) if (model.nru[set][w] != expected[w]) same = 0;
  test_check(same, $sformatf(
             "%s: model NRU bits of set %0d (ways 0 to 3) are %0d%0d%0d%0d, worked out %0d%0d%0d%0d",
             what, set, model.nru[set][0], model.nru[set][1], model.nru[set][2], model.nru[set][3],
             expected[0], expected[1], expected[2], expected[3]));
endfunction

// Shared mode: victims one and two cycles after a touch by the other thread
task automatic test_nru_touch_then_allocations();
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;

  // Set 17: thread 0 touches way 0, thread 1 chooses one cycle later
  nru_fill(17, '{0, 1, 0, 1});
  nru_expect_model(17, '{0, 0, 0, 1}, "set 17 filled");
  // Commits c and c + 1, touch c + 2, victim choice c + 3
  nru_round(17, '{'{0, 0, 0, 1}, '{1, 4, 1, 0}}, "allocation one cycle after the touch");
  // Victim way 1, the lowest clear bit after the touch
  nru_expect_lines(17, '{'{0, 0}, '{1, 4}, '{0, 2}, '{1, 3}}, '{'{1, 1}}, "set 17");
  nru_expect_model(17, '{1, 1, 0, 1}, "set 17");
  expect_occupancy(2, 2, "set 17");

  // Set 18: thread 1 chooses two cycles later
  nru_fill(18, '{0, 1, 0, 1});
  // Commits c and c + 2, touch c + 2, victim choice c + 4
  nru_round(18, '{'{0, 0, 0, 1}, '{1, 4, 2, 0}}, "allocation two cycles after the touch");
  // Victim way 1
  nru_expect_lines(18, '{'{0, 0}, '{1, 4}, '{0, 2}, '{1, 3}}, '{'{1, 1}}, "set 18");
  nru_expect_model(18, '{1, 1, 0, 1}, "set 18");
  expect_occupancy(4, 4, "set 18");

  // Set 19: thread 1 chooses in both cycles, the second choice after its own first touch
  nru_fill(19, '{0, 1, 0, 1});
  // Commits c, c + 1 and c + 2, touch c + 2, victim choices c + 3 and c + 4
  nru_round(19, '{'{0, 0, 0, 1}, '{1, 4, 1, 0}, '{1, 5, 2, 0}}, "allocations one and two cycles after the touch");
  // Victims way 1, then way 2
  nru_expect_lines(19, '{'{0, 0}, '{1, 4}, '{1, 5}, '{1, 3}}, '{'{1, 1}, '{0, 2}}, "set 19");
  nru_expect_model(19, '{0, 0, 1, 0}, "set 19");
  expect_occupancy(5, 7, "set 19");

  // Set 20: thread 1 touches way 1, thread 0 chooses one cycle later
  nru_fill(20, '{0, 1, 0, 1});
  nru_train(0, 20, 0, 1, "touch of way 0 in set 20");
  nru_expect_model(20, '{1, 0, 0, 1}, "set 20 before the round");
  // Commits c and c + 1, touch c + 2, victim choice c + 3
  nru_round(20, '{'{1, 1, 0, 1}, '{0, 4, 1, 0}}, "thread 0's allocation after thread 1's touch");
  // Victim way 2, thread 0's own line
  nru_expect_lines(20, '{'{0, 0}, '{1, 1}, '{0, 4}, '{1, 3}}, '{'{0, 2}}, "set 20");
  nru_expect_model(20, '{0, 0, 1, 0}, "set 20");
  expect_occupancy(7, 9, "set 20");
endtask

// Shared mode: a touch and the other thread's victim choice in one cycle and one set
task automatic test_nru_touch_beside_allocation();
  longint start[NumThreads][3];
  int counters[3] = '{CntTrained, CntAllocations, CntDropStale};
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;

  // Set 33: thread 0 touches way 0 while thread 1 chooses it
  nru_fill(33, '{0, 1, 0, 1});
  nru_expect_model(33, '{0, 0, 0, 1}, "set 33 filled");
  for (int t = 0; t < NumThreads; t++) foreach (counters[i]) counter_delta_start(t, counters[i], start[t][i]);
  // Commits c, touch and victim choice c + 2, both writes c + 4
  nru_round(33, '{'{0, 0, 0, 1}, '{1, 4, 0, 0}}, "thread 0's touch beside thread 1's allocation");
  // Victim way 0, whose bit was still clear, and the touching update still written
  nru_expect_lines(33, '{'{1, 4}, '{1, 1}, '{0, 2}, '{1, 3}}, '{'{0, 0}}, "set 33");
  nru_expect_model(33, '{1, 0, 0, 1}, "set 33");
  expect_counter_delta(0, CntTrained, start[0][0], 1, "set 33: update of the line taken in its cycle");
  expect_counter_delta(0, CntDropStale, start[0][2], 0, "set 33: update of the line taken in its cycle");
  expect_counter_delta(1, CntAllocations, start[1][1], 1, "set 33: allocation over the touched line");
  expect_counter_delta(1, CntTrained, start[1][0], 1, "set 33: allocation over the touched line");
  expect_occupancy(1, 3, "set 33");

  // Set 34: thread 1 touches way 1 while thread 0 chooses it
  nru_fill(34, '{0, 1, 0, 1});
  nru_train(0, 34, 0, 1, "touch of way 0 in set 34");
  nru_expect_model(34, '{1, 0, 0, 1}, "set 34 before the round");
  for (int t = 0; t < NumThreads; t++) foreach (counters[i]) counter_delta_start(t, counters[i], start[t][i]);
  // Commits c, touch and victim choice c + 2, both writes c + 4
  nru_round(34, '{'{1, 1, 0, 1}, '{0, 4, 0, 0}}, "thread 1's touch beside thread 0's allocation");
  // Victim way 1, whose bit was still clear
  nru_expect_lines(34, '{'{0, 0}, '{0, 4}, '{0, 2}, '{1, 3}}, '{'{1, 1}}, "set 34");
  nru_expect_model(34, '{1, 1, 0, 1}, "set 34");
  expect_counter_delta(1, CntTrained, start[1][0], 1, "set 34: update of the line taken in its cycle");
  expect_counter_delta(1, CntDropStale, start[1][2], 0, "set 34: update of the line taken in its cycle");
  expect_counter_delta(0, CntAllocations, start[0][1], 1, "set 34: allocation over the touched line");
  expect_counter_delta(0, CntTrained, start[0][0], 1, "set 34: allocation over the touched line");
  expect_occupancy(4, 4, "set 34");
endtask

// Shared mode: a touch that sets the last clear bit, then a victim choice in the next cycle
task automatic test_nru_last_bit_then_allocation();
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;

  // Set 49: thread 0 sets the last clear bit, thread 1 chooses next
  nru_fill(49, '{0, 1, 0, 1});
  nru_train(1, 49, 1, 1, "touch of way 1 in set 49");
  nru_train(0, 49, 2, 1, "touch of way 2 in set 49");
  nru_expect_model(49, '{0, 1, 1, 1}, "set 49 before the round");
  // Commits c and c + 1, touch and clear c + 2, victim choice c + 3
  nru_round(49, '{'{0, 0, 0, 1}, '{1, 4, 1, 0}}, "thread 1's allocation after the clear");
  // Victim way 1, the lowest way that the clear left clear
  nru_expect_lines(49, '{'{0, 0}, '{1, 4}, '{0, 2}, '{1, 3}}, '{'{1, 1}}, "set 49");
  nru_expect_model(49, '{1, 1, 0, 0}, "set 49");
  expect_occupancy(2, 2, "set 49");

  // Set 50: thread 0 sets the last clear bit and chooses next itself
  nru_fill(50, '{0, 1, 0, 1});
  nru_train(1, 50, 1, 1, "touch of way 1 in set 50");
  nru_train(0, 50, 2, 1, "touch of way 2 in set 50");
  nru_expect_model(50, '{0, 1, 1, 1}, "set 50 before the round");
  // Commits c and c + 1, touch and clear c + 2, victim choice c + 3
  nru_round(50, '{'{0, 0, 0, 1}, '{0, 4, 1, 0}}, "thread 0's allocation after its own clear");
  // Victim way 1
  nru_expect_lines(50, '{'{0, 0}, '{0, 4}, '{0, 2}, '{1, 3}}, '{'{1, 1}}, "set 50");
  nru_expect_model(50, '{1, 1, 0, 0}, "set 50");
  expect_occupancy(5, 3, "set 50");

  // Set 51: thread 1 sets the last clear bit, thread 0 chooses next
  nru_fill(51, '{0, 1, 0, 1});
  nru_train(0, 51, 0, 1, "touch of way 0 in set 51");
  nru_train(0, 51, 2, 1, "touch of way 2 in set 51");
  nru_expect_model(51, '{1, 0, 1, 1}, "set 51 before the round");
  // Commits c and c + 1, touch and clear c + 2, victim choice c + 3
  nru_round(51, '{'{1, 1, 0, 1}, '{0, 4, 1, 0}}, "thread 0's allocation after thread 1's clear");
  // Victim way 0
  nru_expect_lines(51, '{'{0, 4}, '{1, 1}, '{0, 2}, '{1, 3}}, '{'{0, 0}}, "set 51");
  nru_expect_model(51, '{1, 1, 0, 0}, "set 51");
  expect_occupancy(7, 5, "set 51");
endtask

// Shared mode: both threads allocate in one set one cycle after both touched it. The favourite
// is held to a cap of 2, so that its first choice and the other thread's differ from the choices
// made in the other order
task automatic nru_shared_pair(int set, int favourite);
  int other;
  other = 1 - favourite;

  // Favourite in ways 1 and 3, the other thread in ways 0 and 2, NRU bit of way 0 only
  reg_write(KeyRegCaps, favourite ? 32'h0000_0204 : 32'h0000_0402);
  nru_fill(set, '{other, favourite, other, favourite});
  nru_train(favourite, set, 1, 1, $sformatf("touch of way 1 in set %0d", set));
  nru_train(other, set, 2, 1, $sformatf("touch of way 2 in set %0d", set));
  nru_train(other, set, 0, 1, $sformatf("touch of way 0 in set %0d", set));
  nru_expect_model(set, '{1, 0, 0, 0}, $sformatf("set %0d before the round", set));
  test_check(model.favourite == favourite[0], $sformatf(
             "set %0d: the model's favourite is thread %0d, worked out %0d", set, model.favourite,
             favourite));

  // Commits c and c + 1, touches c + 2, victim choices c + 3
  nru_round(set, '{'{favourite, 1, 0, 1}, '{other, 2, 0, 1}, '{0, 4, 1, 0}, '{1, 5, 1, 0}},
            $sformatf("pair with thread %0d as the favourite", favourite));

  // Favourite at its cap takes way 3, the other thread falls back to way 0
  nru_expect_lines(set, '{'{other, 4 + other}, '{favourite, 1}, '{other, 2}, '{favourite, 4 + favourite}},
                   '{'{other, 0}, '{favourite, 3}}, $sformatf("set %0d", set));
  if (favourite) nru_expect_model(set, '{0, 0, 0, 1}, $sformatf("set %0d", set));
  else nru_expect_model(set, '{1, 0, 0, 1}, $sformatf("set %0d", set));
  test_check(model.favourite == other[0], $sformatf(
             "set %0d: the model's favourite after the pair is thread %0d", set, model.favourite));
endtask

// Partitioned mode: the same pair, each thread choosing in its own half
task automatic nru_partitioned_pair(int set, int favourite);

  // Thread 0 in ways 0 and 1, thread 1 in ways 2 and 3, NRU bits of ways 1 and 3
  nru_fill(set, '{0, 0, 1, 1});
  nru_expect_model(set, '{0, 1, 0, 1}, $sformatf("set %0d filled", set));
  test_check(model.favourite == favourite[0], $sformatf(
             "set %0d: the model's favourite is thread %0d, worked out %0d", set, model.favourite,
             favourite));

  // Commits c and c + 1, touches and clears within each half c + 2, victim choices c + 3
  nru_round(set, '{'{0, 0, 0, 1}, '{1, 2, 0, 1}, '{0, 4, 1, 0}, '{1, 5, 1, 0}},
            $sformatf("partitioned pair with thread %0d as the favourite", favourite));

  // Victims way 1 and way 3, the clear bits of each half
  nru_expect_lines(set, '{'{0, 0}, '{0, 4}, '{1, 2}, '{1, 5}}, '{'{0, 1}, '{1, 3}}, $sformatf(
                   "set %0d", set));
  nru_expect_model(set, '{0, 1, 0, 1}, $sformatf("set %0d", set));
endtask

task automatic test_nru_pair_after_touches_shared();
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  core.commit_on = 0;

  // Thread 0 is the favourite after reset, then thread 1, then thread 0 again
  nru_shared_pair(65, 0);
  expect_occupancy(2, 2, "set 65");
  nru_shared_pair(66, 1);
  expect_occupancy(4, 4, "set 66");
  nru_shared_pair(67, 0);
  expect_occupancy(6, 6, "set 67");
endtask

task automatic test_nru_pair_after_touches_partitioned();
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  core.commit_on = 0;

  // Pass the favourite three times in partitioned mode
  nru_partitioned_pair(81, 0);
  expect_occupancy(2, 2, "set 81");
  nru_partitioned_pair(82, 1);
  expect_occupancy(4, 4, "set 82");
  nru_partitioned_pair(83, 0);
  expect_occupancy(6, 6, "set 83");

  // Show in shared mode that thread 1 is the favourite now
  set_mode(1, 0, 1, 1);
  wait_sharing_effective(1);
  nru_shared_pair(84, 1);
  expect_occupancy(8, 8, "set 84");
endtask

task automatic run_nru_test(string name, output bit found);
  found = 1;
  case (name)
    "nru_touch_then_allocations": test_nru_touch_then_allocations();
    "nru_touch_beside_allocation": test_nru_touch_beside_allocation();
    "nru_last_bit_then_allocation": test_nru_last_bit_then_allocation();
    "nru_pair_after_touches_shared": test_nru_pair_after_touches_shared();
    "nru_pair_after_touches_partitioned": test_nru_pair_after_touches_partitioned();
    default: found = 0;
  endcase
endtask
