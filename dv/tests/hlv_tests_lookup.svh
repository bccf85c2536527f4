// Lookup port tests

localparam bit [63:0] PortPcBase = 64'h0000_0000_0060_0102;
localparam bit [DomainBits-1:0] PortDomainInval = 9;

// Two lookups of thread 0 in one cycle on ports 0 and 1. Port 0 carries the younger ROB id, so a
// flush of it in the same cycle leaves port 1 alive
task automatic port_pair(bit [DomainBits-1:0] low_domain, bit [63:0] low_pc,
                         bit [DomainBits-1:0] high_domain, bit [63:0] high_pc, bit flush_low,
                         output hlv_lookup_rsp_t low_rsp, output hlv_lookup_rsp_t high_rsp);
  bit [RobIdBits-1:0] older;
  longint presented;
  tb_ext_pair_t pair;
  older = core.next_rob_id[0];
  core.forced_lookup_valid[0] = 1;
  core.forced_lookup[0] = '{
      valid: 1,
      thread: 0,
      domain: low_domain,
      pc: low_pc,
      rob_id: older + 1
  };
  core.forced_lookup_valid[1] = 1;
  core.forced_lookup[1] = '{
      valid: 1,
      thread: 0,
      domain: high_domain,
      pc: high_pc,
      rob_id: older
  };
  core.forced_value[0] = 64'h0000_0000_00AB_0000 + 64'(older);
  if (flush_low) begin
    core.forced_flush_valid[0] = 1;
    core.forced_flush[0] = '{valid: 1, rob_id: older + 1};
  end
  presented = cycle;
  @(cycle_end);

  // Put the ROB model back in age order, which takes loads in port order
  if (flush_low) begin
    foreach (core.rob[0][i])
    if (core.rob[0][i].rob_id == older + 1 && core.rob[0][i].lookup_cycle == presented) begin
      core.rob[0].delete(i);
      break;
    end
  end else begin
    tb_rob_entry_t younger;
    younger = core.rob[0][$-1];
    core.rob[0][$-1] = core.rob[0][$];
    core.rob[0][$] = younger;
    core.next_rob_id[0] = older + 2;
  end
  wait_cycles(4);
  low_rsp  = '0;
  high_rsp = '0;
  if (ext_find_pair(0, older + 1, pair)) low_rsp = pair.rsp;
  else test_check(0, $sformatf("port 0 lookup of cycle %0d not recorded", presented));
  if (ext_find_pair(0, older, pair)) high_rsp = pair.rsp;
  else test_check(0, $sformatf("port 1 lookup of cycle %0d not recorded", presented));
  $display("[%0d] %s: port 0 %s, port 1 %s", cycle, test_name, rsp_text(low_rsp), rsp_text(high_rsp
           ));
endtask

function automatic string rsp_text(hlv_lookup_rsp_t rsp);
  return rsp.valid ? reason_name(rsp.reason) : "no response";
endfunction

function automatic void expect_reason(hlv_lookup_rsp_t rsp, hlv_reason_e reason, string what);
  test_check(rsp.valid && rsp.reason == reason, $sformatf(
             "%s: %s, expected %s", what, rsp_text(rsp), reason_name(reason)));
endfunction

