// Visibility of training writes

localparam bit [DomainBits-1:0] VisibleDomain0 = 26;
localparam bit [DomainBits-1:0] VisibleDomain1 = 27;
localparam int VisibleHistorySteps = 10;

// A commit in cycle c issues in c + 1 and writes its line in c + 4
localparam int VisibleWriteDelay = 4;

// Line of one thread, named by its PC
typedef struct {
  int thread;
  bit [DomainBits-1:0] domain;
  bit [63:0] pc;
} visible_line_t;

// Outcome that a response shows
typedef struct {
  hlv_reason_e reason;
  bit [63:0] value;
} visible_outcome_t;

// Lookup of a sweep
typedef struct {
  int thread;
  bit [RobIdBits-1:0] rob_id;
  longint presented;
  int port;
  bit lends_reads;
} visible_lookup_t;

function automatic visible_line_t visible_line(int thread, int set, int tag);
  visible_line_t line;
  line.thread = thread;
  line.domain = thread ? VisibleDomain1 : VisibleDomain0;
  line.pc = set_pc(set, tag);
  return line;
endfunction

function automatic visible_outcome_t visible_miss();
  return '{reason: ReasonTagMiss, value: '0};
endfunction

function automatic visible_outcome_t visible_low();
  return '{reason: ReasonLowConf, value: '0};
endfunction

function automatic visible_outcome_t visible_predicts(visible_line_t line, bit [63:0] value);
  return '{reason: ReasonPredicted, value: domain_value(line.domain, value)};
endfunction

function automatic string visible_text(visible_outcome_t outcome);
  if (outcome.reason == ReasonPredicted) return $sformatf("predicted 0x%016x", outcome.value);
  return reason_name(outcome.reason);
endfunction

function automatic string visible_rsp_text(hlv_lookup_rsp_t rsp);
  visible_outcome_t outcome;
  if (!rsp.valid) return "no response";
  outcome.reason = rsp.reason;
  outcome.value = rsp.value;
  return visible_text(outcome);
endfunction

function automatic int visible_threshold(bit profile);
  return profile ? 16 : 9;
endfunction

