// Mispredicts that the ROB age compare does not order

localparam bit [DomainBits-1:0] TieDomain = 12;
localparam bit [63:0] TiePc = 64'h0000_0000_0051_2c48;
localparam bit [63:0] TieValue = 64'h2468_ace0_1357_9bdf;

// Writeback of one port: the ROB id it carries and the load whose VPQ entry it names
typedef struct {
  bit valid;
  bit [RobIdBits-1:0] rob_id;
  bit [RobIdBits-1:0] entry_of;
} tie_wb_t;

// Loads looked up in each round, one per port
bit [RobIdBits-1:0] tie_loads[NumLookupPorts] = '{9'h003, 9'h005, 9'h007};

// Train thread 0's one load until its lookups predict
task automatic tie_train();
  core.loads[0].delete();
  core.add_load(0, TiePc, PatternConstant, TieValue, 0, 0);
  core.domain[0] = TieDomain;
  core.thread_percent = '{100, 0};
  core.port_mask = 3'b001;
  core.lookup_percent = 30;
  core.gap_percent = 0;
  core.branch_percent = 0;
  core.flush_percent = 0;
  core.wb_percent = 100;
  core.commit_percent = 100;
  core.consume_percent = 100;
  core.lookups_on = 1;
  start_block(0);
  for (int waited = 0; waited < 3000 && core.predicted_seen[0] < 20; waited++) @(cycle_end);
  $display("[%0d] %s: load of pc 0x%0h predicted %0d times", cycle, test_name, TiePc,
           core.predicted_seen[0]);
  test_check(core.predicted_seen[0] >= 20, "wb tie: the trained load was not predicted 20 times");
  drain();
  core.port_mask = '1;
  core.wb_on = 0;
  core.commit_on = 0;
endtask

// Look up the three loads in one cycle, write back on up to three ports in one cycle with consumed
// set and every value wrong, and compare the report of the next cycle with the expected port
task automatic tie_round(string what, tie_wb_t wb[NumWbPorts], int expected_port);
  int position;
  bit [VpqIdxBits-1:0] entry[NumWbPorts];
  hlv_mispredict_t report;
  hlv_mispredict_t expected;
  string text;

  // Look up the three loads
  core.forced_value[0] = TieValue;
  for (int p = 0; p < NumLookupPorts; p++) begin
    core.forced_lookup_valid[p] = 1;
    core.forced_lookup[p] = '{
        valid: 1,
        thread: 0,
        domain: TieDomain,
        pc: TiePc,
        rob_id: tie_loads[p]
    };
  end
  wait_cycles(4);
  foreach (tie_loads[p]) begin
    position = window_find(tie_loads[p]);
    test_check(position >= 0 && core.rob[0][position].predicted, $sformatf(
               "%s: load 0x%03h was not predicted", what, tie_loads[p]));
  end

  // Write back on every port in one cycle
  text = "";
  for (int p = 0; p < NumWbPorts; p++) begin
    entry[p] = '0;
    if (!wb[p].valid) continue;
    position = window_find(wb[p].entry_of);
    if (position < 0) continue;
    entry[p] = core.rob[0][position].vpq_idx;
    core.forced_wb_valid[p] = 1;
    core.forced_wb[p] = '{
        valid: 1,
        thread: 0,
        vpq_idx: entry[p],
        rob_id: wb[p].rob_id,
        consumed: 1,
        value: ~core.rob[0][position].pred_value
    };
    text = {text, $sformatf(" port %0d 0x%03h entry %0d", p, wb[p].rob_id, entry[p])};
    if (wb[p].rob_id != wb[p].entry_of) text = {text, " (fails its check)"};
  end
  @(cycle_end);
  $display("[%0d] %s: writebacks in cycle %0d:%s", cycle, test_name, cycle - 1, text);

  // Report in the next cycle
  @(cycle_end);
  report = last_out.mispredict[0];
  expected = '{valid: 1, rob_id: wb[expected_port].rob_id, vpq_idx: entry[expected_port]};
  $display("[%0d] %s: %s, report valid %0d rob_id 0x%03h entry %0d, expected port %0d (0x%03h entry %0d)",
           cycle, test_name, what, report.valid, report.rob_id, report.vpq_idx, expected_port,
           expected.rob_id, expected.vpq_idx);
  test_check(report.valid, $sformatf("%s: no mispredict report for thread 0 in cycle %0d", what,
                                     cycle - 1));
  test_check(!report.valid || (report.rob_id == expected.rob_id && report.vpq_idx == expected.vpq_idx),
             $sformatf("%s: report names 0x%03h entry %0d, expected port %0d with 0x%03h entry %0d",
                       what, report.rob_id, report.vpq_idx, expected_port, expected.rob_id,
                       expected.vpq_idx));
  test_check(!last_out.mispredict[1].valid, $sformatf("%s: report for thread 1", what));

  // Squash the three loads, which frees their entries without training
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: tie_loads[0]};
  wait_cycles(4);
endtask

// Loads 0x003, 0x005 and 0x007 predict. A writeback with ROB id 0x105 names the entry of 0x005,
// so it fails its check and is a mispredict whose id the age compare orders neither way with
// 0x005, while 0x105 is older than 0x003 and younger than 0x007. The report must be the lowest
// port that no other mispredict of the cycle is older than.
task automatic test_mispredict_wrap_tie();
  tie_wb_t wb[NumWbPorts];
  ext_directed_core();
  tie_train();

  // Three mispredicts in a total order: the oldest, 0x003, on port 1
  wb = '{'{1, 9'h007, 9'h007}, '{1, 9'h003, 9'h003}, '{1, 9'h005, 9'h005}};
  tie_round("ordered", wb, 1);

  // Only the two ids that tie: the lower port
  wb = '{'{1, 9'h105, 9'h005}, '{1, 9'h005, 9'h005}, '{0, 9'h000, 9'h000}};
  tie_round("tie of two", wb, 0);

  // Case A: 0x003 beats 0x005 and 0x105 beats 0x003, so only 0x105 has no older mispredict
  wb = '{'{1, 9'h005, 9'h005}, '{1, 9'h105, 9'h005}, '{1, 9'h003, 9'h003}};
  tie_round("case A", wb, 1);

  // Case B: 0x007 beats 0x105 and 0x005 beats 0x007, so only 0x005 has no older mispredict
  wb = '{'{1, 9'h105, 9'h005}, '{1, 9'h005, 9'h005}, '{1, 9'h007, 9'h007}};
  tie_round("case B", wb, 1);
endtask

task automatic run_wb_tie_test(string name, output bit found);
  found = 1;
  case (name)
    "mispredict_wrap_tie": test_mispredict_wrap_tie();
    default: found = 0;
  endcase
endtask
