// Top-level tests

function automatic void test_check(bit condition, string text);
  if (!condition) begin
    test_failures++;
    if (sb.first_error == "") sb.first_error = text;
    $display("ERROR cycle %0d: %s", cycle, text);
  end
endfunction

// Two programs of loads, one per thread, in separate address ranges
task automatic standard_programs(int loads);
  core.make_program(0, 64'h0000_0000_8000_1000, loads, 40, 20, 20);
  core.make_program(1, 64'h0000_0004_2000_3000, loads, 40, 20, 20);
endtask

task automatic start_block(bit sharing);
  wait_cycles(2);
  set_mode(1, 0, 1, 0);
  wait_sweep();
  if (sharing) begin
    set_mode(1, 0, 1, 1);
    wait_sharing_effective(1);
  end
endtask

// Registers: reset values, access types and errors
task automatic register_checks();
  bit [31:0] data;
  bit error;
  int bad_addresses[$] = '{'h018, 'h01C, 'h038, 'h040, 'h0FC, 'h198, 'h1FC, 'h298, 'h300, 'hFFC};
  reg_read(KeyRegId, data);
  test_check(data == reg_key(KeyIdValue), $sformatf(
             "ID 0x%08h, header says 0x%08h", data, reg_key(KeyIdValue)));
  reg_read(KeyRegCaps, data);
  test_check(data == reg_key(KeyCapsReset), $sformatf("CAPS reset 0x%08h", data));
  reg_read(KeyRegWalkMaskLo, data);
  reg_read(KeyRegWalkMaskHi, data);
  reg_read(KeyRegPendMaskLo, data);
  reg_read(KeyRegPendMaskHi, data);
  reg_read(KeyRegOcc0, data);
  reg_read(KeyRegOcc1, data);
  reg_read(KeyRegInval, data);
  test_check(data == 0, "INVAL reads nonzero");
  reg_read(KeyRegClear, data);
  test_check(data == 0, "CLEAR reads nonzero");

  // Byte strobes and the cap clamp
  apb_write(reg_key(KeyRegCaps), 32'h0000_0703, error, 4'b0010);
  reg_read(KeyRegCaps, data);
  test_check(data == 32'h0000_0402, $sformatf("CAPS after a byte-1 write of 7: 0x%08h", data));
  apb_write(reg_key(KeyRegCaps), 32'h0000_0006, error, 4'b0001);
  reg_read(KeyRegCaps, data);
  test_check(data == 32'h0000_0404, $sformatf("CAPS after a byte-0 write of 6: 0x%08h", data));
  reg_write(KeyRegCaps, reg_key(KeyCapsReset));

  // Errors: unmapped, misaligned, read-only, unprivileged
  foreach (bad_addresses[i]) begin
    apb_read(bad_addresses[i], data, error);
    test_check(error, $sformatf("no PSLVERR on read of unmapped 0x%03h", bad_addresses[i]));
    apb_write(bad_addresses[i], 32'hFFFF_FFFF, error);
    test_check(error, $sformatf("no PSLVERR on write of unmapped 0x%03h", bad_addresses[i]));
  end
  apb_read(reg_key(KeyRegCtrl) + 1, data, error);
  test_check(error, "no PSLVERR on misaligned read");
  apb_write(reg_key(KeyRegCaps) + 2, 32'h0, error);
  test_check(error, "no PSLVERR on misaligned write");
  apb_write(reg_key(KeyRegId), 32'h0, error);
  test_check(error, "no PSLVERR on write of ID");
  apb_write(reg_key(KeyRegStatus), 32'h0, error);
  test_check(error, "no PSLVERR on write of STATUS");
  apb_write(reg_key(KeyRegOcc0), 32'h0, error);
  test_check(error, "no PSLVERR on write of OCC0");
  apb_write(hlv_regs_counter_offset(1, counter_key_index(CntLookups), 0), 32'h0, error);
  test_check(error, "no PSLVERR on write of a counter");
  apb_read(reg_key(KeyRegId), data, error, 3'b000);
  test_check(error, "no PSLVERR on unprivileged read");
  apb_write(reg_key(KeyRegCaps), 32'h0000_0101, error, 4'hF, 3'b010);
  test_check(error, "no PSLVERR on unprivileged write");
  reg_read(KeyRegCaps, data);
  test_check(data == reg_key(KeyCapsReset), "unprivileged write changed CAPS");
endtask

task automatic test_smoke();
  bit [31:0] data;
  test_check(hlv_regs_num_keys() == int'(NumKeys), "register key table size differs");

  // Lookups from the first ready cycle: off, then initializing once enabled
  core.make_program(0, 64'h0000_0000_0040_0100, 4, 100, 0, 0);
  core.thread_percent = '{100, 0};
  core.lookup_percent = 50;
  reg_read(KeyRegId, data);
  reg_read(KeyRegCtrl, data);
  test_check(data == reg_key(KeyCtrlReset), $sformatf("CTRL reset 0x%08h", data));
  reg_read(KeyRegStatus, data);
  test_check((data & reg_key(KeyStatusInitBusy)) != 0, "STATUS.INIT_BUSY clear during the sweep");
  wait_cycles(20);
  set_mode(1, 0, 1, 0);
  wait_sweep();
  reg_read(KeyRegStatus, data);
  test_check(data == 0, $sformatf("STATUS 0x%08h after the sweep", data));
  $display("[%0d] smoke: sweep done, training four constant loads", cycle);

  // A few loads trained and predicted
  core.lookup_percent = 30;
  wait_cycles(1500);
  $display("[%0d] smoke: %0d predictions seen", cycle, core.predicted_seen[0]);
  test_check(core.predicted_seen[0] > 0,
             "no load was predicted after 1500 cycles of constant values");
  register_checks();
endtask

// Read the queue-full and training counters of both threads under traffic
bit counter_watch_on;

task automatic watch_counters();
  bit [31:0] data;
  bit error;
  counter_watch_on = 1;
  fork
    while (counter_watch_on) begin
      for (int t = 0; t < NumThreads; t++)
      foreach (watched_counters[i])
      apb_read(hlv_regs_counter_offset(t, counter_key_index(watched_counters[i]), 0), data, error);
      wait_cycles(5);
    end
  join_none
endtask

int watched_counters[4] = '{CntDropQueueFull, CntTrained, CntDropSuppressed, CntRsnBase + 5};

task automatic run_random(bit sharing, int cycles, bit reset_midway);
  standard_programs(24);
  core.lookup_percent = 100;
  core.wb_again_percent = 2;
  core.flush_percent = 1;
  core.domain_pool[0] = '{0, 3};
  core.domain_pool[1] = '{1, 3};
  core.domain_change_percent = 1;
  start_block(sharing);
  watch_counters();
  for (int part = 0; part < 4; part++) begin
    wait_cycles(cycles / 4);
    $display("[%0d] %s: part %0d of 4, lookups t0 %0d t1 %0d, predictions t0 %0d t1 %0d", cycle,
             test_name, part + 1, core.lookups_sent[0], core.lookups_sent[1],
             core.predicted_seen[0], core.predicted_seen[1]);
    if (reset_midway && part == 1) begin
      $display("[%0d] %s: reset under traffic", cycle, test_name);
      counter_watch_on = 0;
      reset_block(3);
      start_block(sharing);
      watch_counters();
    end
  end
  counter_watch_on = 0;
  $display("[%0d] %s: %s", cycle, test_name, model.summary());
  test_check(model.stat_table_checks[0] > 1000 && model.stat_table_checks[1] > 1000,
             "fewer than 1000 table outcomes of a thread were compared");
endtask

// Three same-thread lookups every cycle while the thread trains
task automatic test_f3();
  longint trained_start;
  longint trained_end;
  longint committed_start;
  longint committed_end;
  longint start_cycle;
  core.make_program(0, 64'h0000_0000_9000_0000, 48, 60, 20, 10);
  core.thread_percent = '{100, 0};
  core.lookup_percent = 100;
  core.flush_percent = 0;
  core.wb_percent = 100;
  core.commit_percent = 100;
  start_block(0);
  wait_cycles(300);
  counter_read(0, CntTrained, trained_start);
  counter_read(0, CntCommitted, committed_start);
  start_cycle = cycle;
  wait_cycles(3000);
  counter_read(0, CntTrained, trained_end);
  counter_read(0, CntCommitted, committed_end);
  $display(
      "[%0d] f3: thread 0 trained %0d updates and committed %0d loads in %0d cycles: %0.3f training writes per cycle, %0.3f commits per cycle",
      cycle, trained_end - trained_start, committed_end - committed_start, cycle - start_cycle,
      real'(trained_end - trained_start) / real'(cycle - start_cycle),
      real'(committed_end - committed_start) / real'(cycle - start_cycle));
endtask

// Both threads look up one PC in one cycle in shared mode
task automatic test_f4();
  bit [63:0] pc;
  bit [63:0] value[NumThreads];
  pc = 64'h0000_0000_0070_0a24;
  value[0] = 64'h0123_4567_89ab_cdef;
  value[1] = 64'hfedc_ba98_7654_3210;
  core.add_load(0, pc, PatternConstant, value[0], 0, 0);
  core.add_load(1, pc, PatternConstant, value[1], 0, 0);
  core.domain[0] = 5;
  core.domain[1] = 5;
  core.flush_percent = 0;
  core.wb_percent = 100;
  core.commit_percent = 100;
  core.gap_percent = 0;
  start_block(1);

  // Each thread allocates its line alone, so the way order is known
  core.lookup_percent = 30;
  core.thread_percent = '{100, 0};
  wait_cycles(60);
  core.lookups_on = 0;
  wait_cycles(WriteMax + 40);
  core.lookups_on = 1;
  core.thread_percent = '{0, 100};
  wait_cycles(60);
  core.lookups_on = 0;
  wait_cycles(WriteMax + 40);
  $display("[%0d] f4: both lines allocated, both threads now look up pc 0x%0h in every cycle",
           cycle, pc);

  // Same PC, same cycle: port 0 thread 0, port 1 thread 1, port 2 alternating
  for (int i = 0; i < 1500; i++) begin
    for (int p = 0; p < NumLookupPorts; p++) begin
      int t;
      t = p < 2 ? p : i % 2;
      if (core.inflight(t) >= 60) continue;
      core.forced_lookup_valid[p] = 1;
      core.forced_lookup[p] = '{
          valid: 1,
          thread: t[0],
          domain: 5,
          pc: pc,
          rob_id: core.next_rob_id[t] + (p == 2 ? 1 : 0)
      };
      core.forced_value[t] = value[t];
    end
    @(cycle_end);
  end
  core.lookups_on = 0;
  $display("[%0d] f4: predictions t0 %0d t1 %0d", cycle, core.predicted_seen[0],
           core.predicted_seen[1]);
  test_check(core.predicted_seen[0] > 0 && core.predicted_seen[1] > 0,
             "f4: a thread was never predicted");
  test_check(core.wrong_value_seen[0] == 0 && core.wrong_value_seen[1] == 0, $sformatf(
             "f4: predictions of the other thread's value: t0 %0d t1 %0d",
             core.wrong_value_seen[0],
             core.wrong_value_seen[1]
             ));
endtask

// Reset with predicted loads in flight
task automatic test_f9();
  bit [31:0] data;
  bit error;
  tb_rob_entry_t victim;
  bit found;
  int thread;
  core.make_program(0, 64'h0000_0000_8000_1000, 6, 100, 0, 0);
  core.make_program(1, 64'h0000_0004_2000_3000, 6, 100, 0, 0);
  core.lookup_percent = 60;
  core.consume_percent = 100;
  core.flush_percent = 0;
  core.wb_percent = 10;
  start_block(0);
  wait_cycles(2500);
  $display("[%0d] f9: predictions t0 %0d t1 %0d", cycle, core.predicted_seen[0],
           core.predicted_seen[1]);
  test_check(core.predicted_seen[0] + core.predicted_seen[1] > 0,
             "f9: no prediction before the reset");

  // Find a predicted load that has not written back
  found = 0;
  for (int t = 0; t < NumThreads && !found; t++)
    foreach (core.rob[t][i])
      if (!found && core.rob[t][i].predicted && core.rob[t][i].wb_count == 0) begin
        victim = core.rob[t][i];
        thread = t;
        found  = 1;
      end
  test_check(found, "f9: no predicted load in flight at the reset");
  core.wb_percent = 0;
  $display("[%0d] f9: reset with predicted loads in flight", cycle);
  reset_block(4);

  // First ready cycle: a lookup, a stale consumed writeback, a stale commit, an APB read
  core.forced_lookup_valid[0] = 1;
  core.forced_lookup[0] = '{
      valid: 1,
      thread: 0,
      domain: 0,
      pc: 64'h0000_0000_8000_1000,
      rob_id: core.next_rob_id[0]
  };
  if (found) begin
    core.forced_wb_valid[0] = 1;
    core.forced_wb[0] = '{
        valid: 1,
        thread: thread[0],
        vpq_idx: victim.vpq_idx,
        rob_id: victim.rob_id,
        consumed: 1,
        value: ~victim.pred_value
    };
    core.forced_commit_valid[0] = 1;
    core.forced_commit[0] = '{
        valid: 1,
        thread: thread[0],
        vpq_idx: victim.vpq_idx,
        rob_id: victim.rob_id
    };
  end
  apb_read(reg_key(KeyRegId), data, error);
  test_check(!error && data == reg_key(KeyIdValue), "f9: APB read in the first cycle after reset");
  wait_cycles(2);
  test_check(!found || model.events_now(thread, CntDropProtocol) >= 2,
             "f9: stale writeback and commit not counted as protocol errors by the model");

  // Loads of before the reset write back and commit into an empty queue
  core.wb_percent = 60;
  wait_cycles(300);
  $display("[%0d] f9: mispredict reports seen t0 %0d t1 %0d", cycle, core.mispredicts_seen[0],
           core.mispredicts_seen[1]);
  start_block(0);
  wait_cycles(500);
endtask

// A one-load loop that commits every cycle, then a reallocation under a lookup
task automatic test_f11();
  longint value[NumCounters];
  longint committed_start;
  longint lookups_at_confidence;
  longint predictions_at_confidence;
  longint window_start;
  bit confident;
  bit [63:0] hot_pc;
  hot_pc = 64'h0000_0000_0001_2344;
  core.add_load(0, hot_pc, PatternConstant, 64'h5555_aaaa_0000_1111, 0, 0);
  core.thread_percent = '{100, 0};
  core.gap_percent = 0;
  core.flush_percent = 0;
  core.wb_percent = 100;
  core.commit_percent = 100;
  core.port_mask = 3'b001;
  core.commit_width = 1;
  core.lookup_percent = 100;
  start_block(0);

  // Run the loop and note when the load first predicts
  committed_start = core.commits_sent;
  window_start = cycle;
  confident = 0;
  repeat (2000) begin
    @(cycle_end);
    if (!confident && core.predicted_seen[0] > 0) begin
      confident = 1;
      lookups_at_confidence = model.events_now(0, CntLookups);
      predictions_at_confidence = model.events_now(0, CntPredictions);
    end
  end
  $display("[%0d] f11: hot load committed %0d times in %0d cycles, predicted %0d of %0d lookups",
           cycle, core.commits_sent - committed_start, cycle - window_start,
           core.predicted_seen[0], core.lookups_sent[0]);
  test_check(core.commits_sent - committed_start >= (cycle - window_start) * 9 / 10,
             "f11: the hot load did not commit in at least 90% of the cycles");
  test_check(confident, "f11: the hot load was never predicted");
  test_check(
      confident && model.events_now(0, CntLookups) - lookups_at_confidence ==
             model.events_now(0, CntPredictions) - predictions_at_confidence,
      $sformatf(
      "f11: %0d lookups of the hot load went unpredicted after it was first predicted",
      (model.events_now(0, CntLookups) - lookups_at_confidence) -
                       (model.events_now(0, CntPredictions) - predictions_at_confidence)
      ));
  $display(
      "[%0d] f11: %0d table outcomes compared, %0d updates shared a lookup's reads, %0d followed the one before",
      cycle, model.stat_table_checks[0], model.stat_shared_reads[0], model.stat_follows[0]);
  test_check(model.stat_shared_reads[0] + model.stat_follows[0] > 1000,
             "f11: the hot load's updates did not train without a read port of their own");

  // Every update written: read the counters once training has drained
  drain();
  foreach (value[i]) counter_read(0, i, value[i]);
  $display(
      "[%0d] f11: committed %0d, trained %0d, drops queue full %0d stale %0d suppressed %0d protocol %0d, refusals %0d",
      cycle, value[CntCommitted], value[CntTrained], value[CntDropQueueFull], value[CntDropStale],
      value[CntDropSuppressed], value[CntDropProtocol], value[CntRefusals]);
  test_check(value[CntTrained] == value[CntCommitted] && value[CntCommitted] > 0,
             "f11: TRAINED differs from COMMITTED");
  test_check(
      value[CntDropQueueFull] + value[CntDropStale] + value[CntDropSuppressed] +
             value[CntDropProtocol] + value[CntRefusals] == 0,
      "f11: the hot load lost training updates");
  core.port_mask = '1;
  core.commit_width = NumCommitPorts;
  f11_reallocation();
endtask

// Shared mode: thread 1 reallocates the way under thread 0's lookups of every cycle
task automatic f11_reallocation();
  bit [63:0] base;
  bit [63:0] victim_pc;
  bit [63:0] thread1_pc;
  bit [7:0] set;
  int victim;
  int first_miss;
  int last_hit;
  int responses;
  int outcome[$];
  bit [RobIdBits-1:0] first_rob_id;
  tb_rob_entry_t load;
  base = 64'h0000_0000_0000_0300;
  set  = pc_set(base);
  set_mode(1, 0, 1, 1);
  wait_sharing_effective(1);
  reg_write(KeyRegCaps, 32'h0000_0404);

  // Thread 0 fills all four ways of one set
  core.loads[0].delete();
  for (int i = 0; i < NumWays; i++)
    core.add_load(0, base + (64'(i + 1) << 20), PatternConstant, 64'h1000 + i, 0, 0);
  core.thread_percent = '{100, 0};
  core.port_mask = 3'b001;
  core.lookups_on = 1;
  core.lookup_percent = 25;
  wait_cycles(1200);
  core.lookups_on = 0;
  drain();

  // Victim of thread 1's allocation by the replacement rule
  victim = -1;
  for (int w = 0; w < NumWays && victim < 0; w++) if (!model.flop_valid[ViewTrain][set][w]) victim = w;
  for (int w = 0; w < NumWays && victim < 0; w++) if (!model.nru[set][w]) victim = w;
  if (victim < 0) victim = 0;
  victim_pc = 0;
  foreach (core.loads[0][i])
    if (model.flop_valid[ViewTrain][set][victim] && model.flop_owner[ViewTrain][set][victim] == 0 &&
        pc_tag(core.loads[0][i].pc) == model.words[ViewTrain][0][set][victim].tag)
      victim_pc = core.loads[0][i].pc;
  test_check(victim_pc != 0, $sformatf(
             "f11: way %0d of set %0d holds none of thread 0's lines", victim, set));
  thread1_pc = base + (64'h9 << 20);
  $display("[%0d] f11: thread 0 holds set %0d, thread 1 will reallocate way %0d (pc 0x%0h)", cycle,
           set, victim, victim_pc);

  // Thread 1 misses once, writes back and commits by hand; thread 0 looks up every cycle and
  // never commits, so only thread 1 trains the set
  core.wb_on = 0;
  core.commit_on = 0;
  core.forced_value[0] = 64'h1000 + victim;
  core.forced_value[1] = 64'h7777;
  first_rob_id = core.next_rob_id[0];
  for (int i = 0; i < 30; i++) begin
    core.forced_lookup_valid[1] = 1;
    core.forced_lookup[1] = '{
        valid: 1,
        thread: 0,
        domain: 0,
        pc: victim_pc,
        rob_id: core.next_rob_id[0]
    };
    if (i == 0) begin
      core.forced_lookup_valid[0] = 1;
      core.forced_lookup[0] = '{
          valid: 1,
          thread: 1,
          domain: 1,
          pc: thread1_pc,
          rob_id: core.next_rob_id[1]
      };
      core.domain[1] = 1;
    end
    if (i == 4 || i == 5) begin
      load = core.rob[1][$];
      test_check(load.has_entry, "f11: thread 1's lookup got no VPQ entry");
      if (i == 4) begin
        core.forced_wb_valid[0] = 1;
        core.forced_wb[0] = '{
            valid: 1,
            thread: 1,
            vpq_idx: load.vpq_idx,
            rob_id: load.rob_id,
            consumed: 0,
            value: domain_value(1, 64'h7777)
        };
      end else begin
        core.forced_commit_valid[0] = 1;
        core.forced_commit[0] = '{
            valid: 1,
            thread: 1,
            vpq_idx: load.vpq_idx,
            rob_id: load.rob_id
        };
      end
    end
    @(cycle_end);
    if (i >= 3) outcome.push_back(last_out.rsp[1].valid ? int'(last_out.rsp[1].reason) : -1);
  end
  repeat (3) begin
    @(cycle_end);
    outcome.push_back(last_out.rsp[1].valid ? int'(last_out.rsp[1].reason) : -1);
  end

  // Hits up to the write, misses after it, with a lookup in every cycle
  last_hit   = -1;
  first_miss = -1;
  responses  = 0;
  foreach (outcome[i]) begin
    if (outcome[i] >= 0) responses++;
    if (outcome[i] inside {int'(ReasonPredicted), int'(ReasonLowConf)}) last_hit = i;
    if (outcome[i] == int'(ReasonTagMiss) && first_miss < 0) first_miss = i;
  end
  $display(
      "[%0d] f11: %0d responses of thread 0, last hit %0d, first miss %0d (cycles after the first)",
      cycle, responses, last_hit, first_miss);
  test_check(responses == outcome.size(), "f11: thread 0 missed a response in the window");
  test_check(last_hit >= 0 && first_miss == last_hit + 1,
             "f11: thread 0's lookups did not go from hit to miss exactly once");

  // Free thread 0's entries without training
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: first_rob_id};
  @(cycle_end);
  core.wb_on = 1;
  core.commit_on = 1;
endtask

task automatic test_flush_writeback_same_cycle();
  standard_programs(16);
  core.flush_percent = 6;
  core.flush_in_wb_cycle = 1;
  core.wb_percent = 80;
  start_block(0);
  wait_cycles(4000);
  $display("[%0d] flush_writeback_same_cycle: %0d flushes", cycle, core.flushes_sent);
endtask

// Thread 0 with a full window of 256 instructions, ROB ids 0x000 to 0x0FF. Its 32 loads hold
// every VPQ entry of the thread, the oldest and the youngest among them.
localparam int WindowLoads = 32;
localparam int WindowSize = 256;

function automatic bit [RobIdBits-1:0] window_load_id(int load);
  if (load == WindowLoads - 1) return RobIdBits'(WindowSize - 1);
  return RobIdBits'(8 * load);
endfunction

// One set per load, all in bank 0
function automatic bit [63:0] window_pc(int load);
  return 64'h0000_0000_4000_0000 + (64'(load) << 4);
endfunction

function automatic bit [63:0] window_value(int load);
  return 64'h5a5a_0000_0000_0000 + 64'(load) * 64'h0001_0000_0001;
endfunction

// Position of a load in the ROB model of thread 0
function automatic int window_find(bit [RobIdBits-1:0] rob_id);
  foreach (core.rob[0][i]) if (core.rob[0][i].is_load && core.rob[0][i].rob_id == rob_id) return i;
  return -1;
endfunction

// Rename the instructions ahead of a load, which send no lookup
function automatic void window_rename_to(bit [RobIdBits-1:0] rob_id);
  tb_rob_entry_t entry;
  while (core.next_rob_id[0] != rob_id) begin
    entry = '{default: 0};
    entry.rob_id = core.next_rob_id[0];
    entry.wb_cycle = -1;
    core.rob[0].push_back(entry);
    core.next_rob_id[0]++;
  end
endfunction

function automatic void window_expect(hlv_lookup_rsp_t rsp, hlv_reason_e reason, bit entry,
                                      string what);
  string got;
  got = rsp.valid ? reason_name(rsp.reason) : "no response";
  test_check(rsp.valid && rsp.reason == reason && rsp.vpq_valid == entry, $sformatf(
             "flush window: %s got %s with entry %0d, expected %s with entry %0d", what, got,
             rsp.vpq_valid, reason_name(reason), entry));
endfunction

// Present one lookup of thread 0 on port 0 and take its response three cycles later
task automatic window_lookup(bit [RobIdBits-1:0] rob_id, bit [63:0] pc, bit [63:0] value,
                             output hlv_lookup_rsp_t rsp);
  core.forced_value[0] = value;
  core.forced_lookup_valid[0] = 1;
  core.forced_lookup[0] = '{valid: 1, thread: 0, domain: 0, pc: pc, rob_id: rob_id};
  wait_cycles(4);
  rsp = last_out.rsp[0];
endtask

// Write back a load of the window with its own value, not consumed
task automatic window_writeback(bit [RobIdBits-1:0] rob_id);
  int i;
  i = window_find(rob_id);
  test_check(i >= 0 && core.rob[0][i].has_entry, $sformatf(
             "flush window: load 0x%03h holds no VPQ entry at its writeback", rob_id));
  if (i < 0) return;
  core.forced_wb_valid[0] = 1;
  core.forced_wb[0] = '{
      valid: 1,
      thread: 0,
      vpq_idx: core.rob[0][i].vpq_idx,
      rob_id: rob_id,
      consumed: 0,
      value: core.rob[0][i].value
  };
  core.rob[0][i].wb_count++;
  core.rob[0][i].wb_cycle = cycle;
  @(cycle_end);
endtask

// Place the commit of a load on a port and retire the ROB model through it
function automatic void window_commit(int port, bit [RobIdBits-1:0] rob_id);
  int i;
  i = window_find(rob_id);
  test_check(i >= 0, $sformatf("flush window: load 0x%03h is not in the ROB at its commit",
                               rob_id));
  if (i < 0) return;
  core.forced_commit_valid[port] = 1;
  core.forced_commit[port] = '{
      valid: 1,
      thread: 0,
      vpq_idx: core.rob[0][i].vpq_idx,
      rob_id: rob_id
  };
  repeat (i + 1) void'(core.rob[0].pop_front());
endfunction

task automatic window_flush(bit [RobIdBits-1:0] rob_id);
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: rob_id};
  @(cycle_end);
endtask

task automatic window_expect_counter(int index, longint expected, string name);
  longint value;
  counter_read(0, index, value);
  test_check(value == expected, $sformatf(
             "flush window: %s of thread 0 is %0d, expected %0d", name, value, expected));
endtask

task automatic test_flush_one_past_full_window();
  hlv_lookup_rsp_t rsp;
  bit [RobIdBits-1:0] rob_id;
  bit [RobIdBits-1:0] youngest;
  bit [VpqIdxBits-1:0] youngest_idx;
  bit [VpqPerThreadTb-1:0] given;
  bit [31:0] occupancy;
  longint model_protocol;
  longint model_committed;
  core.lookups_on = 0;
  core.wb_on = 0;
  core.commit_on = 0;
  core.flush_percent = 0;
  start_block(0);

  // Fill the window from ROB id 0x000 with the table empty, so every lookup misses
  core.next_rob_id[0] = 0;
  given = '0;
  for (int load = 0; load < WindowLoads; load++) begin
    rob_id = window_load_id(load);
    window_rename_to(rob_id);
    window_lookup(rob_id, window_pc(load), window_value(load), rsp);
    window_expect(rsp, ReasonTagMiss, 1, $sformatf("lookup of 0x%03h", rob_id));
    test_check(rsp.vpq_idx < VpqPerThreadTb && !given[rsp.vpq_idx[4:0]], $sformatf(
               "flush window: 0x%03h got entry %0d, not a free one of thread 0", rob_id,
               rsp.vpq_idx));
    given[rsp.vpq_idx[4:0]] = 1;
  end
  test_check(core.inflight(0) == WindowSize, $sformatf(
             "flush window: %0d instructions in flight, expected %0d", core.inflight(0),
             WindowSize));
  for (int load = 0; load < WindowLoads; load++) window_writeback(window_load_id(load));
  wait_cycles(2);
  $display("[%0d] flush_one_past_full_window: ids 0x000 to 0x0ff in flight, %0d loads", cycle,
           WindowLoads);

  // Flush from the youngest: only 0x0ff goes, and its refetch gets the one entry freed
  youngest = window_load_id(WindowLoads - 1);
  youngest_idx = core.rob[0][$].vpq_idx;
  window_flush(youngest);
  window_lookup(youngest, window_pc(WindowLoads - 1), window_value(WindowLoads - 1), rsp);
  window_expect(rsp, ReasonTagMiss, 1, "refetch of 0x0ff after the flush from 0x0ff");
  test_check(rsp.vpq_idx == youngest_idx, $sformatf(
             "flush window: refetch of 0x0ff got entry %0d, expected %0d that the flush freed",
             rsp.vpq_idx, youngest_idx));
  window_writeback(youngest);
  $display("[%0d] flush_one_past_full_window: flush from 0x0ff freed entry %0d only", cycle,
           youngest_idx);

  // Flush from one past the youngest: 0x000 has 0x100's index and is older, so nothing goes
  test_check(core.inflight(0) == WindowSize, "flush window: window not full at the flush");
  window_flush(9'h100);
  test_check(model.used[0] == WindowLoads, $sformatf(
             "flush window: model holds %0d entries of thread 0 after the flush from 0x100",
             model.used[0]));
  $display("[%0d] flush_one_past_full_window: flushed from 0x100, committing from 0x000", cycle);

  // Commit every load two per cycle, 0x000 in the cycle after the flush
  for (int load = 0; load < WindowLoads; load += 2) begin
    window_commit(0, window_load_id(load));
    window_commit(1, window_load_id(load + 1));
    @(cycle_end);
  end
  wait_cycles(4);
  model_protocol  = model.events_now(0, CntDropProtocol);
  model_committed = model.events_now(0, CntCommitted);
  test_check(model_protocol == 0 && model_committed == WindowLoads, $sformatf(
             "flush window: model counts %0d protocol errors and %0d commits", model_protocol,
             model_committed));
  window_expect_counter(CntDropProtocol, 0, "DROP_PROTOCOL");
  window_expect_counter(CntCommitted, WindowLoads, "COMMITTED");

  // Wait for training: each load allocates a line in its own set
  wait_cycles(WriteMax + 4);
  test_check(model.training_idle(), "flush window: training still in flight");
  window_expect_counter(CntTrained, WindowLoads, "TRAINED");
  window_expect_counter(CntAllocations, WindowLoads, "ALLOCATIONS");
  window_expect_counter(CntDropQueueFull, 0, "DROP_QUEUE_FULL");
  window_expect_counter(CntDropStale, 0, "DROP_STALE");
  reg_read(KeyRegOcc0, occupancy);
  test_check(occupancy == WindowLoads, $sformatf(
             "flush window: OCC0 is %0d, expected %0d", occupancy, WindowLoads));
  $display("[%0d] flush_one_past_full_window: %0d loads committed and trained", cycle, WindowLoads);

  // Look every load up again: each finds its line, and the 32 entries are free once more
  for (int load = 0; load < WindowLoads; load++) begin
    rob_id = core.next_rob_id[0];
    window_lookup(rob_id, window_pc(load), window_value(load), rsp);
    window_expect(rsp, ReasonLowConf, 1, $sformatf("lookup of the line of load %0d", load));
  end
  window_lookup(core.next_rob_id[0], window_pc(0), window_value(0), rsp);
  window_expect(rsp, ReasonNoVpq, 0, "lookup 33 after the commits");
  window_flush(9'h100);
  core.wb_on = 1;
  core.commit_on = 1;
endtask

task automatic test_protocol_errors();
  standard_programs(16);
  core.bad_wb_percent = 4;
  core.bad_commit_percent = 3;
  core.early_commit_percent = 3;
  core.consume_unpredicted_percent = 3;
  core.wb_again_percent = 5;
  start_block(0);
  wait_cycles(4000);
  $display("[%0d] protocol_errors: protocol errors t0 %0d t1 %0d", cycle,
           model.events_now(0, CntDropProtocol), model.events_now(1, CntDropProtocol));
endtask

task automatic run_test(string name);
  if ($test$plusargs("watch_counters")) watch_counters();
  case (name)
    "smoke": test_smoke();
    "random_partitioned": run_random(0, 8000, 1);
    "random_shared": run_random(1, 8000, 1);
    "f3_same_thread_three_lookups": test_f3();
    "f4_same_pc_both_threads_shared": test_f4();
    "f9_reset_in_flight": test_f9();
    "f11_hot_line": test_f11();
    "flush_writeback_same_cycle": test_flush_writeback_same_cycle();
    "flush_one_past_full_window": test_flush_one_past_full_window();
    "protocol_errors": test_protocol_errors();
    default: begin
      bit found;
      run_ctx_test(name, found);
      if (!found) run_train_test(name, found);
      if (!found) run_lookup_test(name, found);
      if (!found) run_order_test(name, found);
      if (!found) run_reads_test(name, found);
      if (!found) run_nru_test(name, found);
      if (!found) run_visible_test(name, found);
      if (!found) run_reset_test(name, found);
      if (!found) run_wb_tie_test(name, found);
      if (found) return;
      test_check(0, $sformatf("unknown test %s", name));
      finish_test();
    end
  endcase
endtask
