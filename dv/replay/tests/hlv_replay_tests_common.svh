// Common steps of the directed replay tests

// Bits of ERRORS, at 4 T + kind
localparam int unsigned KindNoCredit = 0;
localparam int unsigned KindVerdict = 1;
localparam int unsigned KindOverwrite = 2;
localparam int unsigned KindIssue = 3;

localparam logic [31:0] StatusReset = 32'h0001_0100;

// Inputs of the next cycle, outputs of the last one
hlv_replay_tb_in_t stim;
hlv_replay_tb_out_t seen;
int unsigned now;
int unsigned dispatch_used;
int unsigned issue_used;
int unsigned verdict_used;

// Dispatched instructions, and what the request slots showed
hlv_replay_dispatch_t program_table[int];
int unsigned shown_total[int];
int unsigned accepted_total[int];
int unsigned first_shown[int];
int unsigned slots_shown[2];

function automatic int entry_key(bit thread, int rob);
  return int'(thread) * 512 + rob;
endfunction

function automatic void clear_stim();
  stim = idle_in();
  dispatch_used = 0;
  issue_used = 0;
  verdict_used = 0;
endfunction

// Queue one dispatch in the next free slot (program order = call order)
function automatic void put_dispatch(bit thread, int rob, int dst, bit predicted = 0,
                                     int src0 = -1, int src1 = -1, int src2 = -1);
  hlv_replay_dispatch_t entry;
  int sources[NumSources];
  sources[0] = src0;
  sources[1] = src1;
  sources[2] = src2;
  entry = '0;
  entry.valid = 1;
  entry.thread = thread;
  entry.rob_id = rob_id_t'(rob);
  entry.dst_valid = dst >= 0;
  entry.dst = dst >= 0 ? preg_id_t'(dst) : '0;
  for (int i = 0; i < NumSources; i++) begin
    entry.src_valid[i] = sources[i] >= 0;
    entry.src[i] = sources[i] >= 0 ? preg_id_t'(sources[i]) : '0;
  end
  entry.predicted = predicted;
  if (dispatch_used >= NumDispatch) begin
    check(0, "test asked for a fifth dispatch slot");
    return;
  end
  stim.dispatch[dispatch_used] = entry;
  dispatch_used++;
  program_table[entry_key(thread, rob)] = entry;
endfunction

// Queue one issue report with explicit registers
function automatic void put_issue_raw(hlv_replay_issue_t report);
  if (issue_used >= NumIssue) begin
    check(0, "test asked for a seventh issue slot");
    return;
  end
  stim.issue[issue_used] = report;
  issue_used++;
endfunction

// Queue the issue report of a dispatched instruction
function automatic void put_issue(bit thread, int rob);
  hlv_replay_dispatch_t entry;
  hlv_replay_issue_t report;
  if (!program_table.exists(entry_key(thread, rob))) begin
    check(0, $sformatf("test issues T%0d ROB %0d, never dispatched", thread, rob));
    return;
  end
  entry = program_table[entry_key(thread, rob)];
  report = '0;
  report.valid = 1;
  report.thread = thread;
  report.rob_id = entry.rob_id;
  report.dst_valid = entry.dst_valid;
  report.dst = entry.dst;
  report.src_valid = entry.src_valid;
  report.src = entry.src;
  put_issue_raw(report);
endfunction

function automatic void put_verdict(bit thread, int rob, bit mispredict);
  if (verdict_used >= NumVerdict) begin
    check(0, "test asked for a fourth verdict port");
    return;
  end
  stim.verdict[verdict_used] = '{valid: 1'b1, thread: thread, rob_id: rob_id_t'(rob),
                                 mispredict: mispredict};
  verdict_used++;
endfunction

function automatic void put_flush(bit thread, int rob);
  stim.flush[thread] = '{valid: 1'b1, rob_id: rob_id_t'(rob)};
endfunction

function automatic void put_ready(logic [NumSlots-1:0] ready);
  stim.request_ready = ready;
endfunction