// Commit one update in cycle c and look up a line in every cycle around its line write in
// w = c + 4. Lookups presented up to w - 2 show the old line, in w - 1 the new line with the old
// counters, and from w on both. Lookups of another line of the thread would hold the update back,
// so in c + 1 a lookup of the update's own line takes their place and lends it its reads.
task automatic visible_sweep(string what, visible_line_t watch, visible_line_t update,
                             bit [63:0] value, int ports, visible_outcome_t old_outcome,
                             visible_outcome_t line_outcome, visible_outcome_t new_outcome);
  tb_ext_pair_t held;
  tb_ext_pair_t pair;
  visible_outcome_t held_outcome;
  visible_lookup_t lookups[$];
  longint issues[$];
  longint commit_cycle;
  longint write_cycle;
  longint issued;
  bit [RobIdBits-1:0] first;
  bit lend;
  int first_offset;
  int last_offset;
  int stages[3];

  // Hold the update's load, written back by the core model
  hold_load(update.thread, update.domain, update.pc, value, held);
  test_check(held.rsp.valid && held.rsp.vpq_valid, $sformatf(
             "%s: the update's lookup got %s and no VPQ entry", what, rsp_text(held.rsp)));
  held_outcome.reason = held.rsp.reason;
  held_outcome.value = held.rsp.value;
  lend = watch.thread == update.thread && (watch.pc != update.pc || watch.domain != update.domain);

  // Look up in every cycle of the window and commit in c
  first_offset = ports > 1 ? -1 : -2;
  last_offset = ports > 1 ? 6 : 7;
  core.wb_on = 0;
  first = core.next_rob_id[watch.thread];
  commit_cycle = cycle - first_offset;
  write_cycle = commit_cycle + VisibleWriteDelay;
  for (int d = first_offset; d <= last_offset; d++) begin
    visible_lookup_t lookup;
    if (d == 0) stage_commit(0, update.thread);
    lookup.presented = cycle;
    if (lend && d == 1) begin
      lookup.thread = update.thread;
      lookup.port = 0;
      lookup.lends_reads = 1;
      lookup.rob_id = stage_lookup(0, update.thread, update.domain, update.pc, 0);
      lookups.push_back(lookup);
    end else begin
      for (int p = 0; p < ports; p++) begin
        lookup.thread = watch.thread;
        lookup.port = p;
        lookup.lends_reads = 0;
        lookup.rob_id = stage_lookup(p, watch.thread, watch.domain, watch.pc, 0, p);
        lookups.push_back(lookup);
      end
    end
    issued = model.stat_issued[update.thread];
    @(cycle_end);
    if (model.stat_issued[update.thread] != issued) issues.push_back(cycle - 1);
  end
  wait_cycles(4);

  // Check that the update issued in c + 1, so that its line lands in c + 4
  test_check(issues.size() == 1 && issues[0] == commit_cycle + 1, $sformatf(
             "%s: update committed in cycle %0d issued %0d times in the window, first in cycle %0d, expected once in cycle %0d",
             what, commit_cycle, issues.size(), issues.size() > 0 ? issues[0] : -1,
             commit_cycle + 1));

  // Compare every response with the outcome of its cycle
  foreach (stages[k]) stages[k] = 0;
  foreach (lookups[i]) begin
    visible_outcome_t expected;
    longint lands;
    lands = write_cycle - lookups[i].presented;
    if (lookups[i].lends_reads) expected = held_outcome;
    else if (lands >= 2) expected = old_outcome;
    else if (lands == 1) expected = line_outcome;
    else expected = new_outcome;
    if (!ext_find_pair(lookups[i].thread, lookups[i].rob_id, pair) ||
        pair.cycle != lookups[i].presented) begin
      test_check(0, $sformatf("%s: no response to the port %0d lookup of cycle %0d", what,
                              lookups[i].port, lookups[i].presented));
      continue;
    end
    test_check(pair.rsp.valid && pair.rsp.vpq_valid && pair.rsp.reason == expected.reason &&
               pair.rsp.value == expected.value, $sformatf(
               "%s: port %0d lookup of cycle %0d (write in cycle %0d, %s) got %s, expected %s",
               what, lookups[i].port, lookups[i].presented, write_cycle,
               lookups[i].lends_reads ? "of the update's line" :
                   lands >= 0 && lands <= 3 ? $sformatf("in its C%0d", lands) : "outside C0 to C3",
               visible_rsp_text(pair.rsp), visible_text(expected)));
    if (!lookups[i].lends_reads && lands >= 0 && lands <= 2) stages[lands]++;
  end
  test_check(stages[0] == ports && stages[1] == ports && stages[2] == ports, $sformatf(
             "%s: the write landed in C0, C1 and C2 of %0d, %0d and %0d lookups, %0d each expected",
             what, stages[0], stages[1], stages[2], ports));

  // Free the window's entries without training
  core.forced_flush_valid[watch.thread] = 1;
  core.forced_flush[watch.thread] = '{valid: 1, rob_id: first};
  @(cycle_end);
  core.wb_on = 1;
  wait_cycles(4);
  $display("[%0d] %s: %s, thread %0d pc 0x%0h watched by %0d lookups a cycle, commit in cycle %0d, write in cycle %0d",
           cycle, test_name, what, update.thread, update.pc, ports, commit_cycle, write_cycle);
endtask

// Check that the model placed a line in the way worked out by the replacement rule
function automatic void visible_expect_way(visible_line_t line, int way, string what);
  int set;
  set = pc_set(line.pc);
  test_check(model.flop_valid[ViewTrain][set][way] &&
             model.flop_owner[ViewTrain][set][way] == line.thread &&
             model.words[ViewTrain][line.thread][set][way].tag == pc_tag(line.pc) &&
             model.words[ViewTrain][line.thread][set][way].domain == line.domain, $sformatf(
             "%s: thread %0d pc 0x%0h is not in way %0d of set %0d in the model", what, line.thread,
             line.pc, way, set));
