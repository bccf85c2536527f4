// Training unit tests

localparam logic [63:0] ValueA = 64'h0123_4567_89ab_cdef;
localparam logic [63:0] ValueB = 64'hfedc_ba98_7654_3210;
localparam logic [63:0] ValueC = 64'h0000_0000_0000_0001;
localparam logic [63:0] ValueD = 64'h8000_0000_0000_0000;
localparam logic [63:0] ValueE = 64'h0000_0000_dead_beef;

function automatic hlv_mode_t default_mode();
  return make_mode(1'b0, ProfileFiveBit, SharingPartitioned, 2, 2);
endfunction

function automatic hlv_mode_t shared_mode(int unsigned cap0, int unsigned cap1);
  return make_mode(1'b0, ProfileFiveBit, SharingShared, cap0, cap1);
endfunction

// Fail the test when its scenario did not happen
function automatic void expect_scenario(bit condition, string what);
  if (!condition) error($sformatf("scenario not reached: %s", what));
endfunction

// Push one update of a thread and wait a number of cycles
task automatic train_once(bit thread, int unsigned domain, int unsigned set, int unsigned tag,
                          logic [63:0] value, int unsigned gap = 0);
  cycle_push(1'b1, thread, lookup_entry(thread, domain, set, tag, value));
  if (gap > 0) idle(gap);
endtask

task automatic train_settled(bit thread, int unsigned domain, int unsigned set, int unsigned tag,
                             logic [63:0] value);
  train_once(thread, domain, set, tag, value, 6);
endtask

// One load committing every cycle
task automatic test_hot_load();
  logic [63:0] pattern[7];
  pattern = '{ValueA, ValueA, ValueB, ValueA, ValueA, ValueA, ValueC};
  start_test("hot_load", default_mode());
  check_latency_one = 1'b1;
  for (int i = 0; i < 100; i++) begin
    hlv_train_entry_t entry;
    entry = (i % 2 == 0) ? miss_entry(4, 37, 10'h2a5, pattern[i%7]) :
        lookup_entry(1'b0, 4, 37, 10'h2a5, pattern[i%7]);
    cycle_push(1'b1, 1'b0, entry);
  end
  drain();
  if (dut_events[0].written != 100 || dut_events[0].queue_full != 0)
    error($sformatf(
          "hot load wrote %0d of 100 updates, dropped %0d",
          dut_events[0].written,
          dut_events[0].queue_full
          ));
  if (table_write_cycles != 100)
    error($sformatf("hot load took %0d write cycles for 100 updates", table_write_cycles));
  finish_test();
endtask

// Back-to-back updates of one line with mixed histories
task automatic test_back_to_back();
  logic [63:0] values[4];
  int unsigned pattern[16];
  values  = '{ValueA, ValueB, ValueC, ValueD};
  pattern = '{1, 2, 1, 1, 3, 2, 0, 1, 1, 2, 3, 3, 0, 1, 2, 1};
  start_test("back_to_back", default_mode());
  for (int i = 0; i < 4; i++) train_settled(1'b1, 3, 77, 10'h155, values[i]);
  train_settled(1'b1, 3, 77, 10'h155, values[2]);
  train_settled(1'b1, 3, 77, 10'h155, values[0]);
  train_settled(1'b1, 3, 77, 10'h155, values[2]);
  for (int i = 0; i < 64; i++) train_once(1'b1, 3, 77, 10'h155, values[pattern[i%16]]);
  idle(8);
  mode <= make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2);
  idle(2);
  for (int i = 0; i < 48; i++) train_once(1'b1, 3, 77, 10'h155, values[pattern[(i*5)%16]]);
  finish_test();
endtask

// Both threads training one set a few cycles apart
task automatic test_two_threads(hlv_sharing_e sharing);
  int unsigned tags[2][3];
  tags = '{'{10'h011, 10'h022, 10'h033}, '{10'h044, 10'h055, 10'h066}};
  start_test(sharing == SharingShared ? "two_threads_shared" : "two_threads_partitioned", make_mode(
             1'b0, ProfileFiveBit, sharing, 3, 3));
  for (int gap = 1; gap <= 5; gap++) begin
    int unsigned set;
    set = 40 + 8 * gap;
    for (int round = 0; round < 12; round++) begin
      logic [63:0] value0;
      logic [63:0] value1;
      value0 = (round % 3 == 2) ? ValueB : ValueA;
      value1 = (round % 4 == 3) ? ValueD : ValueC;
      train_once(1'b0, 1, set, tags[0][round%3], value0, gap - 1);
      train_once(1'b1, 2, set, tags[1][(round+1)%3], value1, 6 - gap);
    end
    // Same cycle, then the reverse order
    for (int round = 0; round < 6; round++) begin
      cycle_push(1'b1, 1'b1, lookup_entry(1'b1, 2, set, tags[1][round%3], ValueE), 1'b1, 1'b0,
                 lookup_entry(1'b0, 1, set, tags[0][(round+2)%3], ValueE));
      idle(round % 3);
    end
  end
  finish_test();
endtask

// A queued update whose line the other thread has reallocated
task automatic test_stale();
  int unsigned way;
  bit [GenBits-1:0] gen;
  hlv_train_entry_t stale_entry;
  int unsigned tag;
  start_test("stale", shared_mode(4, 4));
  train_settled(1'b0, 1, 9, 10'h0aa, ValueA);
  void'(model.lookup(1'b0, SharingShared, 1, 9, 10'h0aa, way, gen));
  stale_entry = lookup_entry(1'b0, 1, 9, 10'h0aa, ValueA);
  expect_scenario(stale_entry.hit, "thread 0 line allocated");
  tag = 10'h100;
  while (model.meta[9][way].owner == 1'b0 && tag < 10'h110) begin
    train_settled(1'b1, 2, 9, tag, ValueB);
    tag++;
  end
  expect_scenario(model.meta[9][way].owner == 1'b1, "thread 1 reallocated the way");
  cycle_push(1'b1, 1'b0, stale_entry);
  idle(8);
  expect_scenario(model.events[0].stale == 1, "stale drop");

  // Reallocation in flight ahead of the stale update
  for (int gap = 0; gap < 4; gap++) begin
    train_settled(1'b0, 1, 17, 10'h0bb + gap, ValueC);
    stale_entry = lookup_entry(1'b0, 1, 17, 10'h0bb + gap, ValueC);
    for (int i = 0; i < 3; i++) train_once(1'b1, 2, 17, 10'h120 + 4 * gap + i, ValueD);
    idle(gap);
    cycle_push(1'b1, 1'b0, stale_entry);
    idle(6);
  end
  expect_scenario(model.events[0].stale >= 2, "stale drop behind a reallocation in flight");

  // Same thread, tag and way, later generation: at cap 1 the own line is the victim
  mode <= shared_mode(1, 4);
  idle(2);
  train_settled(1'b0, 1, 25, 10'h0cc, ValueA);
  void'(model.lookup(1'b0, SharingShared, 1, 25, 10'h0cc, way, gen));
  stale_entry = lookup_entry(1'b0, 1, 25, 10'h0cc, ValueB);
  train_settled(1'b0, 1, 25, 10'h0d0, ValueC);
  train_settled(1'b0, 1, 25, 10'h0cc, ValueA);
  expect_scenario(
      model.meta[25][way].valid && model.meta[25][way].tag == 10'h0cc &&
                    model.meta[25][way].gen != gen,
      "line back in its way with a new generation");
  cycle_push(1'b1, 1'b0, stale_entry);
  idle(8);
  expect_scenario(model.events[0].stale >= 3, "stale drop by generation alone");
  finish_test();
endtask

// Two loads of one thread with equal set and tag train one line
task automatic test_aliasing();
  start_test("aliasing", default_mode());
  for (int i = 0; i < 24; i++) begin
    train_once(1'b0, 5, 200, 10'h3c3, (i % 2 == 0) ? ValueA : ValueB, i % 3);
  end
  train_settled(1'b0, 6, 200, 10'h3c3, ValueA);
  train_settled(1'b1, 5, 200, 10'h3c3, ValueA);
  expect_scenario(model.events[0].allocation == 2, "aliased loads share one line");
  finish_test();
endtask

// Counters hitting the floor under penalty 16 and 3
task automatic test_penalty_floor();
  start_test("penalty_floor", default_mode());
  for (int i = 0; i < 20; i++) train_once(1'b0, 1, 90, 10'h001, ValueA);
  train_settled(1'b0, 1, 90, 10'h001, ValueB);
  expect_scenario(model.counter[0][0][10'h3ff] == 0, "5-bit counter at the floor");
  for (int i = 0; i < 40; i++) train_once(1'b0, 1, 93, 10'h004, ValueD);
  train_settled(1'b0, 1, 93, 10'h004, ValueE);
  expect_scenario(model.counter[0][0][10'h3ff] == 13, "penalty 16 from 29");
  for (int i = 0; i < 13; i++) train_once(1'b0, 1, 91, 10'h002, ValueC);
  train_once(1'b0, 1, 91, 10'h002, ValueD);
  train_once(1'b0, 1, 91, 10'h002, ValueE);
  idle(8);
  mode <= make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2);
  idle(2);
  for (int i = 0; i < 12; i++) train_once(1'b0, 1, 92, 10'h003, ValueA);
  train_settled(1'b0, 1, 92, 10'h003, ValueB);
  expect_scenario(model.counter[0][0][10'h3ff] == 0, "4-bit counter at the floor");
  finish_test();
endtask

// Switch from the 5-bit to the 4-bit profile with counters above 15
task automatic test_profile_switch();
  start_test("profile_switch", default_mode());
  for (int i = 0; i < 45; i++) train_once(1'b1, 2, 12, 10'h070, ValueA);
  idle(8);
  expect_scenario(model.counter[1][0][10'h3ff] == 31, "counter saturated at 31");
  mode <= make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2);
  idle(2);
  train_settled(1'b1, 2, 12, 10'h070, ValueA);
  expect_scenario(model.counter[1][0][10'h3ff] == 15, "match from 31 in the 4-bit profile");
  mode <= default_mode();
  idle(2);
  for (int i = 0; i < 20; i++) train_once(1'b1, 2, 12, 10'h070, ValueA);
  idle(8);
  mode <= make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2);
  idle(2);
  train_settled(1'b1, 2, 12, 10'h070, ValueB);
  expect_scenario(model.counter[1][0][10'h3ff] == 12, "penalty 3 from a clamped 31");
  finish_test();
endtask

// Last-value mode trains and replaces slot 0 only
task automatic test_last_value();
  start_test("last_value", default_mode());
  train_settled(1'b0, 3, 150, 10'h1f0, ValueA);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueB);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueC);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueD);
  mode <= make_mode(1'b1, ProfileFiveBit, SharingPartitioned, 2, 2);
  idle(2);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueD);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueC);
  for (int i = 0; i < 6; i++) train_once(1'b0, 3, 150, 10'h1f0, (i % 3 == 2) ? ValueA : ValueB);
  train_settled(1'b0, 3, 151, 10'h1f1, ValueE);
  expect_scenario(model.meta[150][0].count_m1 == 3 && model.values[150][0][1] == ValueC,
                  "older slots unchanged in last-value mode");
  mode <= default_mode();
  idle(2);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueB);
  finish_test();
endtask

// Thirty-two pushes of one thread at two per cycle
task automatic test_burst(bit hold);
  start_test(hold ? "burst_withheld" : "burst", default_mode());
  if (hold) begin
    withhold <= 3'b001;
    withhold_urgent <= 1'b1;
  end
  for (int i = 0; i < 16; i++) begin
    cycle_push(1'b1, 1'b0, miss_entry(1, 2 * i, 10'h010 + i, ValueA + i), 1'b1, 1'b0, miss_entry(
               1, 2 * i + 1, 10'h020 + i, ValueB + i));
  end
  if (hold) begin
    idle(4);
    withhold <= '0;
    withhold_urgent <= 1'b0;
  end
  drain();
  if (hold) expect_scenario(model.events[0].queue_full == 16, "16 drops behind a full queue");
  else expect_scenario(model.events[0].queue_full == 0, "no drop");
  if (!hold && dut_events[0].written != 32)
    error($sformatf("burst wrote %0d of 32 updates", dut_events[0].written));
  finish_test();
endtask

// Occupancy caps and refusals in shared mode
task automatic test_caps();
  start_test("caps_refusal", shared_mode(1, 0));
  for (int i = 0; i < 3; i++) train_settled(1'b1, 2, 20, 10'h300 + i, ValueA);
  expect_scenario(model.events[1].refusal == 3, "refusals at cap 0");
  for (int i = 0; i < 3; i++) train_settled(1'b0, 1, 20, 10'h200 + i, ValueB);
  mode <= shared_mode(4, 0);
  idle(2);
  for (int i = 3; i < 7; i++) train_settled(1'b0, 1, 20, 10'h200 + i, ValueC);
  mode <= shared_mode(2, 1);
  idle(2);
  train_settled(1'b0, 1, 20, 10'h210, ValueD);
  train_settled(1'b1, 2, 20, 10'h310, ValueD);
  train_settled(1'b1, 2, 20, 10'h311, ValueE);
  mode <= shared_mode(2, 0);
  idle(2);
  train_settled(1'b1, 2, 20, 10'h312, ValueA);
  train_settled(1'b1, 2, 21, 10'h313, ValueA);
  expect_scenario(model.events[1].refusal == 4, "refusal without own lines");
  finish_test();
endtask

// Streams of misses into one set, with hits in between
task automatic test_victims(hlv_sharing_e sharing);
  start_test(sharing == SharingShared ? "victims_shared" : "victims_partitioned", make_mode(
             1'b0, ProfileFiveBit, sharing, 4, 4));
  for (int i = 0; i < 12; i++) begin
    train_once(1'b0, 1, 33, 10'h040 + i, ValueA, i % 3);
    if (i % 3 == 1) train_once(1'b0, 1, 33, 10'h040 + i - 1, ValueA, 1);
    if (sharing == SharingPartitioned) train_once(1'b1, 1, 33, 10'h080 + i, ValueB, i % 2);
  end
  for (int i = 0; i < 10; i++) train_once(1'b0, 1, 34, 10'h050 + i, ValueC);
  finish_test();
endtask

// Fill many sets with lines of both threads and three domains
task automatic populate(int unsigned count);
  for (int i = 0; i < count; i++) begin
    int unsigned set;
    set = $urandom_range(NumSets - 1);
    cycle_push(1'b1, 1'b0, miss_entry(1 + i % 3, set, $urandom_range(1023), random64()), 1'b1, 1'b1,
               miss_entry(1 + (i + 1) % 3, set ^ 1, $urandom_range(1023), random64()));
  end
  drain();
endtask

// Walk clearing one domain while other domains train
task automatic test_walk_domain();
  int unsigned step;
  start_test("walk_domain", shared_mode(4, 4));
  populate(200);
  request_walk(64'h4, 1'b0);
  step = 0;
  while ((walk_active || pend_valid) && step < 4000) begin
    int unsigned set;
    set = $urandom_range(NumSets - 1);
    // Stop domain 2 near the end, because updates queued then train after the walk
    if (step % 2 == 0 && (walk_set < 200 || step % 3 != 1))
      cycle_push(1'b1, step[2], lookup_entry(step[2], 1 + step % 3, set, step % 7, ValueA));
    else idle(1);
    step++;
  end
  wait_walks();
  drain();
  for (int hb = 0; hb < NumHalfBanks; hb++) begin
    for (int way = 0; way < WaysPerHalf; way++) begin
      for (int row = 0; row < MetaRows; row++) begin
        if (meta_array[hb][way][row].valid && meta_array[hb][way][row].domain == 2)
          error($sformatf("line of domain 2 left in half-bank %0d way %0d row %0d", hb, way, row));
      end
    end
  end
  expect_scenario(model.events[0].suppressed + model.events[1].suppressed > 0,
                  "updates suppressed during the walk");
  for (int i = 0; i < 20; i++) train_once(i[0], 2, 3 * i, 10'h0d2, ValueB);
  finish_test();
endtask

// Partition walk after a change to partitioned mode
task automatic test_walk_partition();
  start_test("walk_partition", shared_mode(4, 4));
  populate(200);
  mode <= default_mode();
  busy_percent = 60;
  request_walk('0, 1'b1);
  for (int i = 0; i < 300; i++) begin
    int unsigned set;
    set = $urandom_range(NumSets - 1);
    cycle_push(1'b1, i[0], lookup_entry(i[0], 1 + i % 3, set, i % 5, ValueB));
  end
  wait_walks();
  busy_percent = 0;
  drain();
  for (int set = 0; set < NumSets; set++) begin
    for (int way = 0; way < NumWays; way++) begin
      if (model.meta[set][way].valid && model.meta[set][way].owner != way / 2)
        error($sformatf("reference kept a line outside its half in set %0d way %0d", set, way));
    end
  end
  mode <= shared_mode(4, 4);
  for (int i = 0; i < 40; i++) train_once(1'b1, 1, 60 + i % 4, 10'h001 + i % 6, ValueC);
  finish_test();
endtask

// Suppression of queued updates
task automatic test_suppress_queued();
  int unsigned domains[7];
  domains = '{5, 6, 5, 5, 6, 5, 6};
  start_test("suppress_queued", default_mode());
  train_settled(1'b0, 6, 61, 10'h061, ValueA);
  withhold <= 3'b001;
  withhold_urgent <= 1'b1;
  forbidden_set = 60;
  for (int i = 0; i < 7; i++) begin
    cycle_push(1'b1, 1'b0, miss_entry(domains[i], domains[i] == 5 ? 60 : 61, 10'h061, ValueA + i));
  end
  test_suppress <= 64'h20;
  idle(3);
  withhold <= '0;
  withhold_urgent <= 1'b0;
  drain();
  test_suppress <= '0;
  idle(2);
  forbidden_set = -1;
  expect_scenario(model.events[0].suppressed == 4, "four queued updates suppressed");
  finish_test();
endtask

// Suppression arriving while an update is in flight
task automatic test_suppress_inflight();
  start_test("suppress_inflight", default_mode());
  for (int offset = 1; offset <= 3; offset++) begin
    train_settled(1'b0, 10 + offset, 70 + offset, 10'h070, ValueA);
    arm_domain = 10 + offset;
    arm_offset = offset;
    arm_requests++;
    train_settled(1'b0, 10 + offset, 70 + offset, 10'h070, ValueB);
  end
  expect_scenario(model.events[0].suppressed == 2, "updates suppressed in S1 and S2");

  // A suppressed allocation still marks its way
  train_settled(1'b0, 20, 74, 10'h001, ValueA);
  train_settled(1'b0, 20, 74, 10'h002, ValueA);
  arm_domain = 21;
  arm_offset = 1;
  arm_requests++;
  train_settled(1'b0, 21, 74, 10'h003, ValueB);
  train_settled(1'b0, 22, 74, 10'h004, ValueC);
  finish_test();
endtask

// Urgency after waiting and at the queue level
task automatic test_urgency();
  start_test("urgency", default_mode());
  trace = $test$plusargs("trace");
  busy_percent = 100;
  idle(2);
  cycle_push(1'b1, 1'b0, miss_entry(1, 5, 10'h005, ValueA));
  idle(14);
  expect_scenario(last_grant[0] == last_push[0] + 1 + UrgentWait, $sformatf(
                  "urgent issue after waiting (pushed %0d, issued %0d)", last_push[0], last_grant[0]
                  ));
  withhold <= 3'b001;
  withhold_urgent <= 1'b1;
  for (int i = 0; i < 7; i++) begin
    cycle_push(1'b1, 1'b0, miss_entry(1, 8 + i, 10'h006, ValueB), 1'b1, 1'b0, miss_entry(
               1, 16 + i, 10'h007, ValueC));
  end
  idle(3);
  withhold <= '0;
  withhold_urgent <= 1'b0;
  idle(30);
  busy_percent = 0;
  request_walk(64'h2, 1'b0);
  busy_percent = 100;
  wait_walks();
  busy_percent = 0;
  finish_test();
endtask

// Request fields that let the arbiter share a lookup's reads
task automatic test_request_fields(hlv_sharing_e sharing);
  start_test(sharing == SharingShared ? "request_fields_shared" : "request_fields_partitioned",
             make_mode(1'b0, ProfileFiveBit, sharing, 4, 4));
  check_exact_request = 1'b1;
  for (int i = 0; i < 6; i++) train_settled(i[0], 9 + i, 100 + i, 10'h155 + i, ValueA);
  for (int i = 0; i < 6; i++) train_settled(i[0], 9 + i, 100 + i, 10'h155 + i, ValueB);
  for (int i = 0; i < 4; i++) train_once(1'b1, 30, 120, 10'h2aa, ValueC);
  finish_test();
endtask

// Reset with updates queued and in flight, then a push in the first cycle after the sweep
task automatic test_reset_mid_traffic();
  start_test("reset_mid_traffic", shared_mode(2, 2));
  for (int i = 0; i < 12; i++) begin
    cycle_push(1'b1, 1'b0, miss_entry(1, 5 * i, i, ValueA), 1'b1, 1'b1, miss_entry(
               2, 5 * i + 1, i, ValueB));
  end
  restart(1'b1);
  cycle_push(1'b1, 1'b1, miss_entry(3, 7, 10'h007, ValueC));
  for (int i = 0; i < 20; i++)
    train_once(i[0], 3, 7 + i % 2, 10'h007, (i % 3 == 0) ? ValueC : ValueD);
  finish_test();
endtask

// Mixed pushes of both threads with mode changes and walks
task automatic test_random(int unsigned seed, int unsigned cycles);
  int unsigned sets[6];
  int unsigned tags[5];
  logic [63:0] values[6];
  hlv_mode_t current;
  sets   = '{3, 11, 19, 4, 130, 250};
  tags   = '{1, 2, 3, 10'h3ff, 10'h200};
  values = '{ValueA, ValueB, ValueC, ValueD, ValueE, 64'h0};
  void'($urandom(seed));
  current = make_mode(1'b0, ProfileFiveBit, SharingShared, 2, 3);
  start_test($sformatf("random_seed_%0d", seed), current);
  for (int i = 0; i < cycles; i++) begin
    hlv_train_push_t next[NumCommitPorts];
    for (int port = 0; port < NumCommitPorts; port++) begin
      bit thread;
      int unsigned domain;
      int unsigned set;
      int unsigned tag;
      logic [63:0] value;
      thread = $urandom_range(1);
      domain = 1 + $urandom_range(2);
      set = sets[$urandom_range(5)];
      tag = tags[$urandom_range(4)];
      value = ($urandom_range(9) == 0) ? random64() : values[$urandom_range(5)];
      next[port] = '0;
      next[port].valid = $urandom_range(99) < (port == 0 ? 55 : 35);
      next[port].thread = thread;
      next[port].entry = ($urandom_range(99) < 60) ? lookup_entry(thread, domain, set, tag, value) :
          miss_entry(domain, set, tag, value);
      if ($urandom_range(99) < 5) next[port].entry.gen ^= 4'h1;
    end
    cycle_push(next[0].valid, next[0].thread, next[0].entry, next[1].valid, next[1].thread,
               next[1].entry);

    // Lookup pressure and held grants
    if (i % 100 == 0) busy_percent = ($urandom_range(3) == 0) ? 90 : 10 * $urandom_range(5);
    if ($urandom_range(99) < 2) begin
      withhold <= 3'($urandom_range(7));
      withhold_urgent <= $urandom_range(1);
    end else if ($urandom_range(99) < 10) begin
      withhold <= '0;
      withhold_urgent <= 1'b0;
    end

    // Mode changes
    if (i % 200 == 199) begin
      if ($urandom_range(1)) current.profile = hlv_profile_e'(!current.profile);
      if ($urandom_range(4) == 0) current.last_value = !current.last_value;
      current.cap[0] = 3'($urandom_range(4));
      current.cap[1] = 3'($urandom_range(4));
      if (current.sharing == SharingShared && $urandom_range(2) == 0) begin
        current.sharing = SharingPartitioned;
        mode <= current;
        request_walk('0, 1'b1);
      end else if (current.sharing == SharingPartitioned && !walk_active && !pend_valid) begin
        current.sharing = SharingShared;
      end
      mode <= current;
    end
    if ($urandom_range(999) < 2 && !walk_active) begin
      bit [NumDomains-1:0] domains;
      domains = '0;
      domains[1+$urandom_range(2)] = 1'b1;
      request_walk(domains, 1'b0);
    end
  end
  withhold <= '0;
  withhold_urgent <= 1'b0;
  busy_percent = 0;
  wait_walks();
  finish_test();
endtask

// Sequence
initial begin
  string only;
  int unsigned seed;
  model   = new();
  passed  = 0;
  failed  = 0;
  cycle   = 0;
  next_id = 0;
  rst_n <= 1'b0;
  push <= '0;
  mode <= default_mode();
  init_busy <= 1'b0;
  withhold <= '0;
  withhold_urgent <= 1'b0;
  busy_percent = 0;
  test_suppress <= '0;
  walk_command <= 1'b0;
  walk_command_partition <= 1'b0;
  walk_command_domains <= '0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  if (!$value$plusargs("test=%s", only)) only = "";
  @(posedge clk);

  if (only == "" || only == "hot_load") test_hot_load();
  if (only == "" || only == "back_to_back") test_back_to_back();
  if (only == "" || only == "two_threads") begin
    test_two_threads(SharingPartitioned);
    test_two_threads(SharingShared);
  end
  if (only == "" || only == "stale") test_stale();
  if (only == "" || only == "aliasing") test_aliasing();
  if (only == "" || only == "penalty_floor") test_penalty_floor();
  if (only == "" || only == "profile_switch") test_profile_switch();
  if (only == "" || only == "last_value") test_last_value();
  if (only == "" || only == "burst") begin
    test_burst(1'b0);
    test_burst(1'b1);
  end
  if (only == "" || only == "caps") test_caps();
  if (only == "" || only == "victims") begin
    test_victims(SharingPartitioned);
    test_victims(SharingShared);
  end
  if (only == "" || only == "walk_domain") test_walk_domain();
  if (only == "" || only == "walk_partition") test_walk_partition();
  if (only == "" || only == "suppress_queued") test_suppress_queued();
  if (only == "" || only == "suppress_inflight") test_suppress_inflight();
  if (only == "" || only == "urgency") test_urgency();
  if (only == "" || only == "request_fields") begin
    test_request_fields(SharingPartitioned);
    test_request_fields(SharingShared);
  end
  if (only == "" || only == "reset_mid_traffic") test_reset_mid_traffic();
  if (only == "" || only == "random") begin
    test_random(11, 2500);
    test_random(12, 2500);
    test_random(13, 2500);
  end

  if (passed + failed == 0) begin
    $display("  ERROR no test selected by '%s'", only);
    failed++;
  end
  $display("%0d passed, %0d failed", passed, failed);
  $finish;
end