// Accept only the listed entries. Requests are registered, so the slots of the
// coming cycle can be read from the ports before its inputs are applied.
function automatic void put_accept(bit thread, int robs[$]);
  for (int i = 0; i < NumSlots; i++) begin
    if (!request_o[i].valid || request_o[i].thread != thread) continue;
    foreach (robs[j]) if (request_o[i].rob_id == rob_id_t'(robs[j])) stim.request_ready[i] = 1;
  end
endfunction

function automatic void put_bus(bit enable, bit write, logic [11:0] address, logic [31:0] data,
                                logic [3:0] strobe = 4'hF, logic [2:0] protection = 3'b001);
  stim.psel = 1;
  stim.penable = enable;
  stim.pwrite = write;
  stim.paddr = address;
  stim.pwdata = data;
  stim.pstrb = strobe;
  stim.pprot = protection;
endfunction

// Run one cycle with the queued inputs and record the request slots
task automatic advance();
  int key;
  tick(stim, seen);
  for (int i = 0; i < NumSlots; i++) begin
    if (seen.request[i].valid) begin
      key = entry_key(seen.request[i].thread, int'(seen.request[i].rob_id));
      if (!shown_total.exists(key)) begin
        shown_total[key] = 0;
        accepted_total[key] = 0;
        first_shown[key] = now;
      end
      shown_total[key]++;
      slots_shown[seen.request[i].thread]++;
      if (stim.request_ready[i]) accepted_total[key]++;
    end
  end
  now++;
  clear_stim();
endtask

task automatic advance_idle(int unsigned cycles, logic [NumSlots-1:0] ready = '0);
  repeat (cycles) begin
    put_ready(ready);
    advance();
  end
endtask

// Reset the engine and wait for ready_o
task automatic start_test(string name);
  int unsigned waited;
  $display("directed %s: reset", name);
  program_table.delete();
  shown_total.delete();
  accepted_total.delete();
  first_shown.delete();
  slots_shown = '{0, 0};
  clear_stim();
  reset_dut(3);
  now = 0;
  waited = 0;
  do begin
    advance();
    waited++;
  end while (!seen.ready && waited < 4);
  check(seen.ready, "ready_o still low four cycles after reset");
  $display("directed %s: running from cycle %0d", name, now);
endtask

task automatic finish_test(string name);
  $display("directed %s: done at cycle %0d", name, now);
endtask

// Request slots of the last cycle
function automatic bit shows(bit thread, int rob);
  for (int i = 0; i < NumSlots; i++) begin
    if (seen.request[i].valid && seen.request[i].thread == thread &&
        seen.request[i].rob_id == rob_id_t'(rob))
      return 1;
  end
  return 0;
endfunction

function automatic int unsigned shown_of(bit thread);
  int unsigned count = 0;
  for (int i = 0; i < NumSlots; i++) count += seen.request[i].valid && seen.request[i].thread == thread;
  return count;
endfunction

function automatic int unsigned shown_all();
  return shown_of(0) + shown_of(1);
endfunction

function automatic int unsigned times_shown(bit thread, int rob);
  int key = entry_key(thread, rob);
  return shown_total.exists(key) ? shown_total[key] : 0;
endfunction

function automatic int unsigned times_accepted(bit thread, int rob);
  int key = entry_key(thread, rob);
  return accepted_total.exists(key) ? accepted_total[key] : 0;
endfunction

// Check the exact set of requests of one thread in the last cycle
function automatic void expect_shown(bit thread, int robs[$], string what);
  string listed = "";
  bit match = shown_of(thread) == robs.size();
  foreach (robs[i]) match &= shows(thread, robs[i]);
  for (int i = 0; i < NumSlots; i++) begin
    if (seen.request[i].valid)
      listed = {listed, $sformatf(" T%0d:%0d", seen.request[i].thread, seen.request[i].rob_id)};
  end
  check(match, $sformatf("%s: T%0d requests expected %p, slots show%s", what, thread, robs, listed));
endfunction

// The barrier names the instruction after the mispredicted load
function automatic void expect_barrier(bit thread, bit valid, int load_rob, string what);
  rob_id_t barrier_rob = rob_id_t'(load_rob + 1);
  check(seen.barrier[thread].valid == valid &&
            (!valid || seen.barrier[thread].rob_id == barrier_rob),
        $sformatf("%s: barrier T%0d valid %0b ROB %0d, expected valid %0b ROB %0d", what, thread,
                  seen.barrier[thread].valid, seen.barrier[thread].rob_id, valid,
                  valid ? barrier_rob : rob_id_t'(0)));
endfunction

function automatic void expect_refetch(bit thread, bit valid, int rob, string what);
  check(seen.refetch[thread].valid == valid &&
            (!valid || seen.refetch[thread].rob_id == rob_id_t'(rob)),
        $sformatf("%s: refetch T%0d valid %0b ROB %0d, expected valid %0b ROB %0d", what, thread,
                  seen.refetch[thread].valid, seen.refetch[thread].rob_id, valid, rob));
endfunction

function automatic void expect_credit(bit thread, int value, string what);
  check(int'(seen.credit[thread]) == value,
        $sformatf("%s: credit T%0d %0d, expected %0d", what, thread, seen.credit[thread], value));
endfunction

// APB access of setup and access phases, the access held until pready
task automatic bus_access(bit write, logic [11:0] address, logic [31:0] data,
                          output logic [31:0] read_data, output bit error,
                          input logic [3:0] strobe = 4'hF, input logic [2:0] protection = 3'b001);
  int unsigned waited = 0;
  put_bus(0, write, address, data, strobe, protection);
  advance();
  do begin
    put_bus(1, write, address, data, strobe, protection);
    advance();
    waited++;
  end while (!seen.pready && waited < 16);
  check(seen.pready, $sformatf("APB access to 0x%03h never completed", address));
  read_data = seen.prdata;
  error = seen.pslverr;
endtask

task automatic read_register(logic [11:0] address, output logic [31:0] data);
  bit error;
  bus_access(0, address, '0, data, error);
  check(!error, $sformatf("PSLVERR on read of 0x%03h", address));
endtask

task automatic write_register(logic [11:0] address, logic [31:0] data);
  logic [31:0] ignored;
  bit error;
  bus_access(1, address, data, ignored, error);
  check(!error, $sformatf("PSLVERR on write of 0x%03h", address));
endtask

// Read a 48-bit counter, low half first
task automatic read_counter(bit thread, int unsigned index, output logic [47:0] value);
  logic [31:0] low;
  logic [31:0] high;
  read_register(replay_counter_address(thread, index, 0), low);
  read_register(replay_counter_address(thread, index, 1), high);
  check(high[31:16] == 0, $sformatf("CNT%0d_HI of T%0d has reserved bits 0x%08h", index, thread, high));
  value = {high[15:0], low};
endtask

task automatic expect_counter(bit thread, int unsigned index, longint expected, string what);
  logic [47:0] value;
  read_counter(thread, index, value);
  check(value == 48'(expected), $sformatf("%s: counter %0d of T%0d is %0d, expected %0d", what,
                                          index, thread, value, expected));
endtask

task automatic expect_register(logic [11:0] address, logic [31:0] expected, string what);
  logic [31:0] value;
  read_register(address, value);
  check(value == expected, $sformatf("%s: register 0x%03h is 0x%08h, expected 0x%08h", what,
                                     address, value, expected));
endtask

function automatic logic [31:0] error_bit(bit thread, int unsigned kind);
  return 32'h1 << (4 * thread + kind);
endfunction

// Dispatch several instructions four a cycle, each a predicted load without sources
task automatic dispatch_loads(bit thread, int first_rob, int count, int first_dst);
  for (int i = 0; i < count; i++) begin
    put_dispatch(thread, first_rob + i, first_dst + i, 1);
    if (dispatch_used == NumDispatch || i == count - 1) advance();
  end
endtask

// Issue dispatched instructions six a cycle
task automatic issue_all(bit thread, int robs[$]);
  foreach (robs[i]) begin
    put_issue(thread, robs[i]);
    if (issue_used == NumIssue || i == robs.size() - 1) advance();
  end
endtask

// Give correct verdicts three a cycle
task automatic correct_verdicts(bit thread, int robs[$]);
  foreach (robs[i]) begin
    put_verdict(thread, robs[i], 0);
    if (verdict_used == NumVerdict || i == robs.size() - 1) advance();
  end
endtask

// Accept every request until no slot and no barrier has been valid for a while
task automatic drain(int unsigned limit = 200);
  int unsigned quiet = 0;
  int unsigned spent = 0;
  while (quiet < 4 && spent < limit) begin
    put_ready('1);
    advance();
    spent++;
    if (shown_all() == 0 && !seen.barrier[0].valid && !seen.barrier[1].valid) quiet++;
    else quiet = 0;
  end
  check(quiet >= 4, $sformatf("requests or barriers still up after %0d cycles", limit));
endtask

function automatic void expect_never_shown(bit thread, int rob, string what);
  check(times_shown(thread, rob) == 0,
        $sformatf("%s: T%0d ROB %0d was requested %0d times, expected never", what, thread, rob,
                  times_shown(thread, rob)));
endfunction

function automatic void expect_accepted_once(bit thread, int rob, string what);
  check(times_accepted(thread, rob) == 1,
        $sformatf("%s: T%0d ROB %0d accepted %0d times, expected once", what, thread, rob,
                  times_accepted(thread, rob)));
endfunction