endfunction

// Train a line with matching updates, each of which leaves it below the threshold
task automatic visible_train(visible_line_t line, bit [63:0] value, int count);
  hlv_reason_e reason;
  for (int k = 0; k < count; k++) begin
    train_load(line.thread, line.domain, line.pc, value, reason);
    test_check(reason == ReasonLowConf, $sformatf(
               "training: lookup %0d of thread %0d pc 0x%0h got %s, expected low confidence", k,
               line.thread, line.pc, reason_name(reason)));
  end
endtask

// Fill ways 0 and 1 of a set with lines of a thread, so that the next allocation takes way 2
task automatic visible_fill_half0(int thread, int set);
  hlv_reason_e reason;
  visible_line_t filler;
  for (int k = 0; k < 2; k++) begin
    filler = visible_line(thread, set, 20 + k);
    train_load(thread, filler.domain, filler.pc, 64'h0F00 + 64'(k), reason);
    test_check(reason == ReasonTagMiss, $sformatf("filler %0d of set %0d got %s", k, set,
                                                  reason_name(reason)));
  end
endtask

// Allocate a line, bring its value to the threshold and replace its value, each under a sweep
task automatic visible_line_rounds(visible_line_t line, int way, bit [63:0] value, int ports,
                                   bit profile, bit new_value);
  int threshold;
  threshold = visible_threshold(profile);

  // Allocate: missing up to w - 2, found from w - 1 at history 0 below the threshold
  visible_sweep("allocation", line, line, value, ports, visible_miss(), visible_low(),
                visible_low());
  visible_expect_way(line, way, "allocation");

  // Fill the history with ones, then count up to one below the threshold
  visible_train(line, value, VisibleHistorySteps + threshold - 1);
  test_check(model.counters[ViewTrain][line.thread][0][(1 << HistBits) - 1] == threshold - 1,
             $sformatf("training: model counter of history all ones at %0d, expected %0d",
                       model.counters[ViewTrain][line.thread][0][(1 << HistBits) - 1],
                       threshold - 1));

  // Reach the threshold with the counter written in w + 1: predicted from w
  visible_sweep("threshold", line, line, value, ports, visible_low(), visible_low(),
                visible_predicts(line, value));
  if (!new_value) return;

  // Replace the value: the new one enters slot 0 at history 0, whose counter is 1, so the line
  // stops predicting from w - 1
  visible_sweep("new value", line, line, value ^ 64'h00FF_0000, ports,
                visible_predicts(line, value), visible_low(), visible_low());
endtask