// Lower ports that are killed, suppressed or refused an entry still take their read port
task automatic ports_before_checks(bit sharing);
  hlv_lookup_rsp_t low;
  hlv_lookup_rsp_t high;
  bit [63:0] same_set_pc;
  bit [63:0] same_bank_pc;
  bit [63:0] other_bank_pc;
  bit [63:0] conflict_pc;
  string mode;
  longint inval_cycle;
  int waited;
  mode = sharing ? "shared" : "partitioned";

  // Sets of one bank, and one of the next bank
  same_set_pc = PortPcBase + (64'h1 << 20);
  same_bank_pc = PortPcBase + 64'h10;
  other_bank_pc = PortPcBase + 64'h2;
  conflict_pc = sharing ? same_bank_pc : same_set_pc;
  $display("[%0d] %s: %s mode, sets %0d and %0d share bank %0d", cycle, test_name, mode, pc_set(
           PortPcBase), pc_set(conflict_pc), pc_bank(PortPcBase));

  // Admitted lower port
  ext_quiesce();
  port_pair(0, PortPcBase, 0, conflict_pc, 0, low, high);
  test_check(low.valid && low.vpq_valid && low.reason != ReasonBankConflict, $sformatf(
             "%s, admitted: port 0 reason %s", mode, reason_name(low.reason)));
  expect_reason(high, ReasonBankConflict, $sformatf("%s, admitted lower port: port 1", mode));

  // Lower port killed by a flush in the same cycle
  ext_quiesce();
  port_pair(0, PortPcBase, 0, conflict_pc, 1, low, high);
  test_check(!low.valid, $sformatf("%s, killed lower port: port 0 answered", mode));
  expect_reason(high, ReasonBankConflict, $sformatf("%s, killed lower port: port 1", mode));
  test_check(high.vpq_valid, $sformatf("%s, killed lower port: port 1 got no VPQ entry", mode));

  // Killed lower port in another bank leaves port 1 its port
  ext_quiesce();
  port_pair(0, other_bank_pc, 0, conflict_pc, 1, low, high);
  test_check(!low.valid, $sformatf("%s, killed lower port, other bank: port 0 answered", mode));
  test_check(high.valid && high.vpq_valid && high.reason != ReasonBankConflict, $sformatf(
             "%s, killed lower port, other bank: port 1 %s", mode, rsp_text(high)));

  // Lower port suppressed by a running walk, same PC in another domain on port 1
  ext_quiesce();
  ext_inval(PortDomainInval, inval_cycle);
  port_pair(PortDomainInval, PortPcBase, 0, PortPcBase, 0, low, high);
  expect_reason(low, ReasonSuppressed, $sformatf("%s, suppressed lower port: port 0", mode));
  expect_reason(high, ReasonBankConflict, $sformatf("%s, suppressed lower port: port 1", mode));
  test_check(high.vpq_valid, $sformatf("%s, suppressed lower port: port 1 got no VPQ entry", mode));
  ext_wait_walk_idle(4000, waited);

  // Lower port refused an entry: port 1 of the thread is refused as well, which comes first in
  // the reason order, and thread 1 on port 2 keeps its own read port
  ext_quiesce();
  refused_entry_case(mode, conflict_pc);
endtask

// Thread 0 holds its 32 entries while all three ports look up one bank
task automatic refused_entry_case(string mode, bit [63:0] conflict_pc);
  bit [RobIdBits-1:0] first;
  bit [RobIdBits-1:0] rob_id;
  bit [RobIdBits-1:0] thread1_rob_id;
  tb_ext_pair_t pair;
  hlv_lookup_rsp_t rsp[NumLookupPorts];
  longint presented;
  core.wb_on = 0;
  core.commit_on = 0;
  first = core.next_rob_id[0];
  for (int i = 0; i < VpqPerThreadTb; i++)
    ext_lookup(0, 0, PortPcBase + (64'(i + 2) << 20), 64'h5A00 + 64'(i), rob_id);
  wait_cycles(4);
  test_check(
      model.used[0] == VpqPerThreadTb, $sformatf(
      "%s, refused: thread 0 holds %0d entries, %0d expected", mode, model.used[0], VpqPerThreadTb
      ));
  rob_id = core.next_rob_id[0];
  thread1_rob_id = core.next_rob_id[1];
  core.forced_lookup_valid[0] = 1;
  core.forced_lookup[0] = '{valid: 1, thread: 0, domain: 0, pc: PortPcBase, rob_id: rob_id};
  core.forced_lookup_valid[1] = 1;
  core.forced_lookup[1] = '{
      valid: 1,
      thread: 0,
      domain: 0,
      pc: conflict_pc,
      rob_id: rob_id + 1
  };
  core.forced_lookup_valid[2] = 1;
  core.forced_lookup[2] = '{
      valid: 1,
      thread: 1,
      domain: 1,
      pc: PortPcBase,
      rob_id: thread1_rob_id
  };
  presented = cycle;
  @(cycle_end);
  wait_cycles(4);
  for (int p = 0; p < NumLookupPorts; p++) rsp[p] = '0;
  if (ext_find_pair(0, rob_id, pair)) rsp[0] = pair.rsp;
  if (ext_find_pair(0, rob_id + 1, pair)) rsp[1] = pair.rsp;
  if (ext_find_pair(1, thread1_rob_id, pair)) rsp[2] = pair.rsp;
  $display("[%0d] %s: thread 0 full, port 0 %s, port 1 %s, thread 1 on port 2 %s", cycle,
           test_name, rsp_text(rsp[0]), rsp_text(rsp[1]), rsp_text(rsp[2]));
  expect_reason(rsp[0], ReasonNoVpq, $sformatf("%s, refused: port 0", mode));
  expect_reason(rsp[1], ReasonNoVpq, $sformatf("%s, refused: port 1", mode));
  test_check(
      rsp[2].valid && rsp[2].vpq_valid && !(rsp[2].reason inside {ReasonBankConflict, ReasonNoVpq}),
      $sformatf("%s, refused: thread 1 on port 2 got %s", mode, rsp_text(rsp[2])));

  // Free thread 0's entries without training
  core.forced_flush_valid[0] = 1;
  core.forced_flush[0] = '{valid: 1, rob_id: first};
  @(cycle_end);
  core.wb_on = 1;
  core.commit_on = 1;
endtask

task automatic test_lookup_ports_before_checks();
  ext_monitor_start();
  ext_directed_core();
  start_block(0);
  ports_before_checks(0);
  ext_quiesce();
  ext_set_mode(1, 0, 1, 1);
  wait_sharing_effective(1);
  ports_before_checks(1);
endtask

task automatic run_lookup_test(string name, output bit found);
  found = 1;
  case (name)
    "lookup_ports_before_checks": test_lookup_ports_before_checks();
    default: found = 0;
  endcase
endtask
