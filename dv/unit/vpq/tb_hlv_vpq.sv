// VPQ and validation unit testbench

module tb_hlv_vpq;
  import hlv_pkg::*;

  localparam hlv_cfg_t Cfg = HlvCfgDefault;
  localparam int PerThread = 32;
  localparam int NumEntries = 64;
  localparam int Seed = 20250611;
  localparam int RandomCycles = 20000;
  localparam int WatchdogCycles = 200000;
  localparam int RobWindow = 200;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Unit ports
  hlv_vpq_alloc_t      [NumLookupPorts-1:0]                 alloc;
  logic                [NumLookupPorts-1:0]                 grant;
  logic                [NumLookupPorts-1:0][VpqIdxBits-1:0] grant_idx;
  hlv_vpq_result_t     [NumLookupPorts-1:0]                 result;
  hlv_flush_req_t      [    NumThreads-1:0]                 flush_req;
  logic                [    NumWbPorts-1:0][VpqIdxBits-1:0] view_idx;
  hlv_vpq_view_t       [    NumWbPorts-1:0]                 view;
  hlv_vpq_wb_t         [    NumWbPorts-1:0]                 vpq_wb;
  hlv_commit_req_t     [NumCommitPorts-1:0]                 commit_req;
  hlv_train_push_t     [NumCommitPorts-1:0]                 train_push;
  hlv_commit_event_t   [NumCommitPorts-1:0]                 commit_event;
  hlv_wb_req_t         [    NumWbPorts-1:0]                 wb_req;
  hlv_mispredict_t     [    NumThreads-1:0]                 mispredict;
  hlv_wb_error_event_t [    NumWbPorts-1:0]                 wb_error_event;

  hlv_vpq #(
      .Cfg(Cfg)
  ) u_vpq (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_i       (alloc),
      .grant_o       (grant),
      .idx_o         (grant_idx),
      .result_i      (result),
      .flush_req_i   (flush_req),
      .view_idx_i    (view_idx),
      .view_o        (view),
      .wb_i          (vpq_wb),
      .commit_req_i  (commit_req),
      .train_push_o  (train_push),
      .commit_event_o(commit_event)
  );

  hlv_validate #(
      .Cfg(Cfg)
  ) u_validate (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .wb_req_i        (wb_req),
      .flush_req_i     (flush_req),
      .view_idx_o      (view_idx),
      .view_i          (view),
      .wb_o            (vpq_wb),
      .mispredict_o    (mispredict),
      .wb_error_event_o(wb_error_event)
  );

  // Reference model of the VPQ, from the interface specification
  typedef struct {
    bit held;
    bit thread;
    bit [RobIdBits-1:0] rob;
    bit [DomainBits-1:0] domain;
    bit [7:0] set;
    bit [TagBits-1:0] tag;
    bit resolved;
    bit hit;
    bit [1:0] way;
    bit [GenBits-1:0] gen;
    bit predicted;
    bit [ValueBits-1:0] predicted_value;
    bit written;
    int outcomes;
    bit [ValueBits-1:0] actual[NumWbPorts];
    bit correct[NumWbPorts];
  } model_entry_t;

  model_entry_t model[NumEntries];

  // Lookups between admission and their result write
  typedef struct {
    int idx;
    int due;
    bit thread;
    bit [RobIdBits-1:0] rob;
  } flight_t;

  flight_t flight[$];

  // Stimulus of one cycle
  typedef struct {
    bit valid;
    bit thread;
    bit [RobIdBits-1:0] rob;
    bit [DomainBits-1:0] domain;
    bit [7:0] set;
    bit [TagBits-1:0] tag;
    bit hit;
    bit [1:0] way;
    bit [GenBits-1:0] gen;
    bit predicted;
    bit [ValueBits-1:0] value;
  } lookup_stim_t;

  typedef struct {
    bit valid;
    bit thread;
    bit [VpqIdxBits-1:0] idx;
    bit [RobIdBits-1:0] rob;
    bit consumed;
    bit [ValueBits-1:0] value;
  } wb_stim_t;

  typedef struct {
    bit valid;
    bit thread;
    bit [VpqIdxBits-1:0] idx;
    bit [RobIdBits-1:0] rob;
  } commit_stim_t;

  typedef struct {
    bit valid;
    bit [RobIdBits-1:0] rob;
  } flush_stim_t;

  lookup_stim_t lookup_stim[NumLookupPorts];
  wb_stim_t wb_stim[NumWbPorts];
  commit_stim_t commit_stim[NumCommitPorts];
  flush_stim_t flush_stim[NumThreads];

  // Lookup results kept until their C2 cycle
  lookup_stim_t pending_result[NumEntries];

  // Outcomes seen in the last cycle, for directed checks
  bit [NumLookupPorts-1:0] seen_grant;
  bit [VpqIdxBits-1:0] seen_idx[NumLookupPorts];
  hlv_commit_event_t seen_event[NumCommitPorts];
  hlv_train_push_t seen_push[NumCommitPorts];
  hlv_wb_error_event_t seen_wb_error[NumWbPorts];

  // Expected mispredict reports of the next cycle
  bit expect_report[NumThreads];
  bit [RobIdBits-1:0] expect_rob[NumThreads];
  bit [VpqIdxBits-1:0] expect_idx[NumThreads];

  int cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned reports = 0;
  int unsigned unordered_cycles = 0;
  int unsigned circular_cycles = 0;
  int unsigned trained = 0;
  int unsigned refused = 0;
  string case_name = "";

  // ROB state per thread for random traffic
  bit [RobIdBits-1:0] rob_tail[NumThreads];

  // Age rule of the specification
  function automatic bit rob_older(bit [RobIdBits-1:0] a, bit [RobIdBits-1:0] b);
    if (a[RobIdBits-1] == b[RobIdBits-1]) return a[RobIdBits-2:0] < b[RobIdBits-2:0];
    return a[RobIdBits-2:0] > b[RobIdBits-2:0];
  endfunction

  function automatic bit rob_unordered(bit [RobIdBits-1:0] a, bit [RobIdBits-1:0] b);
    return a != b && !rob_older(a, b) && !rob_older(b, a);
  endfunction

  function automatic bit squashed_by(bit [RobIdBits-1:0] id, bit [RobIdBits-1:0] flush_id);
    return id == flush_id || rob_older(flush_id, id);
  endfunction

  function automatic bit flush_squashes(bit thread, bit [RobIdBits-1:0] id);
    return flush_stim[thread].valid && squashed_by(id, flush_stim[thread].rob);
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR cycle %0d [%s]: %s", cycle, case_name, what);
    end
  endtask

  function automatic void clear_stim();
    foreach (lookup_stim[p]) lookup_stim[p] = '{default: 0};
    foreach (wb_stim[p]) wb_stim[p] = '{default: 0};
    foreach (commit_stim[p]) commit_stim[p] = '{default: 0};
    foreach (flush_stim[t]) flush_stim[t] = '{default: 0};
  endfunction

  function automatic void clear_model();
    foreach (model[i]) model[i] = '{default: 0};
    flight.delete();
    foreach (expect_report[t]) expect_report[t] = 0;
  endfunction

  // Drive the ports from the stimulus
  task automatic drive();
    for (int p = 0; p < NumLookupPorts; p++) begin
      alloc[p] = '{
          valid: lookup_stim[p].valid,
          thread: lookup_stim[p].thread,
          rob_id: lookup_stim[p].rob,
          domain: lookup_stim[p].domain,
          set: lookup_stim[p].set,
          tag: lookup_stim[p].tag
      };
    end
    for (int p = 0; p < NumWbPorts; p++) begin
      wb_req[p] = '{
          valid: wb_stim[p].valid,
          thread: wb_stim[p].thread,
          vpq_idx: wb_stim[p].idx,
          rob_id: wb_stim[p].rob,
          consumed: wb_stim[p].consumed,
          value: wb_stim[p].value
      };
    end
    for (int p = 0; p < NumCommitPorts; p++) begin
      commit_req[p] = '{
          valid: commit_stim[p].valid,
          thread: commit_stim[p].thread,
          vpq_idx: commit_stim[p].idx,
          rob_id: commit_stim[p].rob
      };
    end
    for (int t = 0; t < NumThreads; t++) begin
      flush_req[t] = '{valid: flush_stim[t].valid, rob_id: flush_stim[t].rob};
    end

    // Write the results of lookups in C2 that no flush kills
    result = '0;
    begin
      int port = 0;
      foreach (flight[i]) begin
        if (flight[i].due == cycle && !flush_squashes(flight[i].thread, flight[i].rob)) begin
          lookup_stim_t stim;
          stim = pending_result[flight[i].idx];
          result[port] = '{
              valid: 1'b1,
              idx: VpqIdxBits'(flight[i].idx),
              result: '{
                  hit: stim.hit,
                  way: stim.way,
                  gen: stim.gen,
                  predicted: stim.predicted,
                  value: stim.value
              }
          };
          port++;
        end
      end
    end
  endtask

  // Check one cycle against the model and advance the model
  task automatic evaluate();
    int remaining[NumThreads];
    bit [NumEntries-1:0] taken;
    bit [NumEntries-1:0] commit_freed;
    bit [NumEntries-1:0] written_now;
    bit [ValueBits-1:0] new_actual[NumEntries][NumWbPorts];
    bit new_correct[NumEntries][NumWbPorts];
    int new_outcomes[NumEntries];
    bit candidate_seen[NumThreads];
    bit [RobIdBits-1:0] candidate_rob[NumThreads][$];
    bit [VpqIdxBits-1:0] candidate_idx[NumThreads][$];
    lookup_stim_t admitted[$];
    int admitted_idx[$];

    // Mispredict reports of the previous cycle
    for (int t = 0; t < NumThreads; t++) begin
      check(mispredict[t].valid == expect_report[t], $sformatf(
            "thread %0d report valid %0d, expected %0d", t, mispredict[t].valid, expect_report[t]));
      if (mispredict[t].valid && expect_report[t]) begin
        check(mispredict[t].rob_id == expect_rob[t] && mispredict[t].vpq_idx == expect_idx[t],
              $sformatf(
              "thread %0d report rob %0d idx %0d, expected rob %0d idx %0d",
              t,
              mispredict[t].rob_id,
              mispredict[t].vpq_idx,
              expect_rob[t],
              expect_idx[t]
              ));
        reports++;
      end
    end

    // Admission in port order within each thread
    for (int t = 0; t < NumThreads; t++) begin
      remaining[t] = 0;
      for (int i = t * PerThread; i < (t + 1) * PerThread; i++) begin
        if (!model[i].held) remaining[t]++;
      end
    end
    taken = '0;
    for (int p = 0; p < NumLookupPorts; p++) begin
      bit expected;
      seen_grant[p] = grant[p];
      seen_idx[p] = grant_idx[p];
      expected = lookup_stim[p].valid && remaining[lookup_stim[p].thread] > 0;
      check(grant[p] == expected, $sformatf(
            "lookup port %0d grant %0d, expected %0d", p, grant[p], expected));
      if (lookup_stim[p].valid && !expected) refused++;
      if (expected && grant[p]) begin
        int idx;
        int base;
        idx  = int'(grant_idx[p]);
        base = lookup_stim[p].thread * PerThread;
        remaining[lookup_stim[p].thread]--;
        check(idx >= base && idx < base + PerThread && !model[idx].held && !taken[idx], $sformatf(
              "lookup port %0d got index %0d, which is not a free entry of thread %0d",
              p,
              idx,
              lookup_stim[p].thread
              ));
        if (idx >= base && idx < base + PerThread && !model[idx].held && !taken[idx]) begin
          taken[idx] = 1'b1;
          admitted.push_back(lookup_stim[p]);
          admitted_idx.push_back(idx);
        end
      end
    end

    // Writebacks, checked against the state at the start of the cycle
    written_now = '0;
    foreach (new_outcomes[i]) new_outcomes[i] = 0;
    foreach (candidate_seen[t]) candidate_seen[t] = 0;
    for (int p = 0; p < NumWbPorts; p++) begin
      wb_stim_t wb;
      bit live;
      bit pass;
      bit error;
      bit candidate;
      int idx;
      wb = wb_stim[p];
      idx = int'(wb.idx);
      live = wb.valid && !flush_squashes(wb.thread, wb.rob);
      pass = model[idx].held && model[idx].resolved && model[idx].thread == wb.thread &&
          model[idx].rob == wb.rob;
      error = live && (!pass || (wb.consumed && !model[idx].predicted));
      candidate = live && wb.consumed &&
          (!pass || !model[idx].predicted || wb.value != model[idx].predicted_value);
      seen_wb_error[p] = wb_error_event[p];
      check(wb_error_event[p].valid == error && (!error || wb_error_event[p].thread == wb.thread),
            $sformatf(
            "writeback port %0d error event %0d, expected %0d", p, wb_error_event[p].valid, error));
      if (live && pass) begin
        written_now[idx] = 1'b1;
        new_actual[idx][new_outcomes[idx]] = wb.value;
        new_correct[idx][new_outcomes[idx]] = model[idx].predicted &&
            wb.value == model[idx].predicted_value;
        new_outcomes[idx]++;
      end
      if (candidate) begin
        candidate_seen[wb.thread] = 1'b1;
        candidate_rob[wb.thread].push_back(wb.rob);
        candidate_idx[wb.thread].push_back(wb.idx);
      end
    end

    // Rank the candidates of each thread by age
    for (int t = 0; t < NumThreads; t++) begin
      expect_report[t] = candidate_seen[t];
      expect_idx[t] = '0;
      if (candidate_seen[t]) begin
        int due;
        bit unordered;
        due = -1;
        unordered = 1'b0;
        foreach (candidate_rob[t][i]) begin
          bit beaten;
          beaten = 1'b0;
          foreach (candidate_rob[t][j]) begin
            if (rob_older(candidate_rob[t][j], candidate_rob[t][i])) beaten = 1'b1;
            if (rob_unordered(candidate_rob[t][i], candidate_rob[t][j])) unordered = 1'b1;
          end
          if (!beaten && due < 0) due = i;
        end

        // Fall back to the lowest port when the ages form a circle
        if (unordered) unordered_cycles++;
        if (due < 0) begin
          circular_cycles++;
          due = 0;
        end
        expect_rob[t] = candidate_rob[t][due];
        expect_idx[t] = candidate_idx[t][due];
      end
    end

    // Commits in port order
    commit_freed = '0;
    for (int p = 0; p < NumCommitPorts; p++) begin
      commit_stim_t commit;
      bit live;
      bit pass;
      int idx;
      commit = commit_stim[p];
      idx = int'(commit.idx);
      live = commit.valid && !flush_squashes(commit.thread, commit.rob);
      pass = model[idx].held && model[idx].resolved && model[idx].thread == commit.thread &&
          model[idx].rob == commit.rob && !commit_freed[idx];
      seen_event[p] = commit_event[p];
      seen_push[p] = train_push[p];
      check(commit_event[p].valid == live, $sformatf(
            "commit port %0d event valid %0d, expected %0d", p, commit_event[p].valid, live));
      if (live) begin
        bit trains;
        trains = pass && model[idx].written;
        check(
            commit_event[p].thread == commit.thread && commit_event[p].trained == trains &&
              commit_event[p].protocol_error == !trains,
            $sformatf(
            "commit port %0d event trained %0d error %0d, expected trained %0d",
            p,
            commit_event[p].trained,
            commit_event[p].protocol_error,
            trains
            ));
        check(train_push[p].valid == trains, $sformatf(
              "commit port %0d push valid %0d, expected %0d", p, train_push[p].valid, trains));
        if (trains && train_push[p].valid) begin
          bit value_ok;
          bit correct;
          value_ok = 1'b0;
          correct  = 1'b0;
          for (int i = 0; i < model[idx].outcomes; i++) begin
            if (train_push[p].entry.value == model[idx].actual[i]) begin
              value_ok = 1'b1;
              correct  = model[idx].correct[i];
            end
          end
          check(
              value_ok && train_push[p].thread == commit.thread &&
                train_push[p].entry.domain == model[idx].domain &&
                train_push[p].entry.set == model[idx].set &&
                train_push[p].entry.tag == model[idx].tag &&
                train_push[p].entry.hit == model[idx].hit &&
                train_push[p].entry.way == model[idx].way &&
                train_push[p].entry.gen == model[idx].gen,
              $sformatf("commit port %0d push fields differ from entry %0d", p, idx));
          check(
              commit_event[p].correct == (model[idx].predicted && correct) &&
                commit_event[p].incorrect == (model[idx].predicted && !correct),
              $sformatf(
              "commit port %0d correct %0d incorrect %0d",
              p,
              commit_event[p].correct,
              commit_event[p].incorrect
              ));
          trained++;
        end else begin
          check(!commit_event[p].correct && !commit_event[p].incorrect, $sformatf(
                "commit port %0d counts an outcome without training", p));
        end
      end else begin
        check(!train_push[p].valid, $sformatf("commit port %0d pushes while ignored", p));
      end
      if (live && pass) commit_freed[idx] = 1'b1;
    end

    // Advance the model to the end of the cycle
    foreach (flight[i]) begin
      if (flight[i].due == cycle && !flush_squashes(flight[i].thread, flight[i].rob)) begin
        int idx;
        lookup_stim_t stim;
        idx = flight[i].idx;
        stim = pending_result[idx];
        model[idx].resolved = 1'b1;
        model[idx].hit = stim.hit;
        model[idx].way = stim.way;
        model[idx].gen = stim.gen;
        model[idx].predicted = stim.predicted;
        model[idx].predicted_value = stim.value;
      end
    end
    for (int i = 0; i < NumEntries; i++) begin
      if (written_now[i]) begin
        model[i].written  = 1'b1;
        model[i].outcomes = new_outcomes[i];
        for (int k = 0; k < new_outcomes[i]; k++) begin
          model[i].actual[k]  = new_actual[i][k];
          model[i].correct[k] = new_correct[i][k];
        end
      end
      if (commit_freed[i]) model[i].held = 1'b0;
      if (model[i].held && flush_squashes(model[i].thread, model[i].rob)) model[i].held = 1'b0;
    end
    foreach (admitted[k]) begin
      int idx;
      idx = admitted_idx[k];
      model[idx] = '{default: 0};
      model[idx].held = 1'b1;
      model[idx].thread = admitted[k].thread;
      model[idx].rob = admitted[k].rob;
      model[idx].domain = admitted[k].domain;
      model[idx].set = admitted[k].set;
      model[idx].tag = admitted[k].tag;
      pending_result[idx] = admitted[k];
    end

    // Retire results and kill lookups squashed by this cycle's flush
    begin
      flight_t kept[$];
      foreach (flight[i]) begin
        if (flight[i].due > cycle && !flush_squashes(flight[i].thread, flight[i].rob)) begin
          kept.push_back(flight[i]);
        end
      end
      flight = kept;
    end
    foreach (admitted[k]) begin
      flight.push_back('{idx: admitted_idx[k], due: cycle + 2, thread: admitted[k].thread,
                       rob: admitted[k].rob});
    end

  endtask

  // Drive and check every cycle from one process, so that the large checker has one call site
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        cycle++;
        drive();
        #1;
        evaluate();
      end else begin
        clear_stim();
        drive();
      end
    end
  end

  // Let the checker take one cycle of stimulus
  task automatic step();
    @(posedge clk);
    #1;
    clear_stim();
  endtask

  // Reset the units and the model
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    clear_model();
    clear_stim();
    repeat (cycles) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // Helpers for directed cases
  function automatic int find_entry(bit thread, bit [RobIdBits-1:0] rob);
    for (int i = 0; i < NumEntries; i++) begin
      if (model[i].held && model[i].thread == thread && model[i].rob == rob) return i;
    end
    return -1;
  endfunction

  function automatic int held_count(bit thread);
    int count = 0;
    foreach (model[i]) if (model[i].held && model[i].thread == thread) count++;
    return count;
  endfunction

  function automatic void set_lookup(int port, bit thread, bit [RobIdBits-1:0] rob, bit predicted,
                                     bit [ValueBits-1:0] value);
    lookup_stim[port] = '{
        valid: 1'b1,
        thread: thread,
        rob: rob,
        domain: DomainBits'($urandom),
        set: 8'($urandom),
        tag: TagBits'($urandom),
        hit: 1'($urandom),
        way: 2'($urandom),
        gen: GenBits'($urandom),
        predicted: predicted,
        value: value
    };
  endfunction

  function automatic void set_wb(int port, bit thread, int idx, bit [RobIdBits-1:0] rob,
                                 bit consumed, bit [ValueBits-1:0] value);
    wb_stim[port] = '{
        valid: 1'b1,
        thread: thread,
        idx: VpqIdxBits'(idx),
        rob: rob,
        consumed: consumed,
        value: value
    };
  endfunction

  function automatic void set_commit(int port, bit thread, int idx, bit [RobIdBits-1:0] rob);
    commit_stim[port] = '{valid: 1'b1, thread: thread, idx: VpqIdxBits'(idx), rob: rob};
  endfunction

  function automatic void set_flush(bit thread, bit [RobIdBits-1:0] rob);
    flush_stim[thread] = '{valid: 1'b1, rob: rob};
  endfunction

  // Admit one lookup per listed ROB id, three per cycle, and wait for the results
  task automatic admit(bit thread, bit [RobIdBits-1:0] first, int count, bit predicted,
                       bit [ValueBits-1:0] value);
    int left;
    bit [RobIdBits-1:0] rob;
    left = count;
    rob  = first;
    while (left > 0) begin
      for (int p = 0; p < NumLookupPorts && left > 0; p++) begin
        set_lookup(p, thread, rob, predicted, value);
        rob++;
        left--;
      end
      step();
    end
    repeat (3) step();
  endtask

  // Directed: admission limits, port order and reuse of freed entries
  task automatic case_admission();
    int grants;
    int idx;
    case_name = "admission";
    apply_reset(2);
    grants = 0;
    for (int c = 0; c < 11; c++) begin
      for (int p = 0; p < NumLookupPorts; p++) set_lookup(p, 0, 9'(3 * c + p), 1, 64'(c));
      step();
      grants += $countones(seen_grant);
    end
    check(grants == PerThread, $sformatf("thread 0 got %0d entries, expected 32", grants));
    check(seen_grant == 3'b011, "the last port of the eleventh cycle must be refused");

    // Thread 0 is full and thread 1 is unaffected
    set_lookup(0, 0, 9'd40, 1, 64'd1);
    set_lookup(1, 1, 9'd0, 1, 64'd1);
    set_lookup(2, 1, 9'd1, 1, 64'd1);
    step();
    check(seen_grant == 3'b110, "thread 1 must be admitted while thread 0 is full");
    repeat (3) step();

    // An entry freed by a commit is not given out in the same cycle
    idx = find_entry(0, 9'd4);
    set_commit(0, 0, idx, 9'd4);
    for (int p = 0; p < NumLookupPorts; p++) set_lookup(p, 0, 9'(41 + p), 0, 64'd0);
    step();
    check(seen_event[0].valid && seen_event[0].protocol_error, "commit without writeback");
    check(seen_grant == 3'b000, "a freed entry must not be reused in its own cycle");

    // It is given to the first thread 0 port of the next cycle
    set_lookup(0, 1, 9'd2, 0, 64'd0);
    set_lookup(1, 0, 9'd44, 0, 64'd0);
    set_lookup(2, 0, 9'd45, 0, 64'd0);
    step();
    check(seen_grant == 3'b011 && int'(seen_idx[1]) == idx,
          "the freed entry must go to port 1, the first thread 0 request");
    repeat (3) step();
    check(held_count(0) == PerThread && held_count(1) == 3, "entry counts after admission");
  endtask

  // Directed: flush by age with wrap-around ids, never touching the other thread
  task automatic case_flush_wrap();
    int flushed_idx;
    case_name = "flush wrap";
    apply_reset(2);
    admit(0, 9'd250, 12, 1, 64'd7);
    admit(1, 9'd250, 12, 1, 64'd7);
    flushed_idx = find_entry(0, 9'd261);
    set_flush(0, 9'd254);
    step();
    check(held_count(0) == 4 && held_count(1) == 12, "flush at 254 keeps 250 to 253 only");
    check(find_entry(0, 9'd253) >= 0 && find_entry(0, 9'd256) < 0, "flush boundary");

    // Thread 0 reuses the squashed ids, and a flushed entry fails its commit
    admit(0, 9'd254, 6, 0, 64'd0);
    set_commit(0, 1, find_entry(1, 9'd250), 9'd250);
    set_commit(1, 0, flushed_idx, 9'd261);
    step();
    check(seen_event[1].valid && seen_event[1].protocol_error && !seen_push[1].valid,
          "commit of a flushed load fails");

    // Wrap of the whole id space: 508 to 511, then 0 to 3
    apply_reset(2);
    admit(1, 9'd508, 8, 1, 64'd9);
    admit(0, 9'd508, 8, 1, 64'd9);
    set_flush(1, 9'd510);
    step();
    check(held_count(1) == 2 && held_count(0) == 8, "flush at 510 keeps 508 and 509 only");
    set_flush(0, 9'd2);
    set_flush(1, 9'd509);
    step();
    check(held_count(0) == 6 && held_count(1) == 1, "flush at 2 keeps 508 to 1");

    // Refill both threads to the limit to compare free counts
    for (int c = 0; c < 22; c++) begin
      for (int p = 0; p < NumLookupPorts; p++) set_lookup(p, 1'(c >= 10), 9'(20 + 3 * c + p), 0, 0);
      step();
    end
    repeat (3) step();
    check(refused >= 6, "both threads were filled past their free entries");
  endtask

  // Directed: flush in the same cycle as a writeback and as a commit
  task automatic case_flush_same_cycle();
    int older_idx;
    int younger_idx;
    int other_idx;
    case_name = "flush same cycle";
    apply_reset(2);
    admit(0, 9'd10, 1, 1, 64'h1111);
    admit(0, 9'd20, 1, 1, 64'h2222);
    admit(1, 9'd20, 1, 1, 64'h3333);
    older_idx   = find_entry(0, 9'd10);
    younger_idx = find_entry(0, 9'd20);
    other_idx   = find_entry(1, 9'd20);

    // Write back the older load first so that its commit trains
    set_wb(0, 0, older_idx, 9'd10, 1, 64'h1111);
    step();
    set_flush(0, 9'd15);
    set_wb(0, 0, younger_idx, 9'd20, 1, 64'hdead);
    set_wb(1, 1, other_idx, 9'd20, 1, 64'hbeef);
    set_commit(0, 0, older_idx, 9'd10);
    set_commit(1, 0, younger_idx, 9'd20);
    step();
    check(!seen_wb_error[0].valid, "squashed writeback raises no error");
    check(seen_event[0].valid && seen_event[0].trained && seen_event[0].correct,
          "older commit trains and counts correct");
    check(!seen_event[1].valid && !seen_push[1].valid, "squashed commit is ignored");
    check(!mispredict[0].valid, "squashed writeback is not reported");
    check(mispredict[1].valid && mispredict[1].rob_id == 9'd20,
          "other thread's mispredict is reported");
    check(held_count(0) == 0 && held_count(1) == 1, "flush frees only thread 0's young entry");

    // The surviving thread 1 entry trains with its incorrect outcome
    set_commit(1, 1, other_idx, 9'd20);
    step();
    check(seen_event[1].trained && seen_event[1].incorrect && seen_push[1].entry.value == 64'hbeef,
          "thread 1 commit trains with the actual value");
  endtask

  // Directed: writeback and commit check failures
  task automatic case_check_failures();
    int idx;
    int young_idx;
    case_name = "check failures";
    apply_reset(2);
    admit(0, 9'd100, 2, 1, 64'h55);
    idx = find_entry(0, 9'd100);
    young_idx = find_entry(0, 9'd101);

    // Wrong ROB id, wrong thread and a free entry
    set_wb(0, 0, idx, 9'd99, 0, 64'h55);
    set_wb(1, 1, idx, 9'd100, 0, 64'h55);
    set_wb(2, 0, 63, 9'd100, 0, 64'h55);
    step();
    check(seen_wb_error[0].valid && seen_wb_error[1].valid && seen_wb_error[2].valid,
          "failed writeback checks raise errors");
    check(!mispredict[0].valid && !mispredict[1].valid, "unconsumed failures are not reported");

    // A writeback in the C2 cycle of its lookup is too early
    set_lookup(0, 0, 9'd102, 1, 64'h77);
    step();
    idx = int'(seen_idx[0]);
    step();
    set_wb(0, 0, idx, 9'd102, 0, 64'h77);
    step();
    check(seen_wb_error[0].valid, "writeback before the response fails");
    set_wb(0, 0, idx, 9'd102, 0, 64'h77);
    step();
    check(!seen_wb_error[0].valid, "writeback after the response passes");

    // Failing commits change nothing, and a second commit of one entry fails
    idx = find_entry(0, 9'd100);
    set_commit(0, 0, idx, 9'd101);
    set_commit(1, 1, idx, 9'd100);
    step();
    check(seen_event[0].protocol_error && seen_event[1].protocol_error, "failing commits");
    set_wb(0, 0, idx, 9'd100, 1, 64'h55);
    step();
    set_commit(0, 0, idx, 9'd100);
    set_commit(1, 0, idx, 9'd100);
    step();
    check(seen_event[0].trained && seen_event[0].correct && seen_push[0].valid,
          "first commit trains");
    check(seen_event[1].protocol_error && !seen_push[1].valid, "second commit of one entry fails");

    // A writeback and a commit in one cycle: the commit finds no writeback
    set_wb(0, 0, young_idx, 9'd101, 0, 64'h56);
    set_commit(0, 0, young_idx, 9'd101);
    step();
    check(seen_event[0].protocol_error && !seen_push[0].valid, "same-cycle writeback is too late");
  endtask

  // Directed: mispredicts without an entry and the oldest of three
  task automatic case_mispredicts();
    int idx[3];
    case_name = "mispredicts";
    apply_reset(2);

    // A consumed writeback that finds no entry is reported
    set_wb(1, 1, 45, 9'd300, 1, 64'h1);
    step();
    check(seen_wb_error[1].valid && seen_wb_error[1].thread == 1'b1, "no-entry error event");
    check(mispredict[1].valid && mispredict[1].rob_id == 9'd300 && mispredict[1].vpq_idx == 6'd45,
          "no-entry writeback reported");

    // A consumed writeback of a load that did not predict is reported
    admit(0, 9'd5, 1, 0, 64'h0);
    idx[0] = find_entry(0, 9'd5);
    set_wb(0, 0, idx[0], 9'd5, 1, 64'h8);
    step();
    check(seen_wb_error[0].valid, "consumed without a prediction is a protocol error");
    check(mispredict[0].valid && mispredict[0].rob_id == 9'd5, "consumed without prediction");

    // Three mispredicts across the wrap, the oldest on the last port
    admit(0, 9'd253, 6, 1, 64'hab);
    idx[0] = find_entry(0, 9'd258);
    idx[1] = find_entry(0, 9'd255);
    idx[2] = find_entry(0, 9'd253);
    set_wb(0, 0, idx[0], 9'd258, 1, 64'hac);
    set_wb(1, 0, idx[1], 9'd255, 1, 64'had);
    set_wb(2, 0, idx[2], 9'd253, 1, 64'hae);
    step();
    check(
        mispredict[0].valid && mispredict[0].rob_id == 9'd253 &&
          int'(mispredict[0].vpq_idx) == idx[2],
        "oldest of three is 253");
    step();
    check(!mispredict[0].valid, "a report lasts one cycle");

    // Both threads in one cycle, and a correct consumed value is not a candidate
    admit(1, 9'd508, 5, 1, 64'hcd);
    set_wb(0, 1, find_entry(1, 9'd511), 9'd511, 1, 64'h0);
    set_wb(1, 1, find_entry(1, 9'd509), 9'd509, 1, 64'hcd);
    set_wb(2, 0, 7, 9'd200, 1, 64'h0);
    step();
    check(mispredict[1].valid && mispredict[1].rob_id == 9'd511, "thread 1 reports 511");
    check(mispredict[0].valid && mispredict[0].rob_id == 9'd200, "thread 0 reports 200");
    set_wb(0, 1, find_entry(1, 9'd510), 9'd510, 1, 64'h1);
    set_wb(1, 1, find_entry(1, 9'd0), 9'd0, 1, 64'h1);
    set_wb(2, 1, find_entry(1, 9'd508), 9'd508, 1, 64'h1);
    step();
    check(mispredict[1].valid && mispredict[1].rob_id == 9'd508, "oldest across 511 to 0");
  endtask

  // Write back three consumed mispredicts of thread 0 and check the report of the due port
  task automatic rank_three(bit [RobIdBits-1:0] rob[3], int idx[3], int due, string what);
    for (int p = 0; p < NumWbPorts; p++) set_wb(p, 0, idx[p], rob[p], 1, 64'hf0 + 64'(p));
    step();
    check(
        mispredict[0].valid && mispredict[0].rob_id == rob[due] &&
          int'(mispredict[0].vpq_idx) == idx[due],
        $sformatf(
        "%s: report rob %03h idx %0d, expected rob %03h idx %0d",
        what,
        mispredict[0].rob_id,
        mispredict[0].vpq_idx,
        rob[due],
        idx[due]
        ));
    check(!mispredict[1].valid, $sformatf("%s: thread 1 has no report", what));
  endtask

  // Directed: mispredicts that the age compare does not order
  task automatic case_unordered_ranks();
    int entry_3;
    int entry_5;
    int entry_7;
    int entry_000;
    int entry_0c8;
    int orders[6][3];
    case_name = "unordered ranks";
    apply_reset(2);
    admit(0, 9'h003, 5, 1, 64'hab);
    admit(0, 9'h000, 1, 1, 64'hab);
    admit(0, 9'h0c8, 1, 1, 64'hab);
    entry_3   = find_entry(0, 9'h003);
    entry_5   = find_entry(0, 9'h005);
    entry_7   = find_entry(0, 9'h007);
    entry_000 = find_entry(0, 9'h000);
    entry_0c8 = find_entry(0, 9'h0c8);

    // Rank 0x105 ahead of 0x003, with 0x005 unordered against it
    rank_three('{9'h005, 9'h105, 9'h003}, '{entry_5, entry_5, entry_3}, 1, "005 105 003");
    rank_three('{9'h003, 9'h005, 9'h105}, '{entry_3, entry_5, entry_5}, 2, "003 005 105");
    rank_three('{9'h005, 9'h003, 9'h105}, '{entry_5, entry_3, entry_5}, 2, "005 003 105");

    // Rank 0x005 first, since 0x007 is older than 0x105
    rank_three('{9'h105, 9'h007, 9'h005}, '{entry_5, entry_7, entry_5}, 2, "105 007 005");

    // Take the lowest port when 0x000, 0x0c8 and 0x190 form a circle
    orders = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    foreach (orders[k]) begin
      bit [RobIdBits-1:0] circle_rob[3];
      int circle_idx[3];
      bit [RobIdBits-1:0] rob[3];
      int idx[3];
      circle_rob = '{9'h000, 9'h0c8, 9'h190};
      circle_idx = '{entry_000, entry_0c8, entry_000};
      for (int p = 0; p < 3; p++) begin
        rob[p] = circle_rob[orders[k][p]];
        idx[p] = circle_idx[orders[k][p]];
      end
      rank_three(rob, idx, 0, $sformatf("circle %03h %03h %03h", rob[0], rob[1], rob[2]));
    end
    step();
    check(!mispredict[0].valid, "no report after the last ranking");
  endtask

  // Directed: reset in mid-traffic, then an admission in the first cycle
  task automatic case_reset();
    case_name = "reset";
    apply_reset(2);
    admit(0, 9'd30, 9, 1, 64'h3);
    set_wb(0, 0, 40, 9'd31, 1, 64'h3);
    step();
    check(mispredict[0].valid, "report before the reset");
    apply_reset(3);
    check(!mispredict[0].valid, "a report in flight is lost at reset");
    for (int p = 0; p < NumLookupPorts; p++) set_lookup(p, 1'(p == 1), 9'(30 + p), 0, 64'd0);
    step();
    check(seen_grant == 3'b111, "admission in the first cycle after reset");
    repeat (3) step();
  endtask

  // Random traffic from a small ROB model per thread
  function automatic bit [RobIdBits-1:0] oldest_live(bit thread);
    bit [RobIdBits-1:0] oldest;
    oldest = rob_tail[thread];
    foreach (model[i]) begin
      if (model[i].held && model[i].thread == thread && rob_older(model[i].rob, oldest)) begin
        oldest = model[i].rob;
      end
    end
    return oldest;
  endfunction

  function automatic int pick_held(bit thread, bit need_resolved);
    int list[$];
    foreach (model[i]) begin
      if (model[i].held && model[i].thread == thread && (model[i].resolved || !need_resolved)) begin
        list.push_back(i);
      end
    end
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size()-1)];
  endfunction

  function automatic bit [RobIdBits-1:0] near_rob(bit thread);
    return rob_tail[thread] - RobIdBits'($urandom_range(40));
  endfunction

  task automatic random_cycle();
    bit flushing[NumThreads];
    int commit_port;
    int order[$];
    int withheld[$];

    // Flushes
    for (int t = 0; t < NumThreads; t++) begin
      flushing[t] = $urandom_range(99) < 3;
      if (flushing[t]) begin
        int idx;
        idx = pick_held(1'(t), 0);
        if (idx >= 0 && $urandom_range(3) != 0)
          set_flush(1'(t), model[idx].rob + 9'($urandom_range(1)));
        else set_flush(1'(t), near_rob(1'(t)));
      end
    end

    // Lookups of threads that neither flush nor exceed the ROB window
    for (int p = 0; p < NumLookupPorts; p++) begin
      bit thread;
      thread = 1'($urandom);
      if ($urandom_range(
              99
          ) < 70 && !flushing[thread] && int'(9'(rob_tail[thread] - oldest_live(
              thread
          ))) < RobWindow) begin
        set_lookup(p, thread, rob_tail[thread], 1'($urandom), $urandom_range(3
                   ) == 0 ? 64'($urandom_range(3)) : {$urandom, $urandom});
        rob_tail[thread] += 9'(1 + $urandom_range(2));
      end
    end

    // Writebacks, mostly of real loads
    for (int p = 0; p < NumWbPorts; p++) begin
      if ($urandom_range(99) < 60) begin
        bit thread;
        int idx;
        int kind;
        thread = 1'($urandom);
        idx = pick_held(thread, $urandom_range(9) != 0);
        kind = $urandom_range(99);
        if (idx >= 0 && kind < 80) begin
          bit consumed;
          bit [ValueBits-1:0] value;
          consumed = model[idx].predicted ? $urandom_range(9) < 7 : $urandom_range(19) == 0;
          value = $urandom_range(9) < 7 ? model[idx].predicted_value : {$urandom, $urandom};
          set_wb(p, thread, idx, model[idx].rob, consumed, value);
        end else if (idx >= 0 && kind < 86) begin
          set_wb(p, !thread, idx, model[idx].rob, 1'($urandom), {$urandom, $urandom});
        end else if (idx >= 0 && kind < 93) begin
          // Flip the wrap bit of a held entry or of a lower port's load, so the ids are unordered
          bit [RobIdBits-1:0] rob;
          rob = model[idx].rob;
          for (int lower = 0; lower < p; lower++) begin
            if (wb_stim[lower].valid && wb_stim[lower].thread == thread && 1'($urandom)) begin
              idx = int'(wb_stim[lower].idx);
              rob = wb_stim[lower].rob;
            end
          end
          set_wb(p, thread, idx, rob ^ 9'h100, $urandom_range(3) != 0, {$urandom, $urandom});
        end else begin
          // Place a far id 128 to 255 past a lower port's id, where three ids can form a circle
          bit [RobIdBits-1:0] rob;
          rob = 1'($urandom) ? near_rob(thread) : RobIdBits'($urandom);
          for (int lower = 0; lower < p; lower++) begin
            if (wb_stim[lower].valid && wb_stim[lower].thread == thread && 1'($urandom)) begin
              rob = wb_stim[lower].rob + RobIdBits'($urandom_range(128, 255));
            end
          end
          set_wb(p, thread, $urandom_range(NumEntries - 1), rob, $urandom_range(3) != 0, {
                 $urandom, $urandom});
        end
      end
    end

    // Commits of the oldest loads, mostly after their writeback
    commit_port = 0;
    order = '{0, 1};
    if (1'($urandom)) order = '{1, 0};
    foreach (order[k]) begin
      bit thread;
      thread = 1'(order[k]);
      for (int n = 0; n < 2 && commit_port < NumCommitPorts; n++) begin
        int oldest;
        oldest = -1;
        foreach (model[i]) begin
          if (model[i].held && model[i].thread == thread && (oldest < 0 || rob_older(
                  model[i].rob, model[oldest].rob
              )))
            oldest = i;
        end
        if (oldest < 0) break;
        if ($urandom_range(
                99
            ) < 50 && model[oldest].resolved && (model[oldest].written || $urandom_range(
                49
            ) == 0)) begin
          set_commit(commit_port, thread, oldest, model[oldest].rob);
          commit_port++;
          // Hide it so that the second commit of the thread takes the next oldest
          model[oldest].held = 1'b0;
          withheld.push_back(oldest);
        end else if ($urandom_range(99) < 2) begin
          set_commit(commit_port, thread, $urandom_range(NumEntries - 1), near_rob(thread));
          commit_port++;
          break;
        end else begin
          break;
        end
      end
    end
    foreach (withheld[k]) model[withheld[k]].held = 1'b1;

    // Squash the ROB tail with a flush
    for (int t = 0; t < NumThreads; t++) begin
      if (flushing[t] && rob_older(flush_stim[t].rob, rob_tail[t])) rob_tail[t] = flush_stim[t].rob;
    end
    step();
  endtask

  task automatic case_random();
    case_name = "random";
    apply_reset(2);
    unordered_cycles = 0;
    circular_cycles = 0;
    rob_tail[0] = 9'd400;
    rob_tail[1] = 9'd100;
    for (int c = 0; c < RandomCycles; c++) begin
      random_cycle();
      if (c % 5000 == 4999) begin
        $display("random: %0d cycles, %0d trained commits, %0d reports, %0d refusals", c + 1,
                 trained, reports, refused);
        $display("random: %0d reports with an unordered pair, %0d with circular ages",
                 unordered_cycles, circular_cycles);
      end
      if (c == RandomCycles / 2) begin
        apply_reset(2);
        rob_tail[0] = 9'd0;
      end
    end
    check(unordered_cycles > 0 && circular_cycles > 0,
          "random traffic must rank unordered and circular ages");
  endtask

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  task automatic run_case(string name);
    int unsigned failed_before;
    failed_before = failed;
    case (name)
      "admission": case_admission();
      "flush wrap": case_flush_wrap();
      "flush same cycle": case_flush_same_cycle();
      "check failures": case_check_failures();
      "mispredicts": case_mispredicts();
      "unordered ranks": case_unordered_ranks();
      "reset": case_reset();
      default: case_random();
    endcase
    $display("case %s: %0d checks so far, %0d new failures", name, passed + failed,
             failed - failed_before);
  endtask

  initial begin
    void'($urandom(Seed));
    clear_stim();
    clear_model();
    run_case("admission");
    run_case("flush wrap");
    run_case("flush same cycle");
    run_case("check failures");
    run_case("mispredicts");
    run_case("unordered ranks");
    run_case("reset");
    run_case("random");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end

endmodule
