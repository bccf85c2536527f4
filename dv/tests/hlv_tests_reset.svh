// Reset of an issued update

localparam bit [DomainBits-1:0] ResetDomain = 3;
localparam bit [63:0] ResetPc = 64'h0000_0000_0042_1a36;
localparam bit [63:0] ResetValue = 64'h0123_4567_89ab_cdef;

// Present the lookup of the watched load and return its response three cycles later
task automatic reset_lookup(output bit [RobIdBits-1:0] rob_id, output hlv_lookup_rsp_t rsp,
                            output longint presented);
  presented = cycle;
  rob_id = stage_lookup(0, 0, ResetDomain, ResetPc, ResetValue);
  wait_cycles(4);
  rsp = last_out.rsp[0];
  test_check(rsp.valid && rsp.rob_id == rob_id, $sformatf(
             "reset: no response in cycle %0d to the lookup of cycle %0d", presented + 3,
             presented));
endtask

// Read every event counter of both threads and compare it with the specification's count
task automatic reset_expect_counters(longint lookups, longint tag_misses, string what);
  longint value;
  longint expected;
  for (int t = 0; t < NumThreads; t++)
  for (int i = 0; i < NumCounters; i++) begin
    counter_read(t, i, value);
    expected = 0;
    if (t == 0 && i == CntLookups) expected = lookups;
    if (t == 0 && i == CntRsnBase + int'(ReasonTagMiss)) expected = tag_misses;
    test_check(value == expected, $sformatf("reset: %s, counter %0d of thread %0d is %0d, expected %0d",
                                            what, i, t, value, expected));
  end
endtask

// Commit one load whose lookup missed, then hold rst_ni low for one cycle at issue + offset.
// The update issues in c + 1 because nothing else is queued and no lookup needs its read port.
task automatic test_reset_after_issue(int offset);
  hlv_lookup_rsp_t rsp;
  bit [RobIdBits-1:0] rob_id;
  bit [31:0] data;
  longint presented;
  longint commit_cycle;
  longint issue_cycle;
  longint issued;
  longint issues[$];
  longint resets[$];
  int position;
  ext_monitor_start();
  ext_directed_core();
  core.wb_on = 0;
  core.commit_on = 0;

  // Cut the power-on reset to three cycles, wait for the sweep, then enable
  reset_block(3);
  wait_sweep();
  set_mode(1, 0, 1, 0);
  reg_read(KeyRegCtrl, data);
  test_check(data == 32'h5, $sformatf("reset: CTRL 0x%08h before the load, expected 0x5", data));

  // Look up the load: a miss that holds a VPQ entry
  reset_lookup(rob_id, rsp, presented);
  test_check(rsp.vpq_valid && rsp.reason == ReasonTagMiss, $sformatf(
             "reset: lookup of cycle %0d got %s with entry %0d, expected tag miss with an entry",
             presented, rsp_text(rsp), rsp.vpq_valid));
  $display("[%0d] %s: lookup of cycle %0d got %s, entry %0d", cycle, test_name, presented,
           rsp_text(rsp), rsp.vpq_idx);

  // Write it back, not consumed
  position = core.rob[0].size() - 1;
  test_check(position >= 0 && core.rob[0][position].rob_id == rob_id && core.rob[0][position].has_entry,
             "reset: the looked-up load is not the youngest of thread 0 with an entry");
  if (position < 0) return;
  core.forced_wb_valid[0] = 1;
  core.forced_wb[0] = '{
      valid: 1,
      thread: 0,
      vpq_idx: rsp.vpq_idx,
      rob_id: rob_id,
      consumed: 0,
      value: core.rob[0][position].value
  };
  core.rob[0][position].wb_count++;
  core.rob[0][position].wb_cycle = cycle;
  wait_cycles(3);

  // Commit in c and hold rst_ni low in c + 1 + offset only
  commit_cycle = cycle;
  issue_cycle = commit_cycle + 1;
  issued = model.stat_issued[0];
  stage_commit(0, 0);
  while (cycle <= issue_cycle + offset + 1) begin
    if (cycle == issue_cycle + offset) reset_cycles_left = 1;
    @(cycle_end);
    if (model.stat_issued[0] != issued) issues.push_back(cycle - 1);
    issued = model.stat_issued[0];
    if (!last_in.rst_n) resets.push_back(cycle - 1);
  end
  test_check(issues.size() == 1 && issues[0] == issue_cycle, $sformatf(
             "reset: update committed in cycle %0d issued %0d times in the model, first in cycle %0d, expected once in cycle %0d",
             commit_cycle, issues.size(), issues.size() > 0 ? issues[0] : -1, issue_cycle));
  test_check(resets.size() == 1 && resets[0] == issue_cycle + offset, $sformatf(
             "reset: rst_ni low in %0d cycles, first in cycle %0d, expected only in cycle %0d",
             resets.size(), resets.size() > 0 ? resets[0] : -1, issue_cycle + offset));
  $display("[%0d] %s: commit in cycle %0d, update issued in cycle %0d, rst_ni low in cycle %0d (issue + %0d)",
           cycle, test_name, commit_cycle, issue_cycle, issue_cycle + offset, offset);

  // Check the reset values during the sweep
  while (reset_cycles_left > 0 || since_release < 1) @(cycle_end);
  reg_read(KeyRegStatus, data);
  test_check(data == reg_key(KeyStatusReset), $sformatf("reset: STATUS 0x%08h during the sweep", data));
  reg_read(KeyRegCtrl, data);
  test_check(data == reg_key(KeyCtrlReset), $sformatf("reset: CTRL 0x%08h after the reset", data));
  reg_read(KeyRegCaps, data);
  test_check(data == reg_key(KeyCapsReset), $sformatf("reset: CAPS 0x%08h after the reset", data));

  // Enable, then check that no line and no event is left
  wait_sweep();
  set_mode(1, 0, 1, 0);
  reg_read(KeyRegStatus, data);
  test_check(data == 0, $sformatf("reset: STATUS 0x%08h after the sweep", data));
  expect_occupancy(0, 0, "reset: after the sweep");
  reset_expect_counters(0, 0, "after the sweep");

  // Look up the same PC, which must miss
  reset_lookup(rob_id, rsp, presented);
  test_check(rsp.vpq_valid && rsp.reason == ReasonTagMiss, $sformatf(
             "reset: lookup of the same pc in cycle %0d after the sweep got %s, expected tag miss",
             presented, rsp_text(rsp)));
  $display("[%0d] %s: lookup of the same pc after the sweep got %s", cycle, test_name,
           rsp_text(rsp));

  // Free its entry without training, then count the one miss
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: rob_id};
  wait_cycles(4);
  reset_expect_counters(1, 1, "after the lookup");
  expect_occupancy(0, 0, "reset: after the lookup");
endtask

task automatic run_reset_test(string name, output bit found);
  found = 1;
  case (name)
    "reset_issue_plus1": test_reset_after_issue(1);
    "reset_issue_plus2": test_reset_after_issue(2);
    "reset_issue_plus3": test_reset_after_issue(3);
    "reset_issue_plus4": test_reset_after_issue(4);
    default: found = 0;
  endcase
endtask
