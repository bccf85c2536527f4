// Context unit tests

`include "hlv_model_ext.svh"

// Common steps of the directed tests

function automatic bit [31:0] ctrl_value(bit enable, bit last_value, bit profile, bit sharing);
  bit [31:0] value;
  value = 0;
  if (enable) value |= reg_key(KeyCtrlEnable);
  if (last_value) value |= reg_key(KeyCtrlLastValue);
  if (profile) value |= reg_key(KeyCtrlProfile);
  if (sharing) value |= reg_key(KeyCtrlSharing);
  return value;
endfunction

task automatic ext_set_mode(bit enable, bit last_value, bit profile, bit sharing);
  set_mode(enable, last_value, profile, sharing);
endtask

task automatic ext_counter(int thread, int index, output longint value);
  counter_read(thread, index, value);
endtask

// Directed lookup on one port in the next cycle
task automatic ext_lookup(int thread, bit [DomainBits-1:0] domain, bit [63:0] pc, bit [63:0] value,
                          output bit [RobIdBits-1:0] rob_id, input int port = 0);
  rob_id = core.next_rob_id[thread];
  core.forced_lookup_valid[port] = 1;
  core.forced_lookup[port] = '{
      valid: 1,
      thread: thread[0],
      domain: domain,
      pc: pc,
      rob_id: rob_id
  };
  core.forced_value[thread] = value;
  @(cycle_end);
endtask

// Directed load that the core models write back and commit, with its response
task automatic ext_load(int thread, bit [DomainBits-1:0] domain, bit [63:0] pc, bit [63:0] value,
                        output tb_ext_pair_t pair, input int settle = 24);
  bit [RobIdBits-1:0] rob_id;
  ext_lookup(thread, domain, pc, value, rob_id);
  wait_cycles(4);
  if (!ext_find_pair(thread, rob_id, pair)) begin
    test_check(0, $sformatf("no response recorded for thread %0d rob_id 0x%0h", thread, rob_id));
    pair = '{default: 0};
  end
  wait_cycles(settle);
endtask

// Commit the oldest load of a thread by hand, with the core's own commits stopped
task automatic ext_commit_head(int thread);
  int waited;
  while (core.rob[thread].size() > 0 &&
         (!core.rob[thread][0].is_load ||
          (core.rob[thread][0].responded && !core.rob[thread][0].has_entry)))
    void'(core.rob[thread].pop_front());
  if (core.rob[thread].size() == 0) begin
    test_check(0, $sformatf("no load of thread %0d to commit", thread));
    return;
  end
  waited = 0;
  while (core.rob[thread][0].wb_cycle < 0 && waited < 50) begin
    @(cycle_end);
    waited++;
  end
  @(cycle_end);
  core.forced_commit_valid[0] = 1;
  core.forced_commit[0] = '{
      valid: 1,
      thread: thread[0],
      vpq_idx: core.rob[thread][0].vpq_idx,
      rob_id: core.rob[thread][0].rob_id
  };
  void'(core.rob[thread].pop_front());
  @(cycle_end);
endtask

// Quiet core models that let directed loads write back and commit at once
task automatic ext_directed_core();
  core.lookups_on = 0;
  core.gap_percent = 0;
  core.flush_percent = 0;
  core.branch_percent = 0;
  core.wb_percent = 100;
  core.commit_percent = 100;
  core.consume_percent = 100;
  core.wb_again_percent = 0;
endtask

// Stop lookups and wait until no training is in flight
task automatic ext_quiesce();
  bit lookups;
  lookups = core.lookups_on;
  core.lookups_on = 0;
  while (core.rob[0].size() > 0 || core.rob[1].size() > 0) @(cycle_end);
  wait_cycles(WriteMax + 12);
  core.lookups_on = lookups;
endtask

task automatic ext_wait_walk_idle(int limit, output int waited);
  bit [31:0] status;
  longint start;
  start = cycle;
  do begin
    reg_read(KeyRegStatus, status);
  end while ((status & (reg_key(
      KeyStatusWalkBusy
  ) | reg_key(
      KeyStatusWalkPending
  ))) != 0 && cycle - start < limit);
  waited = int'(cycle - start);
  test_check(cycle - start < limit, $sformatf("walk still busy after %0d cycles", limit));
endtask

task automatic ext_inval(bit [DomainBits-1:0] domain, output longint access_cycle);
  reg_write(KeyRegInval, 32'(domain));
  access_cycle = cycle - 1;
  $display("[%0d] %s: INVAL domain %0d written in cycle %0d, %0d updates suppressed at their write so far",
           cycle, test_name, domain, access_cycle,
           model.stat_suppressed_late[0] + model.stat_suppressed_late[1]);
endtask

// Registers: reset values, access types, strobes, clamps and every error case
task automatic test_regs_reset_access();
  bit [31:0] data;
  bit [31:0] old_data;
  bit error;
  int access;
  longint value;
  int errors_seen;
  bit [2:0] bad_prot[4] = '{3'b000, 3'b010, 3'b100, 3'b110};
  bit [2:0] good_prot[3] = '{3'b011, 3'b101, 3'b111};
  int writable[$];
  bit [31:0] patterns[7] = '{32'h0, 32'hF, 32'h5, 32'hA, 32'hFFFF_FFF0, 32'hFFFF_FFFF, 32'h4};
  test_check(hlv_regs_num_keys() == int'(NumKeys), "register key table size differs");

  // Check reset values during the sweep
  reg_read(KeyRegStatus, data);
  test_check(data == reg_key(KeyStatusReset), $sformatf("STATUS reset 0x%08h", data));
  reg_read(KeyRegId, data);
  test_check(data == reg_key(KeyIdValue), $sformatf("ID 0x%08h", data));
  reg_read(KeyRegCtrl, data);
  test_check(data == reg_key(KeyCtrlReset), $sformatf("CTRL reset 0x%08h", data));
  reg_read(KeyRegCaps, data);
  test_check(data == reg_key(KeyCapsReset), $sformatf("CAPS reset 0x%08h", data));
  for (int key = KeyRegWalkMaskLo; key <= KeyRegOcc1; key++) begin
    reg_read(hlv_reg_key_e'(key), data);
    test_check(data == 0, $sformatf(
               "register 0x%03h reset 0x%08h", reg_key(hlv_reg_key_e'(key)), data));
  end
  reg_read(KeyRegInval, data);
  test_check(data == 0, $sformatf("INVAL reads 0x%08h", data));
  reg_read(KeyRegClear, data);
  test_check(data == 0, $sformatf("CLEAR reads 0x%08h", data));
  for (int t = 0; t < NumThreads; t++)
    for (int i = 0; i < NumCounters; i++) begin
      counter_read(t, i, value);
      test_check(value == 0, $sformatf("counter %0d of thread %0d reset %0d", i, t, value));
    end
  $display("[%0d] regs: reset values read", cycle);

  // Check CTRL read-write bits, reserved bits and strobes
  foreach (patterns[i]) begin
    reg_write(KeyRegCtrl, patterns[i]);
    reg_read(KeyRegCtrl, data);
    test_check(data == (patterns[i] & 32'hF), $sformatf(
               "CTRL wrote 0x%08h, reads 0x%08h", patterns[i], data));

    // Let each partition walk end, so that no second partition request meets a running walk
    ext_wait_walk_idle(6000, access);
  end
  apb_write(reg_key(KeyRegCtrl), 32'hF, error, 4'b1110);
  reg_read(KeyRegCtrl, data);
  test_check(!error && data == 32'h4, $sformatf("CTRL after a write without byte 0: 0x%08h", data));
  apb_write(reg_key(KeyRegCtrl), 32'h0000_0101, error, 4'b0001);
  reg_read(KeyRegCtrl, data);
  test_check(!error && data == 32'h1, $sformatf("CTRL after a byte-0 write of 1: 0x%08h", data));
  reg_write(KeyRegCtrl, reg_key(KeyCtrlReset));

  // Check CAPS values 0 to 7 in both fields, stored as at most 4
  for (int v = 0; v < 8; v++) begin
    reg_write(KeyRegCaps, (32'(v) << reg_key(KeyCapsCap0Shift)) | (32'(7 - v) << reg_key(
              KeyCapsCap1Shift)));
    reg_read(KeyRegCaps, data);
    test_check(data == ((32'(v > 4 ? 4 : v) << reg_key(KeyCapsCap0Shift
               )) | (32'(7 - v > 4 ? 4 : 7 - v) << reg_key(KeyCapsCap1Shift))), $sformatf(
               "CAPS after writing CAP0 %0d CAP1 %0d: 0x%08h", v, 7 - v, data));
  end
  reg_write(KeyRegCaps, 32'hFFFF_FFFF);
  reg_read(KeyRegCaps, data);
  test_check(data == 32'h0000_0404, $sformatf("CAPS after writing all ones: 0x%08h", data));
  apb_write(reg_key(KeyRegCaps), 32'h0000_0301, error, 4'b0010);
  reg_read(KeyRegCaps, data);
  test_check(data == 32'h0000_0304, $sformatf("CAPS after a byte-1 write: 0x%08h", data));
  apb_write(reg_key(KeyRegCaps), 32'h0000_0006, error, 4'b0001);
  reg_read(KeyRegCaps, data);
  test_check(data == 32'h0000_0304, $sformatf("CAPS after a byte-0 write of 6: 0x%08h", data));
  apb_write(reg_key(KeyRegCaps), 32'h0101_0000, error, 4'b1100);
  reg_read(KeyRegCaps, data);
  test_check(data == 32'h0000_0304, $sformatf("CAPS after an upper-half write: 0x%08h", data));
  reg_write(KeyRegCaps, reg_key(KeyCapsReset));
  $display("[%0d] regs: CTRL and CAPS fields, strobes and clamps checked", cycle);

  // Let the partition walks of the SHARING writes end
  ext_wait_walk_idle(6000, access);

  // Make some events, then check CLEAR and its strobe
  wait_sweep();
  for (int i = 0; i < 5; i++) begin
    bit [RobIdBits-1:0] rob_id;
    ext_lookup(0, 0, 64'h8000_0100 + 64'(4 * i), 0, rob_id);
  end
  wait_cycles(6);
  counter_read(0, CntRsnBase + 1, value);
  test_check(value == 5, $sformatf("RSN_OFF after five lookups while off: %0d", value));
  apb_write(reg_key(KeyRegClear), 32'h0, error);
  test_check(!error, "PSLVERR on CLEAR write of 0");
  counter_read(0, CntLookups, value);
  test_check(value == 5, $sformatf("LOOKUPS after writing 0 to CLEAR: %0d", value));
  apb_write(reg_key(KeyRegClear), 32'h1, error, 4'b1110);
  counter_read(0, CntLookups, value);
  test_check(value == 5, $sformatf("LOOKUPS after CLEAR without byte 0: %0d", value));
  apb_write(reg_key(KeyRegClear), 32'h1, error, 4'hF, 3'b000);
  test_check(error, "no PSLVERR on unprivileged CLEAR");
  counter_read(0, CntLookups, value);
  test_check(value == 5, $sformatf("LOOKUPS after an unprivileged CLEAR: %0d", value));
  reg_write(KeyRegClear, reg_key(KeyClearAll));
  counter_read(0, CntLookups, value);
  test_check(value == 0, $sformatf("LOOKUPS after CLEAR: %0d", value));
  counter_read(0, CntRsnBase + 1, value);
  test_check(value == 0, $sformatf("RSN_OFF after CLEAR: %0d", value));

  // Carry into the upper half: load LOOKUPS of thread 0 just below 2^32
  // No test can count to 2^32, so the counter flop is loaded directly and
  // cleared again through CLEAR, which keeps the model in step. Assertions
  // are off for the two edges around the load, because the counters' own
  // assertion sees a change without an event.
  @(negedge clk_i);
  $assertoff;
  dut.u_ctx.u_counters.counter_q[0][0] = 48'h0000_FFFF_FFFE;
  models.load_counter(0, CntLookups, 64'h0000_FFFF_FFFE);
  @(negedge clk_i);
  @(negedge clk_i);
  $asserton;
  for (int i = 0; i < 3; i++) begin
    bit [RobIdBits-1:0] rob_id;
    ext_lookup(0, 0, 64'h8000_0200 + 64'(4 * i), 0, rob_id);
  end
  wait_cycles(6);
  counter_read(0, CntLookups, value);
  test_check(value == 64'h0001_0000_0001, $sformatf(
             "LOOKUPS 0x%012h after three lookups from 0xFFFFFFFE", value));
  reg_write(KeyRegClear, reg_key(KeyClearAll));
  counter_read(0, CntLookups, value);
  test_check(value == 0, $sformatf("LOOKUPS after the second CLEAR: %0d", value));

  // Check INVAL: taken only with byte 0, then visible in the masks and STATUS
  apb_write(reg_key(KeyRegInval), 32'h25, error, 4'b1110);
  test_check(!error, "PSLVERR on INVAL write without byte 0");
  wait_cycles(2);
  reg_read(KeyRegStatus, data);
  test_check((data & (reg_key(KeyStatusWalkBusy) | reg_key(KeyStatusWalkPending))) == 0, $sformatf(
             "INVAL without byte 0 started a walk: STATUS 0x%08h", data));
  apb_write(reg_key(KeyRegInval), 32'hFFFF_FF25, error, 4'b0001);
  test_check(!error, "PSLVERR on INVAL write");
  reg_read(KeyRegWalkMaskHi, data);
  test_check(data == 32'h20, $sformatf("WALK_MASK_HI 0x%08h after INVAL 37", data));
  reg_read(KeyRegWalkMaskLo, data);
  test_check(data == 0, $sformatf("WALK_MASK_LO 0x%08h after INVAL 37", data));
  reg_read(KeyRegStatus, data);
  test_check((data & reg_key(KeyStatusWalkBusy)) != 0, $sformatf("STATUS 0x%08h during a walk", data
             ));
  reg_write(KeyRegInval, 32'h3);
  reg_read(KeyRegPendMaskLo, data);
  test_check(data == 32'h8, $sformatf("PEND_MASK_LO 0x%08h after INVAL 3 during a walk", data));
  reg_read(KeyRegStatus, data);
  test_check((data & reg_key(KeyStatusWalkPending)) != 0, $sformatf(
             "STATUS 0x%08h with a command pending", data));
  ext_wait_walk_idle(6000, access);
  $display("[%0d] regs: two walks ended in %0d cycles", cycle, access);
  for (int key = KeyRegWalkMaskLo; key <= KeyRegPendMaskHi; key++) begin
    reg_read(hlv_reg_key_e'(key), data);
    test_check(
        data == 0, $sformatf(
        "mask register 0x%03h reads 0x%08h after the walks", reg_key(hlv_reg_key_e'(key)), data));
  end

  // Check every word address against the map: unmapped ones fail, read-only ones refuse writes
  errors_seen = 0;
  for (int address = 0; address < 4096; address += 4) begin
    access = ext_reg_access(address);
    if (address == reg_key(
            KeyRegInval
        ) || address == reg_key(
            KeyRegClear
        ) || address == reg_key(
            KeyRegCtrl
        ) || address == reg_key(
            KeyRegCaps
        ))
      continue;
    apb_read(address, old_data, error);
    test_check(error == (access == 0), $sformatf("read of 0x%03h: PSLVERR %0d", address, error));
    apb_write(address, 32'hFFFF_FFFF, error);
    test_check(error, $sformatf(
               "write of %s 0x%03h: no PSLVERR", access == 0 ? "unmapped" : "read-only", address));
    if (error) errors_seen++;
    if (access == 1 && address != reg_key(KeyRegStatus) && address[2] == 0) begin
      apb_read(address, data, error);
      test_check(data == old_data, $sformatf(
                 "write of read-only 0x%03h changed it: 0x%08h to 0x%08h", address, old_data, data
                 ));
    end
  end
  $display("[%0d] regs: %0d word addresses refused a write", cycle, errors_seen);

  // Check misaligned accesses of every register, which must change nothing
  writable = '{
      reg_key(KeyRegCtrl),
      reg_key(KeyRegCaps),
      reg_key(KeyRegInval),
      reg_key(KeyRegClear),
      reg_key(KeyRegId),
      reg_key(KeyRegStatus),
      reg_key(KeyRegOcc1),
      hlv_regs_counter_offset(1, CntTrained, 1)
  };
  foreach (writable[i]) begin
    for (int offset = 1; offset < 4; offset++) begin
      apb_read(writable[i] + offset, data, error);
      test_check(error, $sformatf("no PSLVERR on misaligned read 0x%03h", writable[i] + offset));
      apb_write(writable[i] + offset, 32'h0000_0101, error);
      test_check(error, $sformatf("no PSLVERR on misaligned write 0x%03h", writable[i] + offset));
    end
  end
  reg_read(KeyRegCtrl, data);
  test_check(data == reg_key(KeyCtrlReset), $sformatf("misaligned writes changed CTRL: 0x%08h", data
             ));
  reg_read(KeyRegCaps, data);
  test_check(data == reg_key(KeyCapsReset), $sformatf("misaligned writes changed CAPS: 0x%08h", data
             ));
  reg_read(KeyRegStatus, data);
  test_check((data & (reg_key(KeyStatusWalkBusy) | reg_key(KeyStatusWalkPending))) == 0, $sformatf(
             "a misaligned INVAL started a walk: STATUS 0x%08h", data));

  // Check unprivileged accesses of every register and the other PPROT bits
  foreach (bad_prot[j]) begin
    foreach (writable[i]) begin
      apb_read(writable[i], data, error, bad_prot[j]);
      test_check(error, $sformatf(
                 "no PSLVERR on read of 0x%03h with PPROT %0d", writable[i], bad_prot[j]));
      apb_write(writable[i], 32'h0000_0101, error, 4'hF, bad_prot[j]);
      test_check(error, $sformatf(
                 "no PSLVERR on write of 0x%03h with PPROT %0d", writable[i], bad_prot[j]));
    end
  end
  reg_read(KeyRegCtrl, data);
  test_check(data == reg_key(KeyCtrlReset), $sformatf(
             "unprivileged writes changed CTRL: 0x%08h", data));
  reg_read(KeyRegCaps, data);
  test_check(data == reg_key(KeyCapsReset), $sformatf(
             "unprivileged writes changed CAPS: 0x%08h", data));
  reg_read(KeyRegStatus, data);
  test_check((data & (reg_key(KeyStatusWalkBusy) | reg_key(KeyStatusWalkPending))) == 0, $sformatf(
             "an unprivileged INVAL started a walk: STATUS 0x%08h", data));
  foreach (good_prot[j]) begin
    apb_read(reg_key(KeyRegId), data, error, good_prot[j]);
    test_check(!error && data == reg_key(KeyIdValue), $sformatf(
               "read of ID with PPROT %0d: PSLVERR %0d data 0x%08h", good_prot[j], error, data));
    apb_write(reg_key(KeyRegCaps), 32'h0000_0103, error, 4'hF, good_prot[j]);
    test_check(!error, $sformatf("PSLVERR on write of CAPS with PPROT %0d", good_prot[j]));
  end
  reg_read(KeyRegCaps, data);
  test_check(data == 32'h0000_0103, $sformatf("CAPS after privileged writes: 0x%08h", data));
  $display("[%0d] regs: misaligned and unprivileged accesses checked", cycle);
endtask

// Enable off and on with loads holding entries
task automatic test_mode_enable_toggle();
  longint committed_before;
  longint trained_before;
  longint committed_after;
  longint trained_after;
  longint off_before;
  longint off_after;
  int off_responses;
  int bad;
  int predicted_on;
  ext_monitor_start();
  standard_programs(16);
  core.lookup_percent = 100;
  core.flush_percent = 0;
  core.wb_percent = 40;
  start_block(0);
  wait_cycles(1500);
  test_check(core.predicted_seen[0] + core.predicted_seen[1] > 0,
             "no prediction before the toggles");
  for (int round = 0; round < 3; round++) begin
    longint start;
    counter_read(0, CntCommitted, committed_before);
    counter_read(0, CntTrained, trained_before);
    counter_read(0, CntRsnBase + 1, off_before);
    start = cycle;
    set_mode(0, 0, 1, 0);
    wait_cycles(300);
    counter_read(0, CntCommitted, committed_after);
    counter_read(0, CntTrained, trained_after);
    counter_read(0, CntRsnBase + 1, off_after);
    $display("[%0d] enable toggle %0d: while off, thread 0 committed %0d, trained %0d, RSN_OFF %0d",
             cycle, round, committed_after - committed_before, trained_after - trained_before,
             off_after - off_before);
    test_check(committed_after > committed_before && trained_after > trained_before,
               "loads holding entries did not commit and train while the block was off");
    test_check(off_after - off_before > 100, "few lookups counted as off");
    set_mode(1, 0, 1, 0);
    wait_cycles(600);

    // Check every response of the round against CTRL.ENABLE of its request cycle
    off_responses = 0;
    bad = 0;
    predicted_on = 0;
    foreach (ext_pairs[i]) begin
      if (ext_pairs[i].cycle < start || !ext_pairs[i].rsp.valid) continue;
      if ((ext_pairs[i].ctrl & reg_key(KeyCtrlEnable)) == 0) begin
        off_responses++;
        if (ext_pairs[i].rsp.reason != ReasonOff || ext_pairs[i].rsp.vpq_valid) begin
          bad++;
          if (bad < 4)
            test_check(0, $sformatf(
                       "lookup of cycle %0d while off: reason %s, vpq_valid %0d",
                       ext_pairs[i].cycle,
                       reason_name(
                           ext_pairs[i].rsp.reason
                       ),
                       ext_pairs[i].rsp.vpq_valid
                       ));
        end
      end else begin
        if (ext_pairs[i].rsp.reason == ReasonOff) begin
          bad++;
          if (bad < 4)
            test_check(0, $sformatf(
                       "lookup of cycle %0d while on got reason off", ext_pairs[i].cycle));
        end
        if (ext_pairs[i].rsp.predicted) predicted_on++;
      end
    end
    $display(
        "[%0d] enable toggle %0d: %0d responses while off, %0d wrong reasons, %0d predictions while on",
        cycle, round, off_responses, bad, predicted_on);
    test_check(bad == 0, $sformatf("%0d responses disagree with CTRL.ENABLE", bad));
    test_check(predicted_on > 0, "no prediction after enabling again");
    ext_pairs.delete();
  end
endtask

// Last value and last four: exact at quiescence, then toggled under traffic
task automatic test_mode_last_value_toggle();
  longint predicted_start;
  ext_monitor_start();
  core.branch_percent = 0;
  core.flush_percent = 0;
  core.gap_percent = 0;
  for (int i = 0; i < 6; i++)
    core.add_load(0, 64'h0000_0000_1234_0000 + 64'(i * 6),
                  i < 3 ? PatternConstant : PatternRepeating, 64'h1111_0000_0000_0000 * 64'(i + 1),
                  0, 2);
  for (int i = 0; i < 6; i++)
    core.add_load(1, 64'h0000_0003_0000_0040 + 64'(i * 6),
                  i < 3 ? PatternConstant : PatternRepeating, 64'h2222_0000_0000_0000 + 64'(i), 0,
                  2);
  core.lookup_percent = 40;
  start_block(0);
  wait_cycles(2500);
  $display("[%0d] last value: trained in last-four mode, predictions t0 %0d t1 %0d", cycle,
           core.predicted_seen[0], core.predicted_seen[1]);
  test_check(core.predicted_seen[0] > 0 && core.predicted_seen[1] > 0,
             "no prediction in last-four mode");

  // Switch at quiescence so that the model checks every lookup exactly
  for (int round = 0; round < 2; round++) begin
    ext_quiesce();
    predicted_start = core.predicted_seen[0] + core.predicted_seen[1];
    ext_set_mode(1, round == 0, 1, 0);
    core.lookups_on = 1;
    wait_cycles(1500);
    $display("[%0d] last value: %0d predictions in %s mode, table outcomes compared t0 %0d t1 %0d", cycle,
             core.predicted_seen[0] + core.predicted_seen[1] - predicted_start,
             round == 0 ? "last-value" : "last-four", model.stat_table_checks[0], model.stat_table_checks[1]);
    test_check(core.predicted_seen[0] + core.predicted_seen[1] > predicted_start,
               "constant loads stopped predicting after the mode change");
  end

  // Toggle under traffic: the model checks isolation and the counters
  for (int round = 0; round < 6; round++) begin
    ext_set_mode(1, round % 2 == 0, 1, 0);
    wait_cycles(300 + 50 * round);
  end
  ext_set_mode(1, 0, 1, 0);
  wait_cycles(500);
endtask

// Five-bit to four-bit profile with counters above 15 (design review M1)
task automatic test_mode_profile_switch();
  tb_ext_pair_t pair;
  bit [63:0] pcs[12];
  int predicted;
  int expected;
  int counter;
  longint mispredicts_start;
  ext_monitor_start();
  ext_directed_core();
  for (int i = 0; i < 12; i++) begin
    pcs[i] = 64'h0000_0000_0050_0000 + 64'(i * 34);
    core.add_load(0, pcs[i], PatternConstant, 64'hA000_0000_0000_0000 + 64'(i), 0, 0);
  end
  core.thread_percent = '{100, 0};
  core.lookup_percent = 8;
  start_block(0);
  core.lookups_on = 1;
  wait_cycles(5000);
  ext_quiesce();
  core.lookups_on = 0;
  $display("[%0d] profile: model counter of slot 0 at history 0x3ff is %0d, %0d table outcomes compared", cycle,
           model.counters[ViewTrain][0][0][10'h3FF], model.stat_table_checks[0]);
  test_check(model.counters[ViewTrain][0][0][10'h3FF] == 31,
             "setup: the shared counter did not saturate at 31");

  // Every load now changes value once: each mispredict takes 3 from the clamped counter
  ext_set_mode(1, 0, 0, 0);
  counter  = 15;
  expected = 0;
  while (counter >= 9) begin
    expected++;
    counter -= 3;
  end
  predicted = 0;
  mispredicts_start = core.mispredicts_seen[0];
  for (int i = 0; i < 12; i++) begin
    ext_load(0, 0, pcs[i], 64'hB000_0000_0000_0000 + 64'(i), pair, 30);
    if (pair.rsp.predicted) predicted++;
    $display("[%0d] profile: load %0d after the switch: %s", cycle, i, reason_name(pair.rsp.reason
             ));
  end
  $display(
      "[%0d] profile: %0d of 12 changed loads predicted, %0d expected from the clamp; %0d mispredict reports",
      cycle, predicted, expected, core.mispredicts_seen[0] - mispredicts_start);
  test_check(predicted == expected, $sformatf(
             "%0d loads mispredicted after the profile switch, %0d expected", predicted, expected));
  test_check(core.mispredicts_seen[0] - mispredicts_start == expected,
             "mispredict reports differ from the mispredicted loads");

  // Back to five bits: the counters keep their values
  ext_set_mode(1, 0, 1, 0);
  for (int i = 0; i < 4; i++) ext_load(0, 0, pcs[i], 64'hB000_0000_0000_0000 + 64'(i), pair, 30);
endtask

// Partitioned and shared in both directions; a return to shared waits for the partition walk
task automatic test_mode_sharing_round_trip();
  tb_ext_pair_t pair;
  bit [63:0] pc_x;
  bit [63:0] value_a;
  bit [63:0] value_b;
  bit [31:0] status;
  longint partition_cycle;
  int old_value_predictions;
  int new_value_predictions;
  int pending_reads;
  ext_monitor_start();
  ext_directed_core();
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0204);

  // Thread 0 fills ways 0 and 1 of set 200, so that pc_x lands in way 2
  pc_x = 64'h0000_0000_0300_0190;
  value_a = 64'hAAAA_0000_0000_0001;
  value_b = 64'hBBBB_0000_0000_0002;
  ext_load(0, 4, 64'h0000_0000_0100_0190, 64'h11, pair);
  ext_load(0, 4, 64'h0000_0000_0200_0190, 64'h22, pair);
  for (int i = 0; i < 45; i++) ext_load(0, 4, pc_x, value_a, pair, 8);
  wait_cycles(30);
  ext_load(0, 4, pc_x, value_a, pair);
  $display("[%0d] sharing: pc_x trained in shared mode, last response %s", cycle, reason_name(
           pair.rsp.reason));
  test_check(pair.rsp.predicted && pair.rsp.value == domain_value(4, value_a), $sformatf(
             "setup: pc_x not predicted in shared mode: %s 0x%016x",
             reason_name(
                 pair.rsp.reason
             ),
             pair.rsp.value
             ));

  // Thread 1 runs its own loads throughout
  core.make_program(1, 64'h0000_0004_2000_3000, 16, 60, 20, 10);
  core.thread_percent = '{0, 100};
  core.lookup_percent = 30;
  core.lookups_on = 1;
  wait_cycles(300);

  // Partitioned: the line of pc_x in way 2 is cleared, pc_x takes a new value in thread 0's ways
  partition_cycle = cycle;
  ext_set_mode(1, 0, 1, 0);
  reg_read(KeyRegStatus, status);
  test_check((status & (reg_key(KeyStatusSharingEffective) | reg_key(KeyStatusWalkBusy))) == 0,
             $sformatf("STATUS 0x%08h after the partitioned write", status));
  for (int i = 0; i < 20; i++) ext_load(0, 4, pc_x, value_b, pair, 1);

  // Back to shared long after the clear applies at once
  ext_set_mode(1, 0, 1, 1);
  reg_read(KeyRegStatus, status);
  test_check((status & reg_key(KeyStatusSharingEffective)) != 0 &&
             (status & reg_key(KeyStatusSharingPending)) == 0,
             $sformatf("STATUS 0x%08h after the return to shared", status));

  // Quick change back and forth: the shared write comes two cycles after the partitioned one
  pending_reads = 0;
  for (int round = 0; round < 3; round++) begin
    ext_set_mode(1, 0, 1, 0);
    ext_set_mode(1, 0, 1, 1);
    reg_read(KeyRegStatus, status);
    if ((status & reg_key(KeyStatusSharingEffective)) != 0) pending_reads++;
    ext_load(0, 4, pc_x, value_b, pair, 1);
  end
  $display("[%0d] sharing: %0d quick returns to shared read as effective four cycles later", cycle,
           pending_reads);
  test_check(pending_reads == 3, "a quick return to shared was not effective after the clear");
  for (int i = 0; i < 20; i++) ext_load(0, 4, pc_x, value_b, pair, 2);

  // Check that no lookup of pc_x saw the line left in way 2
  old_value_predictions = 0;
  new_value_predictions = 0;
  foreach (ext_pairs[i]) begin
    if (ext_pairs[i].cycle <= partition_cycle || ext_pairs[i].req.pc != pc_x ||
        !ext_pairs[i].rsp.predicted)
      continue;
    if (ext_pairs[i].rsp.value == domain_value(4, value_b)) new_value_predictions++;
    else begin
      old_value_predictions++;
      if (old_value_predictions < 4)
        test_check(0, $sformatf(
                   "lookup of pc_x in cycle %0d predicted 0x%016x after the partition write",
                   ext_pairs[i].cycle,
                   ext_pairs[i].rsp.value
                   ));
    end
  end
  $display(
      "[%0d] sharing: pc_x after the partition write: %0d predictions of the new value, %0d of another",
      cycle, new_value_predictions, old_value_predictions);
  test_check(old_value_predictions == 0, "a lookup matched the line outside thread 0's ways");
  test_check(new_value_predictions > 0, "pc_x never predicted its new value");

  // Round trips under traffic of both threads
  standard_programs(24);
  core.thread_percent = '{50, 50};
  core.lookup_percent = 100;
  core.flush_percent = 1;
  core.wb_percent = 60;
  core.commit_percent = 90;
  core.lookups_on = 1;
  for (int round = 0; round < 6; round++) begin
    ext_set_mode(1, 0, 1, round % 2);
    wait_cycles(round == 2 ? 20 : 700);
    if (round % 2 == 1) begin
      reg_read(KeyRegStatus, status);
      $display("[%0d] sharing: round %0d STATUS 0x%08h", cycle, round, status);
    end
  end
  ext_set_mode(1, 0, 1, 1);
  wait_sharing_effective(1);
  wait_cycles(500);
  ext_set_mode(1, 0, 1, 0);
  wait_cycles(300);
  $display("[%0d] sharing: %s", cycle, model.summary());
  test_check(model.stat_partition_lines > 0, "no partition clear found a line outside its half");
endtask

// Invalidation while lookups and training of the domain continue
task automatic test_walk_invalidate_under_traffic();
  bit [31:0] status;
  longint inval_cycle;
  longint idle_cycle;
  longint suppressed_before[NumThreads];
  longint suppressed_after[NumThreads];
  int suppressed;
  int bad;
  int first_hits;
  int first_seen;
  int waited;
  bit seen[string];
  ext_monitor_start();
  standard_programs(16);
  core.lookup_percent = 100;
  core.flush_percent = 0;
  core.domain_pool[0] = '{5, 6};
  core.domain_pool[1] = '{5, 7};
  core.domain_change_percent = 50;
  start_block(0);
  wait_cycles(2000);
  for (int t = 0; t < NumThreads; t++) counter_read(t, CntDropSuppressed, suppressed_before[t]);
  ext_inval(5, inval_cycle);
  ext_wait_walk_idle(4000, waited);
  idle_cycle = cycle;
  wait_cycles(400);
  for (int t = 0; t < NumThreads; t++) counter_read(t, CntDropSuppressed, suppressed_after[t]);
  $display("[%0d] walk: ended within %0d cycles of INVAL, DROP_SUPPRESSED t0 %0d t1 %0d", cycle,
           idle_cycle - inval_cycle, suppressed_after[0] - suppressed_before[0],
           suppressed_after[1] - suppressed_before[1]);

  // Check reasons: suppressed during the walk, and no line of domain 5 after it
  suppressed = 0;
  bad = 0;
  first_hits = 0;
  first_seen = 0;
  foreach (ext_pairs[i]) begin
    tb_ext_pair_t p;
    string key;
    p = ext_pairs[i];
    if (p.cycle <= inval_cycle || !p.rsp.valid) continue;
    if (p.req.domain != 5) begin
      if (p.rsp.reason == ReasonSuppressed) begin
        bad++;
        test_check(0, $sformatf(
                   "lookup of domain %0d in cycle %0d suppressed", p.req.domain, p.cycle));
      end
      continue;
    end
    key = $sformatf("%0d %0h", p.req.thread, p.req.pc);
    if (p.rsp.reason == ReasonSuppressed) begin
      suppressed++;
      if (seen.exists(key)) begin
        bad++;
        if (bad < 4)
          test_check(0, $sformatf(
                     "lookup of domain 5 in cycle %0d suppressed after its lookups resumed", p.cycle
                     ));
      end
      continue;
    end
    if (p.cycle < idle_cycle - 40) begin
      bad++;
      if (bad < 4)
        test_check(0, $sformatf(
                   "lookup of domain 5 in cycle %0d during the walk got %s",
                   p.cycle,
                   reason_name(
                       p.rsp.reason
                   )
                   ));
    end
    if (!seen.exists(key)) begin
      seen[key] = 1;
      first_seen++;
      if (p.rsp.reason inside {ReasonPredicted, ReasonLowConf}) begin
        first_hits++;
        test_check(0, $sformatf(
                   "first lookup of thread %0d pc 0x%0h in domain 5 after the walk hit: %s",
                   p.req.thread,
                   p.req.pc,
                   reason_name(
                       p.rsp.reason
                   )
                   ));
      end
    end
  end
  $display(
      "[%0d] walk: %0d suppressed lookups, %0d PCs looked up after the walk, %0d of them hit, %0d wrong reasons",
      cycle, suppressed, first_seen, first_hits, bad);
  test_check(suppressed > 100, "few lookups of domain 5 were suppressed");
  test_check(first_seen > 10, "few lookups of domain 5 after the walk");
  ext_pairs.delete();
endtask

// A second INVAL during a walk goes to the pending mask and starts the next walk
task automatic test_walk_second_command();
  bit [31:0] data;
  bit [31:0] walk_lo;
  bit [31:0] walk_hi;
  bit [31:0] pend_lo;
  bit [31:0] pend_hi;
  longint start;
  int waited;
  bit second_seen;
  longint inval_other;
  ext_monitor_start();
  standard_programs(16);
  core.lookup_percent = 60;
  core.flush_percent = 0;
  core.domain_pool[0] = '{5, 6, 9};
  core.domain_pool[1] = '{6, 40, 9};
  core.domain_change_percent = 30;
  start_block(0);
  wait_cycles(1500);
  ext_inval(5, start);
  reg_read(KeyRegWalkMaskLo, walk_lo);
  test_check(walk_lo == 32'h20, $sformatf("WALK_MASK_LO 0x%08h during the walk of domain 5", walk_lo
             ));
  ext_inval(6, inval_other);
  ext_inval(40, inval_other);
  reg_read(KeyRegPendMaskLo, pend_lo);
  reg_read(KeyRegPendMaskHi, pend_hi);
  reg_read(KeyRegStatus, data);
  $display("[%0d] walk: pending masks 0x%08h 0x%08h, STATUS 0x%08h", cycle, pend_lo, pend_hi, data);
  test_check(pend_lo == 32'h40 && pend_hi == 32'h100, $sformatf(
             "pending masks 0x%08h 0x%08h, expected domains 6 and 40", pend_lo, pend_hi));
  test_check((data & reg_key(KeyStatusWalkBusy)) != 0 && (data & reg_key(KeyStatusWalkPending
             )) != 0, $sformatf("STATUS 0x%08h with a walk running and commands pending", data));

  // Wait for the second walk to take over the pending mask
  second_seen = 0;
  while (!second_seen && cycle - start < 4000) begin
    reg_read(KeyRegWalkMaskLo, walk_lo);
    reg_read(KeyRegWalkMaskHi, walk_hi);
    // The two words are read in different cycles, so each may show either walk, or the empty
    // mask of the idle cycle after the first walk ends
    if (walk_lo == 32'h40 && walk_hi == 32'h100) second_seen = 1;
    else
      test_check(walk_lo inside {32'h0, 32'h20, 32'h40} && walk_hi inside {32'h0, 32'h100}, $sformatf(
                 "walk masks 0x%08h 0x%08h between the walks", walk_lo, walk_hi));
  end
  $display("[%0d] walk: second walk running %0d cycles after the first command", cycle,
           cycle - start);
  test_check(second_seen, "the pending commands never became a walk");
  reg_read(KeyRegPendMaskLo, pend_lo);
  reg_read(KeyRegPendMaskHi, pend_hi);
  test_check(pend_lo == 0 && pend_hi == 0,
             "pending masks not cleared when the second walk started");
  reg_read(KeyRegStatus, data);
  test_check((data & reg_key(KeyStatusWalkBusy)) != 0 && (data & reg_key(KeyStatusWalkPending
             )) == 0, $sformatf("STATUS 0x%08h during the second walk", data));
  ext_wait_walk_idle(4000, waited);
  $display("[%0d] walk: both walks ended %0d cycles after the first command", cycle, cycle - start);
  test_check(cycle - start <= 2 * 2308 + 100, "the two walks took longer than their bound");

  // Check suppression of the pending domains from the cycle after their command
  foreach (ext_pairs[i]) begin
    if (ext_pairs[i].cycle <= inval_other || ext_pairs[i].cycle >= start + 200 || !ext_pairs[i].rsp.valid)
      continue;
    if (ext_pairs[i].req.domain inside {5, 6, 40})
      test_check(ext_pairs[i].rsp.reason == ReasonSuppressed, $sformatf(
                 "lookup of domain %0d in cycle %0d got %s",
                 ext_pairs[i].req.domain,
                 ext_pairs[i].cycle,
                 reason_name(
                     ext_pairs[i].rsp.reason
                 )
                 ));
    else
      test_check(ext_pairs[i].rsp.reason != ReasonSuppressed, $sformatf(
                 "lookup of domain %0d in cycle %0d suppressed",
                 ext_pairs[i].req.domain,
                 ext_pairs[i].cycle
                 ));
  end
  wait_cycles(500);
  ext_pairs.delete();
endtask

// Domain reused while its walk runs: suppressed, then trained from nothing
task automatic test_walk_domain_reuse();
  longint inval_cycle;
  longint idle_cycle;
  int waited;
  int old_predictions;
  int new_predictions;
  int first_hits;
  bit seen[longint];
  bit [63:0] old_values[longint];
  ext_monitor_start();
  core.branch_percent = 0;
  core.flush_percent = 0;
  core.gap_percent = 0;
  for (int i = 0; i < 10; i++)
    core.add_load(0, 64'h0000_0000_0077_0000 + 64'(i * 10), PatternConstant,
                  64'h0D00_0000_0000_0000 + 64'(i), 0, 0);
  core.domain[0] = 12;
  core.thread_percent = '{100, 0};
  core.lookup_percent = 40;
  start_block(0);
  wait_cycles(1500);
  test_check(core.predicted_seen[0] > 0, "setup: domain 12 never predicted");
  foreach (core.loads[0][i])
    old_values[core.loads[0][i].pc] = domain_value(12, core.loads[0][i].base);

  // Reuse the domain with new values while the walk runs
  ext_inval(12, inval_cycle);
  foreach (core.loads[0][i]) core.loads[0][i].base ^= 64'h0000_FFFF_0000_0000;

  ext_wait_walk_idle(4000, waited);
  idle_cycle = cycle;
  wait_cycles(1200);
  old_predictions = 0;
  new_predictions = 0;
  first_hits = 0;
  foreach (ext_pairs[i]) begin
    tb_ext_pair_t p;
    p = ext_pairs[i];
    if (p.cycle <= inval_cycle || !p.rsp.valid) continue;
    if (p.rsp.reason == ReasonSuppressed) begin
      test_check(!seen.exists(p.req.pc), $sformatf(
                 "pc 0x%0h suppressed in cycle %0d after its lookups resumed", p.req.pc, p.cycle));
      continue;
    end
    if (p.cycle < idle_cycle - 40)
      test_check(0, $sformatf(
                 "lookup in cycle %0d during the walk got %s", p.cycle, reason_name(p.rsp.reason)));
    if (!seen.exists(p.req.pc)) begin
      seen[p.req.pc] = 1;
      if (p.rsp.reason inside {ReasonPredicted, ReasonLowConf}) first_hits++;
    end
    if (p.rsp.predicted) begin
      if (old_values.exists(p.req.pc) && p.rsp.value == old_values[p.req.pc]) old_predictions++;
      else new_predictions++;
    end
  end
  $display(
      "[%0d] reuse: walk %0d cycles; after it %0d PCs seen, %0d first lookups hit, predictions of old values %0d, new values %0d",
      cycle, idle_cycle - inval_cycle, seen.num(), first_hits, old_predictions, new_predictions);
  test_check(first_hits == 0, "a line of the domain's earlier use survived the walk");
  test_check(old_predictions == 0,
             "a value of the domain's earlier use was predicted after the walk");
  test_check(new_predictions > 0, "the reused domain never trained again");
  ext_pairs.delete();
endtask

// Lookups of one bank in every cycle hold a walk operation off its ports until it is urgent
task automatic test_walk_urgent_over_lookups();
  longint inval_cycle;
  int waited;
  ext_monitor_start();
  core.branch_percent = 0;
  core.flush_percent = 0;
  core.gap_percent = 0;
  core.port_mask = 3'b001;
  core.thread_percent = '{100, 0};
  for (int i = 0; i < 8; i++)
    core.add_load(0, 64'h0000_0000_0078_0000 + 64'(i * 16), PatternConstant,
                  64'h0E00_0000_0000_0000 + 64'(i), 0, 0);
  start_block(0);
  wait_cycles(500);

  // Every lookup needs the read port of the walk's sets of bank 0 in copy 0
  ext_inval(40, inval_cycle);
  ext_wait_walk_idle(4000, waited);
  $display("[%0d] urgent walk: ended %0d cycles after INVAL, %0d lookups of thread 0", cycle,
           cycle - inval_cycle, core.lookups_sent[0]);
  test_check(cycle - inval_cycle <= 2308 + 8, "the walk did not end within its bound");
  ext_pairs.delete();
endtask

// Every counter of both threads against the model, with CLEAR in the middle
task automatic test_counters_vs_model();
  longint access;
  bit [31:0] low;
  bit [31:0] high;
  bit error;
  standard_programs(24);
  core.lookup_percent = 100;
  core.wb_percent = 30;
  core.flush_percent = 1;
  core.bad_wb_percent = 2;
  core.bad_commit_percent = 2;
  core.early_commit_percent = 2;
  core.consume_unpredicted_percent = 2;
  core.wb_again_percent = 3;
  core.domain_pool[0] = '{0, 3};
  core.domain_pool[1] = '{1, 3};
  core.domain_change_percent = 2;

  // Lookups during the sweep count as initializing
  wait_cycles(2);
  set_mode(1, 0, 1, 0);
  wait_sweep();
  wait_cycles(1500);
  set_mode(0, 0, 1, 0);
  wait_cycles(100);
  set_mode(1, 0, 1, 0);
  wait_cycles(1500);
  $display("[%0d] counters: first phase done, quiescing", cycle);
  drain();
  check_counters();

  // 48-bit reads: LO then HI, and HI alone returns the held upper bits
  for (int t = 0; t < NumThreads; t++)
    for (int i = 0; i < NumCounters; i++) begin
      apb_read(hlv_regs_counter_offset(t, i, 1), high, error);
      test_check(!error && high == 0, $sformatf(
                 "HI of counter %0d thread %0d without LO: 0x%08h", i, t, high));
    end

  // CLEAR under traffic, then shared mode with a cap of 0 and a suppressed domain
  core.lookups_on = 1;
  core.lookup_percent = 100;
  core.wb_percent = 60;
  core.commit_percent = 90;
  core.flush_percent = 1;
  core.bad_wb_percent = 2;
  core.bad_commit_percent = 2;
  wait_cycles(800);
  reg_write(KeyRegClear, reg_key(KeyClearAll));
  $display("[%0d] counters: CLEAR under traffic", cycle);
  wait_cycles(800);
  drain();
  set_mode(1, 0, 1, 1);
  wait_sharing_effective(1);
  reg_write(KeyRegCaps, 32'h0000_0003);
  core.lookups_on = 1;
  core.lookup_percent = 100;
  core.wb_percent = 60;
  core.commit_percent = 90;
  wait_cycles(1500);
  drain();
  ext_inval(3, access);
  core.lookups_on = 1;
  core.lookup_percent = 100;
  core.wb_percent = 60;
  core.commit_percent = 90;
  wait_cycles(200);
  $display("[%0d] counters: final phase done", cycle);
endtask

// Reset in mid-traffic, then every port in the first ready cycle
task automatic test_reset_alone_mid_traffic();
  bit [31:0] data;
  bit error;
  tb_rob_entry_t victim;
  bit found;
  int thread;
  int id;
  tb_apb_result_t result;
  ext_monitor_start();
  standard_programs(12);
  core.lookup_percent = 100;
  core.consume_percent = 100;
  core.wb_percent = 30;
  core.flush_percent = 1;
  start_block(0);
  for (int round = 0; round < 2; round++) begin
    wait_cycles(1500 + 37 * round);
    found = 0;
    for (int t = 0; t < NumThreads && !found; t++)
    foreach (core.rob[t][i])
    if (!found && core.rob[t][i].predicted && core.rob[t][i].wb_count == 0) begin
      victim = core.rob[t][i];
      thread = t;
      found  = 1;
    end
    $display("[%0d] reset %0d: in mid-traffic, predicted load in flight %0d", cycle, round, found);
    core.wb_percent = 0;
    core.commit_on  = 0;
    reset_block(3 + round);
    core.forget_lookups_in_flight();

    // First ready cycle: lookup, writeback, commit and an APB access together
    core.forced_lookup_valid[1] = 1;
    core.forced_lookup[1] = '{
        valid: 1,
        thread: 1,
        domain: 1,
        pc: 64'h0000_0004_2000_3000,
        rob_id: core.next_rob_id[1]
    };
    if (found) begin
      core.forced_wb_valid[2] = 1;
      core.forced_wb[2] = '{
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
    id = apb.push(
        round == 0 ? 0 : 1,
        round == 0 ? ApbAddrBits'(reg_key(
            KeyRegCtrl
        )) : ApbAddrBits'(reg_key(
            KeyRegCtrl
        )),
        ctrl_value(
            1, 0, 1, 0
        ),
        4'hF,
        3'b001
    );
    while (!apb.take_result(id, result)) @(cycle_end);
    test_check(!result.error, "PSLVERR on the access started in the first ready cycle");
    if (round == 0)
      test_check(result.data == reg_key(KeyCtrlReset), $sformatf(
                 "CTRL 0x%08h after reset", result.data));
    wait_cycles(4);
    $display(
        "[%0d] reset %0d: mispredict reports t0 %0d t1 %0d, protocol errors in the model t0 %0d t1 %0d",
        cycle, round, core.mispredicts_seen[0], core.mispredicts_seen[1],
        model.events_now(0, CntDropProtocol), model.events_now(1, CntDropProtocol));
    if (found)
      test_check(model.events_now(thread, CntDropProtocol) >= 2,
                 "the stale writeback and commit were not counted as protocol errors");
    reg_read(KeyRegStatus, data);
    test_check((data & reg_key(KeyStatusInitBusy)) != 0, $sformatf("STATUS 0x%08h after reset", data
               ));

    // Loads of before the reset drain into the empty block, then traffic resumes
    core.wb_percent = 60;
    core.commit_on  = 1;
    wait_cycles(200);
    if (round == 0) set_mode(1, 0, 1, 0);
    wait_sweep();
  end
  wait_cycles(1500);
  test_check(core.predicted_seen[0] + core.predicted_seen[1] > 0, "no prediction after the resets");
endtask

// Partitioned write while an invalidation walk runs: the clear lands at once and the walk goes on
task automatic test_mode_partition_during_walk();
  bit [31:0] status;
  longint inval_cycle;
  longint partition_cycle;
  int waited;
  standard_programs(16);
  core.lookup_percent = 100;
  core.flush_percent = 0;
  core.domain_pool[0] = '{3, 4};
  core.domain_pool[1] = '{3, 5};
  core.domain_change_percent = 20;
  start_block(1);
  reg_write(KeyRegCaps, 32'h0000_0404);
  wait_cycles(1500);
  ext_inval(3, inval_cycle);
  wait_cycles(100);
  partition_cycle = cycle;
  set_mode(1, 0, 1, 0);
  reg_read(KeyRegStatus, status);
  test_check((status & reg_key(KeyStatusWalkBusy)) != 0 &&
             (status & reg_key(KeyStatusSharingEffective)) == 0, $sformatf(
             "STATUS 0x%08h after the partitioned write during the walk", status));
  ext_wait_walk_idle(4000, waited);
  $display("[%0d] partition during walk: walk idle %0d cycles after INVAL, %0d after the partitioned write; %s",
           cycle, cycle - inval_cycle, cycle - partition_cycle, model.summary());
  test_check(model.stat_partition_lines > 0, "the partition clear found no line outside its half");
  test_check(model.stat_walk_clears > 0, "the walk cleared no line");
  set_mode(1, 0, 1, 1);
  wait_cycles(500);
endtask

task automatic run_ctx_test(string name, output bit found);
  found = 1;
  case (name)
    "regs_reset_access": test_regs_reset_access();
    "mode_enable_toggle": test_mode_enable_toggle();
    "mode_last_value_toggle": test_mode_last_value_toggle();
    "mode_profile_switch": test_mode_profile_switch();
    "mode_sharing_round_trip": test_mode_sharing_round_trip();
    "mode_partition_during_walk": test_mode_partition_during_walk();
    "walk_invalidate_under_traffic": test_walk_invalidate_under_traffic();
    "walk_second_command": test_walk_second_command();
    "walk_domain_reuse": test_walk_domain_reuse();
    "walk_urgent_over_lookups": test_walk_urgent_over_lookups();
    "counters_vs_model": test_counters_vs_model();
    "reset_alone_mid_traffic": test_reset_alone_mid_traffic();
    default: found = 0;
  endcase
endtask
