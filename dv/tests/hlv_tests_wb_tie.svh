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

typedef bit [RobIdBits-1:0] tie_loads_t[NumLookupPorts];

// Loads looked up in each round, one per port
tie_loads_t tie_loads = '{9'h003, 9'h005, 9'h007};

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
task automatic tie_round(string what, tie_loads_t loads, tie_wb_t wb[NumWbPorts],
                         int expected_port);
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
        rob_id: loads[p]
    };
  end
  wait_cycles(4);
  foreach (loads[p]) begin
    position = window_find(loads[p]);
    test_check(position >= 0 && core.rob[0][position].predicted, $sformatf(
               "%s: load 0x%03h was not predicted", what, loads[p]));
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
  core.forced_flush[0] = '{valid: 1, rob_id: loads[0]};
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
  tie_round("ordered", tie_loads, wb, 1);

  // Only the two ids that tie: the lower port
  wb = '{'{1, 9'h105, 9'h005}, '{1, 9'h005, 9'h005}, '{0, 9'h000, 9'h000}};
  tie_round("tie of two", tie_loads, wb, 0);

  // Case A: 0x003 beats 0x005 and 0x105 beats 0x003, so only 0x105 has no older mispredict
  wb = '{'{1, 9'h005, 9'h005}, '{1, 9'h105, 9'h005}, '{1, 9'h003, 9'h003}};
  tie_round("case A", tie_loads, wb, 1);

  // Case B: 0x007 beats 0x105 and 0x005 beats 0x007, so only 0x005 has no older mispredict
  wb = '{'{1, 9'h105, 9'h005}, '{1, 9'h005, 9'h005}, '{1, 9'h007, 9'h007}};
  tie_round("case B", tie_loads, wb, 1);
endtask

// Port orders of three writebacks, as positions in a list of three
int tie_orders[6][NumWbPorts] = '{
    '{0, 1, 2},
    '{0, 2, 1},
    '{1, 0, 2},
    '{1, 2, 0},
    '{2, 0, 1},
    '{2, 1, 0}
};

function automatic string tie_order_text(tie_wb_t wb[NumWbPorts]);
  string text;
  text = "";
  for (int p = 0; p < NumWbPorts; p++)
    text = {text, p == 0 ? "" : " ", $sformatf("0x%03h", wb[p].rob_id)};
  return text;
endfunction

// Read the protocol errors of thread 0, which every failing writeback adds one to
task automatic tie_protocol_errors(output longint value);
  wait_cycles(2);
  counter_read(0, CntDropProtocol, value);
endtask

// Run one round per port order of the three writebacks in the list. The writeback at position
// due is expected, or the one on port 0 when due is negative.
task automatic tie_all_orders(string what, tie_loads_t loads, tie_wb_t list[NumWbPorts], int due);
  tie_wb_t wb[NumWbPorts];
  int expected_port;
  int failing;
  longint errors_before;
  longint errors_after;
  failing = 0;
  foreach (list[i]) if (list[i].rob_id != list[i].entry_of) failing++;
  tie_protocol_errors(errors_before);

  // One round per order
  foreach (tie_orders[k]) begin
    expected_port = 0;
    for (int p = 0; p < NumWbPorts; p++) begin
      wb[p] = list[tie_orders[k][p]];
      if (tie_orders[k][p] == due) expected_port = p;
    end
    tie_round($sformatf("%s, ports 0 to 2 %s", what, tie_order_text(wb)), loads, wb, expected_port);
  end

  // Count one protocol error per failing writeback
  tie_protocol_errors(errors_after);
  $display("[%0d] %s: %s, DROP_PROTOCOL rose by %0d, expected %0d", cycle, test_name, what,
           errors_after - errors_before, failing * $size(tie_orders));
  test_check(errors_after - errors_before == failing * $size(tie_orders), $sformatf(
             "%s: DROP_PROTOCOL rose by %0d, expected %0d", what, errors_after - errors_before,
             failing * $size(tie_orders)));
endtask

// 0x003 is older than 0x005 and younger than 0x105, and 0x105 (a failing writeback that names
// the entry of 0x005) compares neither way with 0x005. Only 0x105 has no older mispredict.
task automatic test_mispredict_wrap_tie_orders();
  tie_wb_t list[NumWbPorts];
  ext_directed_core();
  tie_train();
  list = '{'{1, 9'h005, 9'h005}, '{1, 9'h105, 9'h005}, '{1, 9'h003, 9'h003}};
  tie_all_orders("0x105 due", tie_loads, list, 1);
endtask

// 0x007 is younger than 0x005 and older than 0x105, which ties with 0x005. Only 0x005 has no
// older mispredict, and it sits on the highest port.
task automatic test_mispredict_wrap_tie_between();
  tie_wb_t wb[NumWbPorts];
  longint errors_before;
  longint errors_after;
  ext_directed_core();
  tie_train();
  tie_protocol_errors(errors_before);
  wb = '{'{1, 9'h105, 9'h005}, '{1, 9'h007, 9'h007}, '{1, 9'h005, 9'h005}};
  tie_round("0x005 due, ports 0 to 2 0x105 0x007 0x005", tie_loads, wb, 2);
  tie_protocol_errors(errors_after);
  $display("[%0d] %s: 0x005 due, DROP_PROTOCOL rose by %0d, expected 1", cycle, test_name,
           errors_after - errors_before);
  test_check(errors_after - errors_before == 1, $sformatf(
             "0x005 due: DROP_PROTOCOL rose by %0d, expected 1", errors_after - errors_before));
endtask

// Loads 0x000, 0x090 and 0x0c8 are in flight. 0x000 is older than 0x0c8, 0x0c8 is older than
// 0x190 (a failing writeback that names the entry of 0x090), and 0x190 is older than 0x000.
// Every mispredict has an older one, so the lowest port is due.
task automatic test_mispredict_age_cycle();
  tie_loads_t loads;
  tie_wb_t list[NumWbPorts];
  ext_directed_core();
  tie_train();
  loads = '{9'h000, 9'h090, 9'h0c8};
  list = '{'{1, 9'h000, 9'h000}, '{1, 9'h0c8, 9'h0c8}, '{1, 9'h190, 9'h090}};
  tie_all_orders("lowest port due", loads, list, -1);
endtask

task automatic run_wb_tie_test(string name, output bit found);
  found = 1;
  case (name)
    "mispredict_wrap_tie": test_mispredict_wrap_tie();
    "mispredict_wrap_tie_orders": test_mispredict_wrap_tie_orders();
    "mispredict_wrap_tie_between": test_mispredict_wrap_tie_between();
    "mispredict_age_cycle": test_mispredict_age_cycle();
    default: found = 0;
  endcase
endtask
