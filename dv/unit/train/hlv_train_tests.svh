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

// Line of a thread with a domain and tag in the reference, or -1
function automatic int line_way(bit thread, int unsigned set, int unsigned domain,
                                int unsigned tag);
  for (int way = 0; way < NumWays; way++) begin
    if (model.owns(
            thread, set, way
        ) && model.meta[thread][set][way].domain == domain &&
            model.meta[thread][set][way].tag == tag)
      return way;
  end
  return -1;
endfunction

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
  set_mode(make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2));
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
  while (model.owner[9][way] == 1'b0 && tag < 10'h110) begin
    train_settled(1'b1, 2, 9, tag, ValueB);
    tag++;
  end
  expect_scenario(model.owner[9][way] == 1'b1, "thread 1 reallocated the way");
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
  set_mode(shared_mode(1, 4));
  idle(2);
  train_settled(1'b0, 1, 25, 10'h0cc, ValueA);
  void'(model.lookup(1'b0, SharingShared, 1, 25, 10'h0cc, way, gen));
  stale_entry = lookup_entry(1'b0, 1, 25, 10'h0cc, ValueB);
  train_settled(1'b0, 1, 25, 10'h0d0, ValueC);
  train_settled(1'b0, 1, 25, 10'h0cc, ValueA);
  expect_scenario(
      model.valid[25][way] && model.meta[0][25][way].tag == 10'h0cc &&
                    model.meta[0][25][way].gen != gen,
      "line back in its way with a new generation");
  cycle_push(1'b1, 1'b0, stale_entry);
  idle(8);
  expect_scenario(model.events[0].stale >= 3, "stale drop by generation alone");

  // Each copy keeps its own generation: thread 1 takes the way back and counts from its
  // own last line there
  set_mode(shared_mode(4, 4));
  idle(2);
  train_settled(1'b0, 1, 33, 10'h0e0, ValueA);
  train_settled(1'b1, 2, 33, 10'h0e1, ValueB);
  for (int i = 0; i < 4; i++) train_settled(1'b0, 1, 33, 10'h0e2 + i, ValueC);
  for (int i = 0; i < 4; i++) train_settled(1'b1, 2, 33, 10'h0f2 + i, ValueD);
  expect_scenario(model.meta[0][33][0].gen != model.meta[1][33][0].gen,
                  "two copies hold different generations of one way");
  finish_test();
endtask

// Updates of one line in consecutive cycles. Only an update with the lookup outcome of
// the one before it follows, and a stale update that names a way still hands that way's
// line to the update behind it.
task automatic test_followers();
  hlv_train_entry_t hit_entry;
  hlv_train_entry_t stale_entry;
  hlv_train_entry_t current_entry;
  hlv_train_entry_t order[6];
  int unsigned way;
  bit [GenBits-1:0] gen;
  int unsigned unread;
  ref_events_t earlier;
  start_test("followers", default_mode());
  check_latency_one = 1'b1;

  // Alternate lookup outcomes under one sharing mode, so that the halves always agree
  train_settled(1'b0, 5, 60, 10'h123, ValueA);
  hit_entry = lookup_entry(1'b0, 5, 60, 10'h123, ValueA);
  expect_scenario(hit_entry.hit, "line of the hits allocated");
  order = '{
      miss_entry(5, 60, 10'h123, ValueB),
      hit_entry,
      hit_entry,
      miss_entry(5, 60, 10'h123, ValueC),
      miss_entry(5, 60, 10'h123, ValueA),
      hit_entry
  };
  order[2].value = ValueB;
  unread = unread_issues[0];
  for (int i = 0; i < 6; i++) cycle_push(1'b1, 1'b0, order[i]);
  idle(6);
  expect_scenario(unread_issues[0] == unread + 2, $sformatf(
                  "%0d of 6 updates followed, expected the second hit and the second miss",
                  unread_issues[0] - unread));

  // Stale update naming a way, then a current update naming it: at cap 1 the own line is
  // the victim, so the tag comes back to its way with a later generation
  set_mode(shared_mode(1, 4));
  idle(2);
  train_settled(1'b0, 7, 90, 10'h0cc, ValueA);
  void'(model.lookup(1'b0, SharingShared, 7, 90, 10'h0cc, way, gen));
  stale_entry = lookup_entry(1'b0, 7, 90, 10'h0cc, ValueB);
  train_settled(1'b0, 7, 90, 10'h0d0, ValueC);
  train_settled(1'b0, 7, 90, 10'h0cc, ValueD);
  train_settled(1'b0, 7, 90, 10'h0cc, ValueA);
  current_entry = lookup_entry(1'b0, 7, 90, 10'h0cc, ValueD);
  expect_scenario(current_entry.hit && current_entry.way == stale_entry.way &&
                  current_entry.gen != stale_entry.gen,
                  "tag back in its way with a later generation");
  earlier = model.events[0];
  unread = unread_issues[0];
  cycle_push(1'b1, 1'b0, stale_entry);
  cycle_push(1'b1, 1'b0, current_entry);
  idle(6);
  expect_scenario(model.events[0].stale == earlier.stale + 1 &&
                  model.events[0].written == earlier.written + 1,
                  "stale update dropped, the one behind it written");
  expect_scenario(unread_issues[0] == unread + 1, "update behind the stale one followed it");
  expect_scenario(model.meta[0][90][way].count_m1 == 1, "follower matched slot 1 of its line");
  finish_test();
endtask

// Updates that share the reads of a lookup group of their line. The lookup reads the row of
// the line it hits in its own view, and a line written by the update issued one or two
// cycles before reaches the sharing update only by forwarding.
task automatic test_ride();
  logic [63:0] values[4];
  values = '{ValueA, ValueB, ValueC, ValueD};
  start_test("ride", shared_mode(4, 4));
  ride_percent = 100;
  for (int i = 0; i < 4; i++) train_settled(i[0], 3, 20 + i, 10'h0a0 + i, ValueA);

  // Alternate lookup outcomes of one line each cycle, so that no update follows
  for (int i = 0; i < 40; i++) begin
    hlv_train_entry_t entry0;
    hlv_train_entry_t entry1;
    entry0 = (i % 2 == 0) ? lookup_entry(1'b0, 3, 20, 10'h0a0, values[i%3]) :
        miss_entry(3, 20, 10'h0a0, values[i%3]);
    entry1 = (i % 3 == 0) ? miss_entry(3, 21, 10'h0a1, values[(i+1)%4]) :
        lookup_entry(1'b1, 3, 21, 10'h0a1, values[(i+1)%4]);
    cycle_push(1'b1, 1'b0, entry0, 1'b1, 1'b1, entry1);
  end
  idle(6);
  expect_scenario(ride_issues[0] >= 30 && ride_issues[1] >= 20, $sformatf(
                  "updates shared lookup reads %0d and %0d times", ride_issues[0], ride_issues[1]));

  // Lines evicted by the other thread and new lines beside sharing updates
  for (int i = 0; i < 120; i++) begin
    bit thread;
    int unsigned set;
    thread = $urandom_range(1);
    set = 20 + $urandom_range(3);
    ride_percent = 25 * $urandom_range(4);
    if ($urandom_range(2) == 0)
      cycle_push(1'b1, thread, miss_entry(3, set, 10'h0b0 + $urandom_range(5), values[i%4]));
    else
      cycle_push(1'b1, thread, lookup_entry(thread, 3, set, 10'h0a0 + $urandom_range(5), values[i%4]
                 ));
    idle($urandom_range(2));
  end
  expect_scenario(ride_hits > 40, $sformatf("lookup groups hit %0d times", ride_hits));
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
  set_mode(make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2));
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
  set_mode(make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2));
  idle(2);
  train_settled(1'b1, 2, 12, 10'h070, ValueA);
  expect_scenario(model.counter[1][0][10'h3ff] == 15, "match from 31 in the 4-bit profile");
  set_mode(default_mode());
  idle(2);
  for (int i = 0; i < 20; i++) train_once(1'b1, 2, 12, 10'h070, ValueA);
  idle(8);
  set_mode(make_mode(1'b0, ProfileFourBit, SharingPartitioned, 2, 2));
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
  set_mode(make_mode(1'b1, ProfileFiveBit, SharingPartitioned, 2, 2));
  idle(2);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueD);
  train_settled(1'b0, 3, 150, 10'h1f0, ValueC);
  for (int i = 0; i < 6; i++) train_once(1'b0, 3, 150, 10'h1f0, (i % 3 == 2) ? ValueA : ValueB);
  train_settled(1'b0, 3, 151, 10'h1f1, ValueE);
  expect_scenario(model.meta[0][150][0].count_m1 == 3 && model.values[0][150][0][1] == ValueC,
                  "older slots unchanged in last-value mode");
  set_mode(default_mode());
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
  set_mode(shared_mode(4, 0));
  idle(2);
  for (int i = 3; i < 7; i++) train_settled(1'b0, 1, 20, 10'h200 + i, ValueC);
  set_mode(shared_mode(2, 1));
  idle(2);
  train_settled(1'b0, 1, 20, 10'h210, ValueD);
  train_settled(1'b1, 2, 20, 10'h310, ValueD);
  train_settled(1'b1, 2, 20, 10'h311, ValueE);
  set_mode(shared_mode(2, 0));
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

// Both threads choosing victims in one set in one cycle and in consecutive cycles
task automatic test_victims_same_set();
  int unsigned refusals;
  start_test("victims_same_set", shared_mode(4, 4));

  // Same cycle in an empty set: the favourite takes way 0 and passes on
  for (int i = 0; i < 4; i++) begin
    cycle_push(1'b1, 1'b0, miss_entry(1, 100 + i, 10'h010, ValueA), 1'b1, 1'b1, miss_entry(
               2, 100 + i, 10'h020, ValueB));
    idle(6);
  end
  expect_scenario(model.same_cycle_pairs == 4, "four same-cycle victim pairs");
  expect_scenario(
      model.owner[100][0] == 1'b0 && model.owner[101][0] == 1'b1 &&
                      model.owner[102][0] == 1'b0 && model.owner[103][1] == 1'b0,
      "the favourite alternates");

  // Same cycle with one invalid way left
  for (int i = 0; i < 3; i++) train_settled(1'b0, 1, 104, 10'h030 + i, ValueC);
  cycle_push(1'b1, 1'b0, miss_entry(1, 104, 10'h040, ValueA), 1'b1, 1'b1, miss_entry(
             2, 104, 10'h041, ValueB));
  idle(6);

  // Consecutive cycles in either order, 1 to 3 cycles apart
  for (int gap = 1; gap <= 3; gap++) begin
    for (int first = 0; first < 2; first++) begin
      int unsigned set;
      set = 108 + 2 * gap + first;
      cycle_push(1'b1, first[0], miss_entry(1, set, 10'h050, ValueA));
      idle(gap - 1);
      cycle_push(1'b1, !first[0], miss_entry(2, set, 10'h051, ValueB));
      idle(6);
    end
  end

  // A victim whose write is suppressed stays held for two cycles
  for (int gap = 1; gap <= 3; gap++) begin
    int unsigned set;
    set = 120 + gap;
    arm_domain = 20 + gap;
    arm_offset = 1;
    arm_requests++;
    cycle_push(1'b1, 1'b0, miss_entry(20 + gap, set, 10'h060, ValueA));
    idle(gap - 1);
    cycle_push(1'b1, 1'b1, miss_entry(30, set, 10'h061, ValueB));
    idle(6);
    if (gap < 3)
      expect_scenario(!model.valid[set][0] && model.owns(1'b1, set, 1), $sformatf(
                      "held way skipped %0d cycles later", gap));
    else expect_scenario(model.owns(1'b1, set, 0), "held way free again 3 cycles later");
  end
  expect_scenario(model.events[0].suppressed == 3, "three suppressed allocations");

  // The only candidate is held: thread 1 at cap 1 owns way 0, which thread 0 picks
  set_mode(shared_mode(4, 1));
  idle(2);
  for (int variant = 0; variant < 3; variant++) begin
    int unsigned set;
    set = 130 + variant;
    train_settled(1'b1, 2, set, 10'h070, ValueA);
    for (int i = 0; i < 3; i++) train_settled(1'b0, 1, set, 10'h071 + i, ValueB);
    expect_scenario(model.owns(1'b1, set, 0) && !model.nru[set][0],
                    "thread 1 line in the least recently trained way");
    refusals = model.events[1].refusal;
    if (variant == 0) begin
      // Same cycle, thread 0 the favourite
      if (model.favourite) begin
        cycle_push(1'b1, 1'b0, miss_entry(1, 140, 10'h080, ValueA), 1'b1, 1'b1, miss_entry(
                   2, 140, 10'h081, ValueA));
        idle(6);
      end
      cycle_push(1'b1, 1'b0, miss_entry(1, set, 10'h082, ValueC), 1'b1, 1'b1, miss_entry(
                 2, set, 10'h083, ValueD));
      idle(6);
      expect_scenario(model.events[1].refusal == refusals + 1, "refused beside the favourite");
    end else begin
      // Consecutive cycles, with the first write suppressed or landing
      if (variant == 1) begin
        arm_domain = 26;
        arm_offset = 1;
        arm_requests++;
      end
      cycle_push(1'b1, 1'b0, miss_entry(variant == 1 ? 26 : 1, set, 10'h084, ValueC));
      cycle_push(1'b1, 1'b1, miss_entry(2, set, 10'h085, ValueD));
      idle(6);
      if (variant == 1)
        expect_scenario(model.events[1].refusal == refusals + 1, "refused behind a held victim");
      else
        expect_scenario(model.events[1].refusal == refusals && model.owns(1'b0, set, 0),
                        "eviction landed, thread 1 below its cap again");
    end
  end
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
  int unsigned step_count;
  start_test("walk_domain", shared_mode(4, 4));
  populate(200);
  request_walk(64'h4);
  step_count = 0;
  while ((walk_active || pend_domains != '0) && step_count < 4000) begin
    int unsigned set;
    set = $urandom_range(NumSets - 1);
    // Stop domain 2 near the end, because updates queued then train after the walk
    if (step_count % 2 == 0 && (walk_set < 200 || step_count % 3 != 1))
      cycle_push(1'b1, step_count[2], lookup_entry(
                 step_count[2], 1 + step_count % 3, set, step_count % 7, ValueA));
    else idle(1);
    step_count++;
  end
  wait_walks();
  drain();
  for (int set = 0; set < NumSets; set++) begin
    for (int way = 0; way < NumWays; way++) begin
      int unsigned hb;
      hb = 2 * set_bank(set) + way / 2;
      if (landed_valid[set][way] && meta_array[landed_owner[set][way]][hb][way%2][set_row(
              set
          )].domain == 2)
        error($sformatf("line of domain 2 left in set %0d way %0d", set, way));
    end
  end
  expect_scenario(model.events[0].suppressed + model.events[1].suppressed > 0,
                  "updates suppressed during the walk");
  for (int i = 0; i < 20; i++) train_once(i[0], 2, 3 * i, 10'h0d2, ValueB);
  finish_test();
endtask

// INVAL written from the push cycle to 3 cycles after the issue cycle. Written with the
// push, the update is dropped as the oldest. Written 0 or 1 cycles after its issue it is
// dropped at issue + 2, and written 2 or 3 cycles after it lands and the walk removes it.
task automatic test_inval_near_issue();
  start_test("inval_near_issue", default_mode());
  for (int kind = 0; kind < 3; kind++) begin
    for (int delay = -1; delay < 4; delay++) begin
      bit thread;
      int unsigned domain;
      int unsigned set;
      longint issue;
      ref_events_t earlier;
      hlv_train_entry_t entry;
      thread = (delay + 1) % 2;
      domain = 40 + 5 * kind + delay + 1;
      set = 10 * kind + 2 * (delay + 1);
      // Hits need a line first; the third kind meets a walk that is already running
      if (kind == 1) train_settled(thread, domain, set, 10'h111, ValueA);
      if (kind == 2) begin
        request_walk(64'h1 << 60);
        idle(3);
      end
      earlier = model.events[thread];
      entry   = lookup_entry(thread, domain, set, 10'h111, ValueB);
      if (delay < 0) begin
        walk_command <= 1'b1;
        walk_command_domains <= 64'h1 << domain;
      end
      cycle_push(1'b1, thread, entry);
      issue = cycle + 1;
      if (delay < 0) walk_command <= 1'b0;
      else begin
        idle(delay);
        request_walk(64'h1 << domain);
      end
      wait_walks();
      if (delay < 0) begin
        expect_scenario(last_grant[thread] < issue, $sformatf(
                        "update of domain %0d not issued with INVAL in its push cycle", domain));
      end else begin
        expect_scenario(
            last_grant[thread] == issue, $sformatf(
            "update of domain %0d issued in %0d (expected %0d)", domain, last_grant[thread], issue
            ));
      end
      if (delay < 2)
        expect_scenario(model.events[thread].suppressed == earlier.suppressed + 1, $sformatf(
                        "update dropped with INVAL %0d cycles after issue", delay));
      else
        expect_scenario(model.events[thread].written == earlier.written + 1 && line_way(
                        thread, set, domain, 10'h111) < 0, $sformatf(
                        "update written with INVAL %0d cycles after issue, then removed", delay));
    end
  end
  finish_test();
endtask

// Walk operations meeting allocations of another domain 1 to 4 cycles either side, and a
// following update in the walk's own cycle
task automatic test_walk_meets_updates();
  int offsets[7];
  offsets = '{-2, -1, 1, 2, 3, 4, 0};
  start_test("walk_meets_updates", default_mode());

  // Two lines of domain 9 in each set, with the second way least recently trained
  for (int k = 0; k < 7; k++) begin
    int unsigned set;
    bit thread;
    set = 64 + 8 * k;
    thread = k[0];
    train_settled(thread, 9, set, 10'h200, ValueA);
    train_settled(thread, 9, set, 10'h201, ValueA);
    train_settled(thread, 9, set, 10'h200, ValueB);
  end

  walk_hold_set <= 64;
  request_walk(64'h1 << 9);
  for (int k = 0; k < 7; k++) begin
    int unsigned set;
    int unsigned next_hold;
    bit thread;
    int offset;
    set = 64 + 8 * k;
    next_hold = (k < 6) ? set + 8 : NumSets + 1;
    thread = k[0];
    offset = offsets[k];
    while (!(walk_active && walk_set == set)) idle(1);
    idle(WalkWait + 1);
    if (offset < 0) begin
      // The walk first, then the update sees its clears
      walk_hold_set <= next_hold;
      idle(-offset - 1);
      cycle_push(1'b1, thread, miss_entry(10, set, 10'h300, ValueC));
      idle(6);
      expect_scenario(line_way(thread, set, 10, 10'h300) == 2 * thread, $sformatf(
                      "allocation %0d cycles after the walk takes a cleared way", -offset));
    end else if (offset > 0) begin
      // The update first, then the walk keeps its new line
      cycle_push(1'b1, thread, miss_entry(10, set, 10'h300, ValueC));
      idle(offset);
      walk_hold_set <= next_hold;
      idle(6);
      expect_scenario(line_way(thread, set, 10, 10'h300) == 2 * thread + 1, $sformatf(
                      "allocation %0d cycles before the walk survives it", offset));
    end else begin
      // A following update issues beside the walk operation
      cycle_push(1'b1, thread, miss_entry(10, set, 10'h300, ValueC));
      cycle_push(1'b1, thread, miss_entry(10, set, 10'h300, ValueD));
      walk_hold_set <= next_hold;
      idle(1);
      expect_scenario(last_grant[thread] == cycle && last_grant[WalkLane] == cycle,
                      "follower and walk operation issued together");
      idle(6);
      expect_scenario(line_way(thread, set, 10, 10'h300) == 2 * thread + 1,
                      "line of the follower survives the walk");
    end
  end
  walk_hold_set <= -1;
  wait_walks();
  finish_test();
endtask

// Partitioned mode under traffic, then back to shared mode
task automatic test_partition_clear();
  start_test("partition_clear", shared_mode(4, 4));
  populate(200);
  busy_percent = 60;
  set_mode(default_mode());
  for (int i = 0; i < 300; i++) begin
    int unsigned set;
    set = $urandom_range(NumSets - 1);
    cycle_push(1'b1, i[0], lookup_entry(i[0], 1 + i % 3, set, i % 5, ValueB));
  end
  busy_percent = 0;
  drain();
  for (int set = 0; set < NumSets; set++) begin
    for (int way = 0; way < NumWays; way++) begin
      if (model.valid[set][way] && model.owner[set][way] != way / 2)
        error($sformatf("reference kept a line outside its half in set %0d way %0d", set, way));
    end
  end
  expect_scenario(model.partition_clears == 1, "one partition clear");
  set_mode(shared_mode(4, 4));
  for (int i = 0; i < 40; i++) train_once(1'b1, 1, 60 + i % 4, 10'h001 + i % 6, ValueC);
  finish_test();
endtask

// Updates and allocations issued around a change to partitioned mode, a return to shared
// mode held until the clear, and a second change right after it
task automatic test_partition_clear_in_flight();
  start_test("partition_clear_in_flight", shared_mode(4, 4));

  // Lines outside their owner's half in sets 200 to 207
  for (int set = 200; set < 208; set++) begin
    for (int i = 0; i < 2; i++) train_settled(1'b1, 2, set, 10'h040 + i, ValueA);
    for (int i = 0; i < 2; i++) train_settled(1'b0, 1, set, 10'h050 + i, ValueB);
  end
  expect_scenario(model.owns(1'b1, 200, 0) && model.owns(1'b0, 200, 3),
                  "lines outside their owner's half");

  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < 14; i++) begin
      int unsigned set0;
      int unsigned set1;
      hlv_train_entry_t entry0;
      hlv_train_entry_t entry1;
      set0 = 200 + (i + 4 * round) % 8;
      set1 = 200 + (i + 3) % 8;
      // Hits of the old lines and misses that allocate, alternating
      entry0 = (i % 2 == 0) ? lookup_entry(1'b0, 1, set0, 10'h050 + i % 2, ValueC) :
          miss_entry(1, set0, 10'h060 + i + 16 * round, ValueC);
      entry1 = (i % 3 != 1) ? lookup_entry(1'b1, 2, set1, 10'h040 + i % 2, ValueD) :
          miss_entry(2, set1, 10'h070 + i + 16 * round, ValueD);
      // Partitioned from cycle a + 1, back to shared written in a + 2 and held to a + 4
      if (i == 5) set_mode(default_mode());
      if (i == 7) set_mode(shared_mode(4, 4));
      if (i == 7) expect_scenario(share_pending, "return to shared held behind the clear");
      if (round == 1 && i == 10) set_mode(default_mode());
      if (round == 1 && i == 12) set_mode(shared_mode(4, 4));
      cycle_push(1'b1, 1'b0, entry0, 1'b1, 1'b1, entry1);
    end
    drain();
  end

  // Allocations issued in a + 1 and a + 2. Each half holds a line of the other thread and
  // a line of its own whose NRU bit is clear, so only an allocation that sees the clear
  // takes the freed way.
  for (int set = 210; set < 212; set++) begin
    train_settled(1'b1, 2, set, 10'h080, ValueA);
    for (int i = 1; i < 4; i++) train_settled(1'b0, 1, set, 10'h080 + i, ValueA);
    train_settled(1'b1, 2, set, 10'h080, ValueB);
    expect_scenario(model.owns(1'b1, set, 0) && model.owns(1'b0, set, 1
                    ) && model.nru[set][0] && !model.nru[set][1],
                    "thread 0 half with a thread 1 line");
  end
  for (int set = 212; set < 214; set++) begin
    for (int i = 0; i < 3; i++) train_settled(1'b1, 2, set, 10'h090 + i, ValueA);
    train_settled(1'b0, 1, set, 10'h093, ValueA);
    expect_scenario(model.owns(1'b1, set, 2) && model.owns(1'b0, set, 3
                    ) && !model.nru[set][2] && model.nru[set][3],
                    "thread 1 half with a thread 0 line");
  end
  cycle_push(1'b1, 1'b0, miss_entry(1, 210, 10'h0a0, ValueC), 1'b1, 1'b1, miss_entry(
             2, 212, 10'h0b0, ValueD));
  set_mode(default_mode());
  cycle_push(1'b1, 1'b0, miss_entry(1, 211, 10'h0a0, ValueC), 1'b1, 1'b1, miss_entry(
             2, 213, 10'h0b0, ValueD));
  drain();
  expect_scenario(line_way(1'b0, 210, 1, 10'h0a0) == 1 && line_way(1'b1, 212, 2, 10'h0b0) == 2,
                  "allocations issued in a + 1 do not see the clear");
  expect_scenario(line_way(1'b0, 211, 1, 10'h0a0) == 0 && line_way(1'b1, 213, 2, 10'h0b0) == 3,
                  "allocations issued in a + 2 take the cleared ways");
  expect_scenario(model.partition_clears == 4, "four partition clears");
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
  request_walk(64'h2);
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
    if (i % 100 == 50) ride_percent = 20 * $urandom_range(3);
    if ($urandom_range(99) < 2) begin
      withhold <= 3'($urandom_range(7));
      withhold_urgent <= $urandom_range(1);
    end else if ($urandom_range(99) < 10) begin
      withhold <= '0;
      withhold_urgent <= 1'b0;
    end

    // Mode changes, with quick returns now and then
    if (i % 200 == 199 || (i % 200 == 1 && $urandom_range(1))) begin
      if ($urandom_range(1)) current.profile = hlv_profile_e'(!current.profile);
      if ($urandom_range(4) == 0) current.last_value = !current.last_value;
      current.cap[0] = 3'($urandom_range(4));
      current.cap[1] = 3'($urandom_range(4));
      if ($urandom_range(2) != 0) current.sharing = hlv_sharing_e'(!current.sharing);
      set_mode(current);
    end
    if ($urandom_range(999) < 2 && !walk_active) begin
      bit [NumDomains-1:0] domains;
      domains = '0;
      domains[1+$urandom_range(2)] = 1'b1;
      request_walk(domains);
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
  model = new();
  passed = 0;
  failed = 0;
  cycle = 0;
  next_id = 0;
  sweep_set = -1;
  walk_hold_set = -1;
  rst_n <= 1'b0;
  push <= '0;
  mode <= default_mode();
  init_busy <= 1'b0;
  withhold <= '0;
  withhold_urgent <= 1'b0;
  busy_percent = 0;
  ride_percent = 0;
  test_suppress <= '0;
  walk_command <= 1'b0;
  walk_command_domains <= '0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  if (!$value$plusargs("test=%s", only)) only = "";
  step();

  if (only == "" || only == "hot_load") test_hot_load();
  if (only == "" || only == "back_to_back") test_back_to_back();
  if (only == "" || only == "two_threads") begin
    test_two_threads(SharingPartitioned);
    test_two_threads(SharingShared);
  end
  if (only == "" || only == "stale") test_stale();
  if (only == "" || only == "followers") test_followers();
  if (only == "" || only == "ride") test_ride();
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
  if (only == "" || only == "victims_same_set") test_victims_same_set();
  if (only == "" || only == "walk_domain") test_walk_domain();
  if (only == "" || only == "inval_near_issue") test_inval_near_issue();
  if (only == "" || only == "walk_meets_updates") test_walk_meets_updates();
  if (only == "" || only == "partition_clear") test_partition_clear();
  if (only == "" || only == "partition_clear_in_flight") test_partition_clear_in_flight();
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