task automatic visible_start(bit sharing, bit profile);
  ext_monitor_start();
  ext_directed_core();
  start_block(sharing);
  set_mode(1, 0, profile, sharing);
  reg_write(KeyRegCaps, 32'h0000_0404);
  core.commit_on = 0;
endtask

// Check that lookups hit lines written in their C0 and C1
task automatic visible_finish(longint words[2]);
  $display("[%0d] %s: %s", cycle, test_name, model.summary());
  test_check(model.stat_fresh_words[0] > words[0] && model.stat_fresh_words[1] > words[1],
             $sformatf("the model saw %0d and %0d hits on words written in C0 and C1, some of each expected",
             model.stat_fresh_words[0] - words[0], model.stat_fresh_words[1] - words[1]));
endtask

// One lookup a cycle around an allocation, a threshold crossing and a new value, both threads. In
// shared mode thread 1's line sits in way 2, behind two lines of thread 0.
task automatic test_visible_update(bit sharing, bit profile);
  longint words[2];
  visible_start(sharing, profile);
  words = model.stat_fresh_words;
  for (int t = 0; t < NumThreads; t++) begin
    int set;
    set = t ? 99 : 66;
    if (sharing && t == 1) visible_fill_half0(0, set);
    visible_line_rounds(visible_line(t, set, 1), 2 * t, 64'h5100_0000 + 64'(t), 1,
                        profile, 1);
  end
  visible_finish(words);
endtask

// Three identical lookups a cycle around the same updates. In shared mode thread 0's line sits in
// way 2, behind two lines of thread 1.
task automatic test_visible_three_lookups(bit sharing, bit profile);
  longint words[2];
  visible_start(sharing, profile);
  words = model.stat_fresh_words;
  for (int t = 0; t < NumThreads; t++) begin
    int set;
    set = t ? 115 : 82;
    if (sharing && t == 0) visible_fill_half0(1, set);
    visible_line_rounds(visible_line(t, set, 1), sharing ? 2 * (1 - t) : 2 * t,
                        64'h5300_0000 + 64'(t), 3, profile, 1);
  end
  visible_finish(words);
endtask

// Writes to other lines of the same bank beside lookups of a predicted line: the neighbouring set
// of the bank, the other way of the line's half, and a line in the other half of the set (the
// thread's own in shared mode, the other thread's in partitioned mode)
task automatic test_visible_other_line(bit sharing, bit profile);
  longint words[2];
  visible_start(sharing, profile);
  words = model.stat_fresh_words;
  for (int t = 0; t < NumThreads; t++) begin
    int set;
    bit [63:0] base;
    visible_line_t line;
    visible_line_t neighbour;
    visible_line_t beside;
    visible_line_t across;
    visible_outcome_t held;
    int first_way;
    set = t ? 101 : 68;
    first_way = sharing ? 0 : 2 * t;
    base = 64'h5200_0000 + 64'(t << 8);
    line = visible_line(t, set, 1);
    neighbour = visible_line(t, set + 8, 1);
    beside = visible_line(t, set, 2);
    across = visible_line(sharing ? t : 1 - t, set, 3);
    held = visible_predicts(line, base);

    // Train the line to a prediction in the first way of the thread's half
    visible_line_rounds(line, first_way, base, 1, profile, 0);

    // Allocate the same way, domain and tag in the neighbouring set, then train it beside the line
    visible_sweep("neighbouring set allocation", neighbour, neighbour, base + 1, 1, visible_miss(),
                  visible_low(), visible_low());
    visible_expect_way(neighbour, first_way, "neighbouring set allocation");
    visible_sweep("neighbouring set update beside the line", line, neighbour, base + 1, 1, held,
                  held, held);

    // Allocate the other way of the line's half beside it
    visible_sweep("same half allocation beside the line", line, beside, base + 2, 1, held, held,
                  held);
    visible_expect_way(beside, first_way + 1, "same half allocation");

    // Allocate a line in the other half, then update it beside the line and the line beside it
    visible_sweep("other half allocation", across, across, base + 3, 1, visible_miss(),
                  visible_low(), visible_low());
    visible_expect_way(across, sharing ? 2 : 2 * (1 - t), "other half allocation");
    visible_sweep("other half update beside the line", line, across, base + 3, 1, held, held, held);
    visible_sweep("line update beside the other half", across, line, base, 1, visible_low(),
                  visible_low(), visible_low());
  end
  visible_finish(words);
endtask

task automatic run_visible_test(string name, output bit found);
  found = 1;
  case (name)
    "visible_update_partitioned": test_visible_update(0, 0);
    "visible_update_shared": test_visible_update(1, 1);
    "visible_three_lookups_partitioned": test_visible_three_lookups(0, 1);
    "visible_three_lookups_shared": test_visible_three_lookups(1, 0);
    "visible_other_line_partitioned": test_visible_other_line(0, 0);
    "visible_other_line_shared": test_visible_other_line(1, 1);
    default: found = 0;
  endcase
endtask
