// Trace-driven testbench of hlv_top

`timescale 1ns / 1ps

module tb_trace;
  import hlv_pkg::*;
  import tb_trace_regs_pkg::*;

  localparam int unsigned RobSlots = 256;
  localparam int unsigned VpqPerThread = HlvCfgDefault.VpqPerThread;
  localparam int unsigned ReadyTimeout = 100;
  localparam int unsigned InitTimeout = 2000;
  localparam int unsigned SharingTimeout = 3000;
  localparam longint unsigned StallLimit = 5000;
  localparam int unsigned DrainCycles = 400;
  localparam longint unsigned ThroughputPeriod = 20;
  localparam int unsigned ThroughputKeep = 10;
  localparam int unsigned ThroughputWarmup = 2000;
  localparam longint unsigned ThroughputWindow = 10000;
  localparam int unsigned ReportedErrors = 20;
  localparam int unsigned CommitWidth = 2;

  // Trace of one thread
  class trace_t;
    string path;
    string name;
    logic [PcBits-1:0] pc[$];
    logic [ValueBits-1:0] value[$];
    int unsigned spacing[$];

    function new(string path);
      int file;
      int fields;
      string line;
      logic [PcBits-1:0] line_pc;
      logic [ValueBits-1:0] line_value;
      int unsigned line_spacing;
      this.path = path;
      name = path.substr(0, path.len() - 1);
      for (int i = path.len() - 1; i >= 0; i--) begin
        if (path[i] == "/") begin
          name = path.substr(i + 1, path.len() - 1);
          break;
        end
      end
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open trace %s", path);
      while ($fgets(
          line, file
      ) > 0) begin
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        fields = $sscanf(line, "%h %h %d", line_pc, line_value, line_spacing);
        if (fields < 2) $fatal(1, "unparsed line in %s: %s", path, line);
        pc.push_back(line_pc);
        value.push_back(line_value);
        if (fields == 3) spacing.push_back(line_spacing);
      end
      $fclose(file);
      if (pc.size() == 0) $fatal(1, "trace %s holds no loads", path);
      if (spacing.size() != 0 && spacing.size() != pc.size()) begin
        $fatal(1, "trace %s gives instruction counts for only some loads", path);
      end
      $display("trace %s: %0d loads", path, pc.size());
    endfunction
  endclass

  // One load in the ROB model
  typedef struct {
    bit live;
    longint unsigned serial;
    int unsigned index;
    logic [RobIdBits-1:0] rob_id;
    bit responded;
    bit vpq_valid;
    logic [VpqIdxBits-1:0] vpq_idx;
    bit predicted;
    logic [ValueBits-1:0] predicted_value;
    logic [ValueBits-1:0] actual_value;
    bit written_back;
    longint unsigned wb_cycle;
  } load_t;

  typedef struct {
    bit valid;
    bit killed;
    int unsigned thread;
    logic [RobIdBits-1:0] rob_id;
    longint unsigned serial;
  } expected_rsp_t;

  typedef struct {
    longint unsigned due;
    int unsigned thread;
    logic [RobIdBits-1:0] rob_id;
    longint unsigned serial;
  } pending_wb_t;

  typedef struct {
    longint unsigned lookups;
    longint unsigned predictions;
    longint unsigned correct;
    longint unsigned incorrect;
    longint unsigned committed;
    longint unsigned no_vpq;
    longint unsigned retired;
    longint unsigned paired;
    longint unsigned double_cycles;
  } tally_t;

  typedef enum {
    KindNatural,
    KindThroughput
  } traffic_kind_e;

  typedef enum {
    PaceNone,
    PaceInstructions,
    PaceRate
  } pace_e;

  // DUT ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic ready_o;
  hlv_lookup_req_t [NumLookupPorts-1:0] lookup_req = '0;
  hlv_lookup_rsp_t [NumLookupPorts-1:0] lookup_rsp;
  hlv_wb_req_t [NumWbPorts-1:0] wb_req = '0;
  hlv_mispredict_t [NumThreads-1:0] mispredict;
  hlv_commit_req_t [NumCommitPorts-1:0] commit_req = '0;
  hlv_flush_req_t [NumThreads-1:0] flush_req = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrBits-1:0] paddr = '0;
  logic [ApbDataBits-1:0] pwdata = '0;
  logic [ApbDataBits/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [ApbDataBits-1:0] prdata;
  logic pslverr;

  hlv_top dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_o(ready_o),
      .lookup_req_i(lookup_req),
      .lookup_rsp_o(lookup_rsp),
      .wb_req_i(wb_req),
      .mispredict_o(mispredict),
      .commit_req_i(commit_req),
      .flush_req_i(flush_req),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr)
  );

  // Clock at 400 MHz
  always #1.25 clk_i = ~clk_i;

  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // Run settings
  string run_name;
  string label;
  bit shared_mode;
  traffic_kind_e kind;
  longint unsigned wb_delay;
  int unsigned window;
  longint unsigned cycle_limit;
  pace_e pace;
  int unsigned commit_width;
  int unsigned commit_permille;
  int unsigned active_threads;
  int unsigned skip_loads;
  int unsigned sample_period;

  // Thread state
  trace_t trace[NumThreads];
  bit issuing[NumThreads];
  bit looping[NumThreads];
  int unsigned next_index[NumThreads];
  logic [RobIdBits-1:0] next_rob[NumThreads];
  logic [RobIdBits-1:0] head_rob[NumThreads];
  int unsigned in_flight[NumThreads];
  load_t rob[NumThreads][RobSlots];
  tally_t tally[NumThreads];
  bit held[NumThreads*VpqPerThread];
  longint unsigned credit[NumThreads];
  bit last_held_entry[NumThreads];
  longint unsigned serial = 0;
  longint unsigned traffic_start = 0;
  longint unsigned last_progress = 0;

  // Response and report expectations
  expected_rsp_t expected[4][NumLookupPorts];
  pending_wb_t wb_queue[$];
  hlv_mispredict_t mispredict_next[NumThreads];
  hlv_mispredict_t mispredict_candidates[NumThreads][$];
  bit traffic_on = 1'b0;
  bit sampling = 1'b0;
  bit sampler_active = 1'b0;

  // Records for the throughput window and the isolation comparison
  longint unsigned window_start = 0;
  longint unsigned window_end = 0;
  longint unsigned window_wb = 0;
  longint unsigned window_lookups = 0;
  bit record_thread0 = 1'b0;
  logic [3:0] thread0_outcomes[int unsigned];

  // Register map from the software header
  logic [ApbAddrBits-1:0] reg_id;
  logic [ApbAddrBits-1:0] reg_ctrl;
  logic [ApbAddrBits-1:0] reg_caps;
  logic [ApbAddrBits-1:0] reg_status;
  logic [ApbAddrBits-1:0] reg_clear;
  logic [ApbDataBits-1:0] id_reset;
  logic [ApbDataBits-1:0] ctrl_enable;
  logic [ApbDataBits-1:0] ctrl_profile;
  logic [ApbDataBits-1:0] ctrl_sharing;
  logic [ApbDataBits-1:0] caps;
  logic [ApbDataBits-1:0] status_init_busy;
  logic [ApbDataBits-1:0] status_sharing_effective;
  logic [ApbDataBits-1:0] clear_all;
  int unsigned counter_bits;

  function automatic void load_register_map();
    reg_id = ApbAddrBits'(register_field("REG_ID"));
    reg_ctrl = ApbAddrBits'(register_field("REG_CTRL"));
    reg_caps = ApbAddrBits'(register_field("REG_CAPS"));
    reg_status = ApbAddrBits'(register_field("REG_STATUS"));
    reg_clear = ApbAddrBits'(register_field("REG_CLEAR"));
    id_reset = register_field("ID_RESET");
    ctrl_enable = register_field("CTRL_ENABLE");
    ctrl_profile = register_field("CTRL_PROFILE");
    ctrl_sharing = register_field("CTRL_SHARING");
    status_init_busy = register_field("STATUS_INIT_BUSY");
    status_sharing_effective = register_field("STATUS_SHARING_EFFECTIVE");
    clear_all = register_field("CLEAR_ALL");
    counter_bits = register_field("CNT_BITS");

    // Caps of two ways per set for each thread
    caps = (32'd2 << register_field("CAPS_CAP0_SHIFT")) |
        (32'd2 << register_field("CAPS_CAP1_SHIFT"));

    // Check the counter order against the header
    if (register_field("NUM_CNT") != NumCounters)
      $fatal(1, "the header lists another number of counters");
    for (int index = 0; index < NumCounters; index++) begin
      if (register_field({"CNT_", CounterNames[index]}) != index) begin
        $fatal(1, "counter %s is not at index %0d in the header", CounterNames[index], index);
      end
    end
  endfunction

  int unsigned check_errors = 0;
  int unsigned figures_missed = 0;

  function automatic void check_fail(string message);
    check_errors++;
    if (check_errors <= ReportedErrors) begin
      $display("CHECK FAIL cycle %0d: %s", cycle, message);
    end
  endfunction

  // Register access
  task automatic apb_access(
      input bit write, input logic [ApbAddrBits-1:0] address, input logic [ApbDataBits-1:0] data,
      output logic [ApbDataBits-1:0] read_data, output longint unsigned access_cycle);
    int unsigned waited;
    @(negedge clk_i);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = '1;
    pprot = 3'b001;
    @(negedge clk_i);
    penable = 1'b1;
    #0.2;
    waited = 0;
    while (!pready) begin
      waited++;
      if (waited > ReadyTimeout) $fatal(1, "APB access to 0x%03x never completed", address);
      @(negedge clk_i);
      #0.2;
    end
    read_data = prdata;
    access_cycle = cycle;
    if (pslverr) $fatal(1, "PSLVERR on access to 0x%03x", address);
    @(negedge clk_i);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [ApbAddrBits-1:0] address,
                           input logic [ApbDataBits-1:0] data);
    logic [ApbDataBits-1:0] unused_data;
    longint unsigned unused_cycle;
    apb_access(1'b1, address, data, unused_data, unused_cycle);
  endtask

  task automatic apb_read(input logic [ApbAddrBits-1:0] address,
                          output logic [ApbDataBits-1:0] data);
    longint unsigned unused_cycle;
    apb_access(1'b0, address, '0, data, unused_cycle);
  endtask

  // Read one 48-bit event counter, low word first
  task automatic read_counter(input int unsigned thread, input int unsigned index,
                              output longint unsigned value, output longint unsigned read_cycle);
    logic [ApbDataBits-1:0] low;
    logic [ApbDataBits-1:0] high;
    longint unsigned unused_cycle;
    apb_access(1'b0, ApbAddrBits'(tb_counter_low(thread, index)), '0, low, read_cycle);
    apb_access(1'b0, ApbAddrBits'(tb_counter_high(thread, index)), '0, high, unused_cycle);
    value = {32'(high) & ((32'd1 << (counter_bits - 32)) - 1), low};
  endtask

  task automatic read_all_counters(output longint unsigned values[NumThreads][NumCounters]);
    longint unsigned unused_cycle;
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int index = 0; index < NumCounters; index++) begin
        read_counter(thread, index, values[thread][index], unused_cycle);
      end
    end
  endtask

  // Reset the bench model
  function automatic void clear_model();
    for (int thread = 0; thread < NumThreads; thread++) begin
      issuing[thread] = 1'b0;
      looping[thread] = 1'b0;
      next_index[thread] = 0;
      next_rob[thread] = '0;
      head_rob[thread] = '0;
      in_flight[thread] = 0;
      tally[thread] = '{default: 0};
      credit[thread] = 0;
      last_held_entry[thread] = 1'b0;
      mispredict_next[thread] = '0;
      mispredict_candidates[thread].delete();
      for (int slot = 0; slot < RobSlots; slot++) rob[thread][slot].live = 1'b0;
    end
    foreach (held[entry]) held[entry] = 1'b0;
    foreach (expected[stage, port]) expected[stage][port] = '{default: 0};
    wb_queue.delete();
  endfunction

  // Reset the block and program its modes
  task automatic reset_and_program();
    logic [ApbDataBits-1:0] data;
    logic [ApbDataBits-1:0] control;
    int unsigned waited;

    traffic_on = 1'b0;
    @(negedge clk_i);
    lookup_req = '0;
    wb_req = '0;
    commit_req = '0;
    flush_req = '0;
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    clear_model();

    // Wait for ready and the initialization sweep
    waited = 0;
    while (!ready_o) begin
      if (++waited > ReadyTimeout) $fatal(1, "ready_o did not rise after reset");
      @(negedge clk_i);
    end
    apb_read(reg_id, data);
    if (data != id_reset) $fatal(1, "ID reads 0x%08x, not 0x%08x", data, id_reset);
    waited = 0;
    do begin
      apb_read(reg_status, data);
      if (++waited > InitTimeout) $fatal(1, "STATUS.INIT_BUSY did not clear");
    end while ((data & status_init_busy) != 0);

    // Program caps and modes
    control = ctrl_enable | ctrl_profile | (shared_mode ? ctrl_sharing : 32'h0);
    apb_write(reg_caps, caps);
    apb_write(reg_ctrl, control);
    apb_read(reg_ctrl, data);
    if (data != control)
      check_fail($sformatf("CTRL reads 0x%08x after writing 0x%08x", data, control));
    waited = 0;
    do begin
      apb_read(reg_status, data);
      if (++waited > SharingTimeout) $fatal(1, "STATUS.SHARING_EFFECTIVE never matched the mode");
    end while (((data & status_sharing_effective) != 0) != shared_mode);
    apb_write(reg_clear, clear_all);
    $display("cycle %0d: programmed CTRL 0x%08x CAPS 0x%08x", cycle, control, caps);
  endtask

  // Lookup ports offered to each thread in this cycle
  function automatic int unsigned lookup_budget(int unsigned thread);
    longint unsigned relative = cycle - traffic_start;
    int unsigned phase;
    int unsigned shared_slot;
    if (kind == KindNatural) begin
      return ((relative % 2) == longint'(thread)) ? 2 : 1;
    end

    // Each thread pauses while its squashed loads drain, and the other takes every port
    phase = int'(relative % ThroughputPeriod);
    if (phase < 5) return (thread == 0) ? 0 : 3;
    if (phase >= 10 && phase < 15) return (thread == 1) ? 0 : 3;
    shared_slot = (phase < 10) ? phase - 5 : phase - 10;
    return ((shared_slot % 2) == thread) ? 2 : 1;
  endfunction

  function automatic bit flush_due(int unsigned thread);
    int unsigned phase;
    if (kind != KindThroughput) return 1'b0;
    phase = int'((cycle - traffic_start) % ThroughputPeriod);
    return phase == ((thread == 0) ? 4 : 14);
  endfunction

  // Check the responses and reports of this cycle
  function automatic void observe();
    int unsigned stage = int'(cycle % 4);
    for (int port = 0; port < NumLookupPorts; port++) begin
      expected_rsp_t   expect_rsp = expected[stage][port];
      hlv_lookup_rsp_t rsp = lookup_rsp[port];
      expected[stage][port] = '{default: 0};
      if (!expect_rsp.valid || expect_rsp.killed) begin
        if (rsp.valid) check_fail($sformatf("port %0d: response without a live request", port));
        continue;
      end
      begin
        int unsigned thread = expect_rsp.thread;
        int unsigned slot = int'(expect_rsp.rob_id[RobIdBits-2:0]);
        if (!rob[thread][slot].live || rob[thread][slot].serial != expect_rsp.serial) continue;
        rob[thread][slot].responded = 1'b1;
        if (!rsp.valid || rsp.rob_id != expect_rsp.rob_id) begin
          check_fail(
              $sformatf(
              "port %0d: no response for thread %0d ROB id 0x%03x", port, thread, expect_rsp.rob_id
              ));
          continue;
        end
        tally[thread].lookups++;
        if (record_thread0 && thread == 0) begin
          thread0_outcomes[rob[thread][slot].index] = {rsp.predicted, rsp.reason};
        end
        if (rsp.predicted != (rsp.reason == ReasonPredicted)) begin
          check_fail($sformatf(
                     "port %0d: predicted %0d with reason %0d", port, rsp.predicted, rsp.reason));
        end
        if (!rsp.predicted && rsp.value != '0)
          check_fail($sformatf("port %0d: value without prediction", port));
        if (rsp.reason inside {ReasonOff, ReasonInit, ReasonSuppressed}) begin
          check_fail($sformatf("port %0d: reason %0d while enabled and idle", port, rsp.reason));
        end
        if (rsp.reason == ReasonNoVpq) tally[thread].no_vpq++;
        if (rsp.predicted) tally[thread].predictions++;
        rob[thread][slot].predicted = rsp.predicted;
        rob[thread][slot].predicted_value = rsp.value;
        if (!rsp.vpq_valid) begin
          if (rsp.vpq_idx != '0) check_fail($sformatf("port %0d: index without a VPQ entry", port));
          if (!(rsp.reason inside {ReasonOff, ReasonInit, ReasonSuppressed, ReasonNoVpq})) begin
            check_fail($sformatf("port %0d: reason %0d without a VPQ entry", port, rsp.reason));
          end
          continue;
        end
        if (int'(rsp.vpq_idx) / VpqPerThread != thread) begin
          check_fail($sformatf("port %0d: thread %0d got VPQ entry %0d", port, thread, rsp.vpq_idx
                     ));
        end
        if (held[rsp.vpq_idx])
          check_fail($sformatf("port %0d: VPQ entry %0d given twice", port, rsp.vpq_idx));
        held[rsp.vpq_idx] = 1'b1;
        rob[thread][slot].vpq_valid = 1'b1;
        rob[thread][slot].vpq_idx = rsp.vpq_idx;
        wb_queue.push_back('{due: cycle + wb_delay, thread: thread, rob_id: expect_rsp.rob_id,
                           serial: expect_rsp.serial});
      end
    end

    // Mispredict reports of the previous cycle's writebacks
    for (int thread = 0; thread < NumThreads; thread++) begin
      hlv_mispredict_t seen = mispredict[thread];
      hlv_mispredict_t wanted = mispredict_next[thread];
      if (seen.valid != wanted.valid ||
          (wanted.valid && (seen.rob_id != wanted.rob_id || seen.vpq_idx != wanted.vpq_idx))) begin
        check_fail($sformatf(
                   "thread %0d: mispredict report %0d/0x%03x/%0d, expected %0d/0x%03x/%0d",
                   thread,
                   seen.valid,
                   seen.rob_id,
                   seen.vpq_idx,
                   wanted.valid,
                   wanted.rob_id,
                   wanted.vpq_idx
                   ));
      end
      mispredict_next[thread] = '0;
    end
  endfunction

  // Present new lookups, up to the thread's budget and window
  function automatic void present_lookups();
    int unsigned order = int'(cycle % 3);
    int unsigned taken = 0;
    int unsigned stage = int'((cycle + 3) % 4);
    for (int thread = 0; thread < NumThreads; thread++) begin
      int unsigned budget = lookup_budget(thread);
      for (int unsigned count = 0; count < budget; count++) begin
        int unsigned port = (order + taken) % NumLookupPorts;
        int unsigned slot = int'(next_rob[thread][RobIdBits-2:0]);
        if (!issuing[thread] || in_flight[thread] >= window) break;
        if (next_index[thread] >= trace[thread].pc.size()) begin
          if (!looping[thread]) break;
          next_index[thread] = 0;
        end
        taken++;
        rob[thread][slot] = '{
            live: 1'b1,
            serial: serial,
            index: next_index[thread],
            rob_id: next_rob[thread],
            actual_value: trace[thread].value[next_index[thread]],
            default: 0
        };
        lookup_req[port] = '{
            valid: 1'b1,
            thread: thread[0],
            domain: DomainBits'(thread + 1),
            pc: trace[thread].pc[next_index[thread]],
            rob_id: next_rob[thread]
        };
        expected[stage][port] = '{
            valid: 1'b1,
            killed: 1'b0,
            thread: thread,
            rob_id: next_rob[thread],
            serial: serial
        };
        if (cycle >= window_start && cycle < window_end) window_lookups++;
        serial++;
        next_index[thread]++;
        next_rob[thread]++;
        in_flight[thread]++;
      end
    end
  endfunction

  // Write back the loads that are due, oldest mispredict reported per thread
  function automatic void present_writebacks();
    int unsigned port = 0;
    while (wb_queue.size() > 0 && wb_queue[0].due <= cycle && port < NumWbPorts) begin
      pending_wb_t pending = wb_queue.pop_front();
      int unsigned thread = pending.thread;
      int unsigned slot = int'(pending.rob_id[RobIdBits-2:0]);
      load_t load = rob[thread][slot];
      if (!load.live || load.serial != pending.serial) continue;
      wb_req[port] = '{
          valid: 1'b1,
          thread: thread[0],
          vpq_idx: load.vpq_idx,
          rob_id: load.rob_id,
          consumed: load.predicted,
          value: load.actual_value
      };
      rob[thread][slot].written_back = 1'b1;
      rob[thread][slot].wb_cycle = cycle;
      if (cycle >= window_start && cycle < window_end) window_wb++;
      if (load.predicted && load.predicted_value != load.actual_value) begin
        mispredict_candidates[thread].push_back('{
            valid: 1'b1,
            rob_id: load.rob_id,
            vpq_idx: load.vpq_idx
        });
      end
      port++;
    end
  endfunction

  // Rank the mispredicts of the cycle that its flush leaves alive
  function automatic void rank_mispredicts();
    for (int thread = 0; thread < NumThreads; thread++) begin
      hlv_mispredict_t alive[$];
      bit found = 1'b0;
      foreach (mispredict_candidates[thread][i]) begin
        if (!flush_req[thread].valid ||
            !hlv_rob_squashed(mispredict_candidates[thread][i].rob_id, flush_req[thread].rob_id)) begin
          alive.push_back(mispredict_candidates[thread][i]);
        end
      end
      mispredict_candidates[thread].delete();

      // Take the lowest port that no other mispredict is older than, else the lowest port
      if (alive.size() > 0) mispredict_next[thread] = alive[0];
      foreach (alive[i]) begin
        bit beaten = 1'b0;
        foreach (alive[j]) if (hlv_rob_older(alive[j].rob_id, alive[i].rob_id)) beaten = 1'b1;
        if (!beaten && !found) begin
          mispredict_next[thread] = alive[i];
          found = 1'b1;
        end
      end
    end
  endfunction

  // Squash the youngest loads of a thread and rewind its trace
  function automatic void present_flush(int unsigned thread);
    logic [RobIdBits-1:0] flush_id;
    if (in_flight[thread] <= ThroughputKeep) return;
    flush_id = head_rob[thread] + RobIdBits'(ThroughputKeep);
    flush_req[thread] = '{valid: 1'b1, rob_id: flush_id};
    next_index[thread] = rob[thread][flush_id[RobIdBits-2:0]].index;
    for (logic [RobIdBits-1:0] id = flush_id; id != next_rob[thread]; id++) begin
      load_t load = rob[thread][id[RobIdBits-2:0]];
      if (load.vpq_valid) held[load.vpq_idx] = 1'b0;
      rob[thread][id[RobIdBits-2:0]].live = 1'b0;
      in_flight[thread]--;
    end
    next_rob[thread] = flush_id;
    foreach (expected[stage, port]) begin
      if (expected[stage][port].valid && expected[stage][port].thread == thread && hlv_rob_squashed(
              expected[stage][port].rob_id, flush_id
          )) begin
        expected[stage][port].killed = 1'b1;
      end
    end
  endfunction

  // Commit slots that a load of the trace takes, in the units of the pace
  function automatic longint unsigned commit_cost(int unsigned thread, int unsigned index);
    if (pace == PaceRate) return 1000;

    // Count the first load as one instruction, because the program's prologue comes before it,
    // and the first load of a repeated trace as two, for the jump back to its start
    if (index == 0) return (tally[thread].retired == 0) ? 1 : 2;
    return longint'(trace[thread].spacing[index]);
  endfunction

  function automatic longint unsigned commit_gain();
    return (pace == PaceRate) ? longint'(commit_permille) : longint'(commit_width);
  endfunction

  // Commit in program order, the thread served first alternating every cycle
  function automatic void present_commits();
    int unsigned first = int'(cycle % 2);
    int unsigned free_port = 0;
    for (int turn = 0; turn < NumThreads; turn++) begin
      int unsigned thread = first ^ turn;
      int unsigned port;
      int unsigned last_port;
      int unsigned commits = 0;
      longint unsigned cost = 0;

      // Give each thread its own port when saturated and share both ports when paced
      if (pace == PaceNone) begin
        port = turn;
        last_port = turn;
      end else begin
        port = free_port;
        last_port = NumCommitPorts - 1;
        credit[thread] += commit_gain();
      end

      while (in_flight[thread] > 0) begin
        int unsigned slot = int'(head_rob[thread][RobIdBits-2:0]);
        load_t load = rob[thread][slot];
        if (!load.responded) break;

        // Wait for the instructions before the load to commit
        if (pace != PaceNone) begin
          cost = commit_cost(thread, load.index);
          if (credit[thread] < cost) break;
        end
        if (load.vpq_valid) begin
          if (port > last_port || !load.written_back || load.wb_cycle >= cycle) break;

          // Check that a second load of the cycle fits in the cycle's instructions
          if (pace == PaceInstructions && commits == 1 && cost >= commit_gain()) begin
            check_fail($sformatf("thread %0d: load %0d commits with a load %0d instructions back",
                                 thread, load.index, cost));
          end
          commit_req[port] = '{
              valid: 1'b1,
              thread: thread[0],
              vpq_idx: load.vpq_idx,
              rob_id: load.rob_id
          };
          port++;
          commits++;
          held[load.vpq_idx] = 1'b0;
          tally[thread].committed++;
          if (load.predicted && load.predicted_value == load.actual_value) tally[thread].correct++;
          if (load.predicted && load.predicted_value != load.actual_value)
            tally[thread].incorrect++;

          // Count the loads that the program lets commit with the load with an entry before them
          if (pace == PaceInstructions && load.index > 0 && cost < commit_gain() &&
              last_held_entry[thread])
            tally[thread].paired++;
        end
        last_held_entry[thread] = load.vpq_valid;
        rob[thread][slot].live = 1'b0;
        tally[thread].retired++;
        head_rob[thread]++;
        in_flight[thread]--;
        last_progress = cycle;
        if (pace != PaceNone) credit[thread] -= cost;
      end
      if (commits > 1) tally[thread].double_cycles++;
      free_port = port;

      // Keep only the credit of the instructions before the next load, so that the cycle in
      // which a waiting load commits holds no more instructions than the width
      if (pace != PaceNone) begin
        longint unsigned limit = commit_gain();
        if (in_flight[thread] > 0) begin
          limit = commit_cost(thread, rob[thread][head_rob[thread][RobIdBits-2:0]].index) - 1;
        end
        if (credit[thread] > limit) credit[thread] = limit;
      end
    end
  endfunction

  // One cycle of traffic
  always @(negedge clk_i) begin
    if (traffic_on && cycle >= traffic_start) begin
      lookup_req = '0;
      wb_req = '0;
      commit_req = '0;
      flush_req = '0;
      observe();
      present_lookups();
      present_writebacks();
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (flush_due(thread)) present_flush(thread);
      end
      rank_mispredicts();
      present_commits();
      if ((in_flight[0] > 0 || in_flight[1] > 0) && cycle - last_progress > StallLimit) begin
        $fatal(1, "no load retired for %0d cycles", StallLimit);
      end
      if (cycle > cycle_limit) $fatal(1, "cycle limit %0d reached", cycle_limit);
      if ((cycle - traffic_start) % 10000 == 0) begin
        $display("cycle %0d: thread 0 retired %0d, thread 1 retired %0d", cycle, tally[0].retired,
                 tally[1].retired);
      end
    end
  end

  function automatic bit thread_busy(int unsigned thread);
    bit more = looping[thread] || next_index[thread] < trace[thread].pc.size();
    return in_flight[thread] > 0 || (issuing[thread] && more);
  endfunction

  // Start traffic on the next cycle
  task automatic start_traffic();
    @(negedge clk_i);
    traffic_start = cycle + 1;
    last_progress = cycle + 1;
    traffic_on = 1'b1;
  endtask

  function automatic bit finite_threads_busy();
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (issuing[thread] && !looping[thread] && thread_busy(thread)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Wait until every thread with a finite trace ends, then let training settle
  task automatic run_to_end();
    while (finite_threads_busy()) @(negedge clk_i);
    for (int thread = 0; thread < NumThreads; thread++) issuing[thread] = 1'b0;
    while (thread_busy(0) || thread_busy(1)) @(negedge clk_i);
    repeat (DrainCycles) @(negedge clk_i);
    traffic_on = 1'b0;
    @(negedge clk_i);
    lookup_req = '0;
    wb_req = '0;
    commit_req = '0;
    flush_req = '0;
    $display("cycle %0d: traffic ended after %0d cycles", cycle, cycle - traffic_start);
  endtask

  // Compare the counters with the bench's own tallies
  function automatic void check_counters(longint unsigned values[NumThreads][NumCounters]);
    for (int thread = 0; thread < NumThreads; thread++) begin
      longint unsigned settled = values[thread][CntTrained] + values[thread][CntDropQueueFull] +
          values[thread][CntDropStale] + values[thread][CntDropSuppressed] + values[thread][CntRefusals];
      longint unsigned pairs[6][2] = '{
          '{values[thread][CntLookups], tally[thread].lookups},
          '{values[thread][CntPredictions], tally[thread].predictions},
          '{values[thread][CntCorrect], tally[thread].correct},
          '{values[thread][CntIncorrect], tally[thread].incorrect},
          '{values[thread][CntCommitted], tally[thread].committed},
          '{values[thread][CntRsnNoVpq], tally[thread].no_vpq}
      };
      int unsigned indices[6] = '{
          CntLookups,
          CntPredictions,
          CntCorrect,
          CntIncorrect,
          CntCommitted,
          CntRsnNoVpq
      };
      for (int pair = 0; pair < 6; pair++) begin
        if (pairs[pair][0] != pairs[pair][1]) begin
          check_fail($sformatf(
                     "thread %0d: %s reads %0d, the bench counted %0d",
                     thread,
                     CounterNames[indices[pair]],
                     pairs[pair][0],
                     pairs[pair][1]
                     ));
        end
      end
      if (values[thread][CntDropProtocol] != 0) begin
        check_fail($sformatf(
                   "thread %0d: DROP_PROTOCOL reads %0d", thread, values[thread][CntDropProtocol]));
      end
      if (settled != values[thread][CntCommitted]) begin
        check_fail($sformatf(
                   "thread %0d: %0d updates written or dropped for %0d committed loads",
                   thread,
                   settled,
                   values[thread][CntCommitted]
                   ));
      end
    end
  endfunction

  function automatic void print_counters(string title,
                                         longint unsigned values[NumThreads][NumCounters]);
    $display("%s", title);
    $display("  %-18s %12s %12s", "counter", "thread 0", "thread 1");
    for (int index = 0; index < NumCounters; index++) begin
      $display("  %-18s %12d %12d", CounterNames[index], values[0][index], values[1][index]);
    end
    $display("  %-18s %12d %12d", "bench retired", tally[0].retired, tally[1].retired);
  endfunction

  function automatic real ratio(longint unsigned numerator, longint unsigned denominator);
    return (denominator == 0) ? 0.0 : real'(numerator) / real'(denominator);
  endfunction

  // Print one figure, compared at the precision shown
  function automatic void figure(string name, real value, string relation, real target,
                                 bit measured);
    real shown = $floor(value * 100.0 + 0.5) / 100.0;
    bit pass = measured && ((relation == ">=") ? shown >= target :
                            (relation == "<") ? shown < target : shown <= target);
    if (!pass) figures_missed++;
    if (measured) begin
      $display("FIGURE %s %0.2f %s%0.2f %s", name, shown, relation, target, pass ? "PASS" : "MISS");
    end else begin
      $display("FIGURE %s unmeasured %s%0.2f MISS", name, relation, target);
    end
  endfunction

  function automatic void checks_figure();
    $display("FIGURE %s.checks %0d ==0 %s", label, check_errors,
             (check_errors == 0) ? "PASS" : "MISS");
    if (check_errors != 0) figures_missed++;
  endfunction

  // Report the cycles in which one thread committed two loads
  function automatic bit report_double_commits();
    bit shown = 1'b1;
    $display("  two commits of one thread in %0d cycles",
             tally[0].double_cycles + tally[1].double_cycles);
    if (pace != PaceInstructions) return 1'b1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      $display("  thread %0d: two commits in %0d cycles, %0d loads due with the load before",
               thread, tally[thread].double_cycles, tally[thread].paired);

      // Leave the run unmeasured when the program gave pairs and none committed together
      if (tally[thread].paired > 0 && tally[thread].double_cycles == 0) begin
        $display("  thread %0d never committed two loads in one cycle", thread);
        shown = 1'b0;
      end
    end
    return shown;
  endfunction

  // Run (a): peak rates with squashed loads filling the third lookup port
  task automatic run_throughput();
    int unsigned indices[5] = '{
        CntLookups,
        CntTrained,
        CntDropProtocol,
        CntCommitted,
        CntDropQueueFull
    };
    longint unsigned first[NumThreads][5];
    longint unsigned second[NumThreads][5];
    longint unsigned first_cycle[NumThreads][5];
    longint unsigned second_cycle[NumThreads][5];
    real rates[5];
    kind = KindThroughput;
    wb_delay = 1;
    reset_and_program();
    for (int thread = 0; thread < NumThreads; thread++) begin
      issuing[thread] = 1'b1;
      looping[thread] = 1'b1;
    end
    start_traffic();
    repeat (ThroughputWarmup) @(negedge clk_i);

    // Read each counter twice, a fixed number of cycles apart
    window_start = cycle + 1;
    window_end   = window_start + ThroughputWindow;
    for (int thread = 0; thread < NumThreads; thread++) begin
      foreach (indices[item])
      read_counter(thread, indices[item], first[thread][item], first_cycle[thread][item]);
    end
    while (cycle < window_end - 1) @(negedge clk_i);
    for (int thread = 0; thread < NumThreads; thread++) begin
      foreach (indices[item])
      read_counter(thread, indices[item], second[thread][item], second_cycle[thread][item]);
    end
    traffic_on = 1'b0;

    // Keep every interval a whole number of traffic periods
    foreach (first_cycle[thread, item]) begin
      if (second_cycle[thread][item] - first_cycle[thread][item] != ThroughputWindow) begin
        check_fail($sformatf(
                   "counter reads %0d cycles apart, not %0d",
                   second_cycle[thread][item] - first_cycle[thread][item],
                   ThroughputWindow
                   ));
      end
    end

    rates = '{default: 0.0};
    foreach (indices[item]) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        rates[item] += ratio(
            second[thread][item] - first[thread][item],
            second_cycle[thread][item] - first_cycle[thread][item]
        );
      end
    end
    $display("throughput %s, window of %0d cycles", label, ThroughputWindow);
    $display("  %-24s %10s %10s", "event", "per cycle", "target");
    $display("  %-24s %10.4f %10d", "lookups", rates[0], NumLookupPorts);
    $display("  %-24s %10.4f %10d", "lookups presented", ratio(window_lookups, ThroughputWindow),
             NumLookupPorts);
    $display("  %-24s %10.4f %10d", "writebacks", ratio(window_wb, ThroughputWindow), NumWbPorts);
    $display("  %-24s %10.4f %10s", "protocol errors", rates[2], "0");
    $display("  %-24s %10.4f %10s", "commits", rates[3], "");
    $display("  %-24s %10.4f %10d", "training writes", rates[1], NumCommitPorts);
    $display("  %-24s %10.4f %10s", "queue-full drops", rates[4], "");
    figure({label, ".lookups_per_cycle"}, rates[0], ">=", NumLookupPorts, 1'b1);
    figure({label, ".validations_per_cycle"}, ratio(window_wb, ThroughputWindow) - rates[2], ">=",
           NumWbPorts, 1'b1);
    figure({label, ".trains_per_cycle"}, rates[1], ">=", NumCommitPorts, 1'b1);
    checks_figure();
  endtask

  // Print the training counters at every sample period while traffic runs
  task automatic sample_counters();
    int unsigned indices[4] = '{CntCommitted, CntTrained, CntDropQueueFull, CntRsnBankConflict};
    longint unsigned values[NumThreads][4];
    longint unsigned unused_cycle;
    longint unsigned next_sample = cycle + longint'(sample_period);
    sampler_active = 1'b1;
    while (sampling) begin
      if (cycle >= next_sample) begin
        next_sample += longint'(sample_period);
        for (int thread = 0; thread < NumThreads; thread++) begin
          foreach (indices[item])
          read_counter(thread, indices[item], values[thread][item], unused_cycle);
        end
        $display(
            "sample cycle %0d: committed %0d %0d trained %0d %0d queue_full %0d %0d conflicts %0d %0d",
            cycle - traffic_start, values[0][0], values[1][0], values[0][1], values[1][1],
            values[0][2], values[1][2], values[0][3], values[1][3]);
      end
      @(negedge clk_i);
    end
    sampler_active = 1'b0;
  endtask

  // Run (b): training drops over committed loads, both threads to the end of their traces
  task automatic run_drop();
    longint unsigned values[NumThreads][NumCounters];
    longint unsigned dropped = 0;
    longint unsigned committed = 0;
    bit shown;
    kind = KindNatural;
    reset_and_program();
    issuing = '{1'b1, active_threads > 1};
    next_index[1] = skip_loads % trace[1].pc.size();
    start_traffic();
    if (sample_period > 0) begin
      sampling = 1'b1;
      fork
        sample_counters();
      join_none
    end
    run_to_end();

    // Stop the sampler before the final reads, which share the register port
    sampling = 1'b0;
    while (sampler_active) @(negedge clk_i);
    read_all_counters(values);
    print_counters({"counters ", label}, values);
    check_counters(values);
    for (int thread = 0; thread < NumThreads; thread++) begin
      dropped += values[thread][CntDropQueueFull] + values[thread][CntDropStale] +
          values[thread][CntDropSuppressed] + values[thread][CntDropProtocol] +
          values[thread][CntRefusals] + values[thread][CntRsnNoVpq];
      committed += tally[thread].retired;
      $display("  thread %0d coverage %0.2f%%, accuracy %0.2f%%", thread, 100.0 * ratio(
               values[thread][CntPredictions], values[thread][CntLookups]),
               100.0 * ratio(values[thread][CntCorrect],
                             values[thread][CntCorrect] + values[thread][CntIncorrect]));
    end
    shown = report_double_commits();
    $display("  dropped %0d of %0d committed loads", dropped, committed);
    figure({label, ".drop_percent"}, 100.0 * ratio(dropped, committed), "<", 1.0,
           committed > 0 && shown);
    checks_figure();
  endtask

  // Run (c) and (d): thread 0 alone, then beside the streaming thread
  task automatic run_isolation();
    longint unsigned alone[NumThreads][NumCounters];
    longint unsigned beside[NumThreads][NumCounters];
    logic [3:0] alone_outcomes[int unsigned];
    real coverage[2];
    real accuracy[2];
    bit measured;
    bit shown;
    int unsigned differing = 0;
    real limit = shared_mode ? 5.0 : 1.0;
    kind = KindNatural;

    $display("phase 1: thread 0 alone");
    reset_and_program();
    issuing = '{1'b1, 1'b0};
    record_thread0 = 1'b1;
    thread0_outcomes.delete();
    start_traffic();
    run_to_end();
    read_all_counters(alone);
    print_counters({"counters ", label, " alone"}, alone);
    check_counters(alone);
    shown = report_double_commits();
    alone_outcomes = thread0_outcomes;

    $display("phase 2: thread 0 beside the stream on thread 1");
    reset_and_program();
    issuing = '{1'b1, 1'b1};
    looping = '{1'b0, 1'b1};
    thread0_outcomes.delete();
    start_traffic();
    run_to_end();
    read_all_counters(beside);
    print_counters({"counters ", label, " beside the stream"}, beside);
    check_counters(beside);
    if (!report_double_commits()) shown = 1'b0;

    // Compare thread 0 response by response
    if (alone_outcomes.size() != thread0_outcomes.size()) begin
      check_fail($sformatf(
                 "thread 0 got %0d responses alone and %0d beside the stream",
                 alone_outcomes.size(),
                 thread0_outcomes.size()
                 ));
    end
    // Match the responses by trace position, because ports rotate with the cycle
    foreach (alone_outcomes[index]) begin
      if (!thread0_outcomes.exists(index) || alone_outcomes[index] != thread0_outcomes[index]) begin
        differing++;
      end
    end

    coverage[0] = 100.0 * ratio(alone[0][CntPredictions], alone[0][CntLookups]);
    coverage[1] = 100.0 * ratio(beside[0][CntPredictions], beside[0][CntLookups]);
    accuracy[0] = 100.0 *
        ratio(alone[0][CntCorrect], alone[0][CntCorrect] + alone[0][CntIncorrect]);
    accuracy[1] = 100.0 *
        ratio(beside[0][CntCorrect], beside[0][CntCorrect] + beside[0][CntIncorrect]);
    measured = shown && alone[0][CntCorrect] + alone[0][CntIncorrect] > 0 &&
        beside[0][CntCorrect] + beside[0][CntIncorrect] > 0;
    $display("isolation %s", label);
    $display("  %-22s %10s %10s", "thread 0", "alone", "beside");
    $display("  %-22s %9.2f%% %9.2f%%", "coverage", coverage[0], coverage[1]);
    $display("  %-22s %9.2f%% %9.2f%%", "accuracy", accuracy[0], accuracy[1]);
    $display("  %-22s %10d %10d", "thread 1 lookups", alone[1][CntLookups], beside[1][CntLookups]);
    $display("  %-22s %10d", "differing responses", differing);
    figure({label, ".coverage_delta_points"},
           (coverage[1] > coverage[0]) ? coverage[1] - coverage[0] : coverage[0] - coverage[1],
           "<=", limit, shown && alone[0][CntLookups] > 0);
    figure({label, ".accuracy_delta_points"},
           (accuracy[1] > accuracy[0]) ? accuracy[1] - accuracy[0] : accuracy[0] - accuracy[1],
           "<=", limit, measured);
    checks_figure();
  endtask

  initial begin
    string path[NumThreads];
    string mode;
    string pace_name;
    load_register_map();
    if (!$value$plusargs("run=%s", run_name)) $fatal(1, "missing +run=");
    if (!$value$plusargs("mode=%s", mode)) mode = "partitioned";
    if (!$value$plusargs("wb_delay=%d", wb_delay)) wb_delay = 3;
    if (!$value$plusargs("window=%d", window)) window = VpqPerThread;
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = 400000;
    if (!$value$plusargs("commit_width=%d", commit_width)) commit_width = CommitWidth;
    if (!$value$plusargs("threads=%d", active_threads)) active_threads = NumThreads;
    if (!$value$plusargs("skip1=%d", skip_loads)) skip_loads = 0;
    if (!$value$plusargs("sample=%d", sample_period)) sample_period = 0;
    pace = PaceNone;
    if ($value$plusargs("pace=%s", pace_name)) begin
      if (pace_name != "instructions") $fatal(1, "unknown pace %s", pace_name);
      pace = PaceInstructions;
    end
    if ($value$plusargs("commit_permille=%d", commit_permille)) begin
      if (pace != PaceNone) $fatal(1, "+pace and +commit_permille exclude each other");
      pace = PaceRate;
    end
    if (mode != "partitioned" && mode != "shared") $fatal(1, "unknown mode %s", mode);
    shared_mode = mode == "shared";
    if (!$value$plusargs("trace0=%s", path[0])) $fatal(1, "missing +trace0=");
    if (!$value$plusargs("trace1=%s", path[1])) $fatal(1, "missing +trace1=");
    for (int thread = 0; thread < NumThreads; thread++) begin
      trace[thread] = new(path[thread]);
      if (pace == PaceInstructions && trace[thread].spacing.size() == 0) begin
        $fatal(1, "trace %s has no instruction counts to pace by", path[thread]);
      end
    end
    if (pace != PaceNone && run_name == "throughput") $fatal(1, "the throughput run is not paced");
    if (!$value$plusargs("label=%s", label)) label = run_name;
    $display("run %s: %s, thread 0 %s, thread 1 %s", label, mode, trace[0].name, trace[1].name);
    if (pace == PaceInstructions) begin
      $display("run %s: %0d instructions per thread and cycle, loads on shared commit ports",
               label, commit_width);
    end
    if (pace == PaceRate) begin
      $display("run %s: each thread commits %0d loads per 1000 cycles at most", label,
               commit_permille);
    end

    case (run_name)
      "throughput": run_throughput();
      "drop": run_drop();
      "isolation": run_isolation();
      default: $fatal(1, "unknown run %s", run_name);
    endcase
    $display("run %s: %0d check failures, %0d figures missed", label, check_errors, figures_missed);
    $finish;
  end

endmodule
