// Selective-replay benefit bench

module tb_benefit;
  import hlv_pkg::*;
  import hlv_tb_pkg::*;

  localparam int unsigned RenameWidth = 4;
  localparam int unsigned CommitWidth = 4;
  localparam int unsigned RobEntries = 256;
  localparam int unsigned Tokens = 16;
  localparam int unsigned ResponseDelay = 3;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RegisterCount = 32;
  localparam longint StallLimit = 10000;
  localparam longint DrainLimit = 2000;
  localparam int unsigned ProgressPeriod = 50000;

  typedef enum int {
    KindOther,
    KindLoad,
    KindStore,
    KindBranch
  } kind_e;

  // One executed instruction and its timing
  typedef struct {
    logic [63:0] pc;
    kind_e kind;
    int unsigned destination;
    int unsigned source[2];
    logic [63:0] value;
    logic [63:0] address;
    int unsigned bytes;
    longint rename_cycle;
    bit vpq_valid;
    logic [VpqIdxBits-1:0] vpq_idx;
    bit predicted;
    logic [63:0] predicted_value;
    bit token;
  } instruction_t;

  // Totals of one run
  typedef struct {
    longint instructions;
    longint loads;
    longint predicted;
    longint mispredicts;
    longint replay_mispredicts;
    longint replayed;
    longint discarded;
    longint fallbacks;
    longint fallback_discarded;
    longint no_token;
    longint memory_cases;
    longint branch_cases;
    longint entries;
    longint cycles;
  } totals_t;

  hlv_scoreboard sb;
  hlv_model model;
  instruction_t executed[$];
  totals_t totals;

  // Run settings
  string trace_path;
  string label;
  string profile_name;
  int unsigned latency;
  bit profile_five;

  // Pipeline state
  int unsigned renamed;
  int unsigned committed;
  int group_first[longint];
  int group_last[longint];
  int lookup_slot[4][NumLookupPorts];
  longint token_release[$];
  longint last_commit;
  int unsigned show_limit;
  int unsigned shown;

  function automatic void fatal_error(string text);
    $display("BENEFIT FAIL %s: %s", label, text);
    $fatal(1, "%s", text);
  endfunction

  // Read the per-instruction trace
  function automatic void read_trace(string path);
    int file;
    int fields;
    string line;
    string kind;
    instruction_t entry;
    file = $fopen(path, "r");
    if (file == 0) fatal_error($sformatf("cannot open %s", path));
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      entry = '{kind: KindOther, default: 0};
      fields = $sscanf(
          line,
          "%h %s %d %d %d %h %h %d",
          entry.pc,
          kind,
          entry.destination,
          entry.source[0],
          entry.source[1],
          entry.value,
          entry.address,
          entry.bytes
      );
      if (fields != 8 || entry.destination >= RegisterCount || entry.source[0] >= RegisterCount ||
          entry.source[1] >= RegisterCount) begin
        fatal_error($sformatf("unparsed line in %s: %s", path, line));
      end
      case (kind)
        "O": entry.kind = KindOther;
        "L": entry.kind = KindLoad;
        "S": entry.kind = KindStore;
        "B": entry.kind = KindBranch;
        default: fatal_error($sformatf("unknown kind %s in %s", kind, path));
      endcase
      entry.rename_cycle = -1;
      executed.push_back(entry);
    end
    $fclose(file);
    if (executed.size() == 0) fatal_error($sformatf("%s holds no instructions", path));
    $display("%s: %0d instructions read from %s", label, executed.size(), path);
  endfunction

  function automatic bit is_lookup(int unsigned index);
    return executed[index].kind == KindLoad && executed[index].destination != 0;
  endfunction

  function automatic longint dispatch_cycle(int unsigned index);
    return executed[index].rename_cycle + ResponseDelay;
  endfunction

  function automatic bit overlaps(logic [63:0] first, int unsigned first_bytes, logic [63:0] second,
                                  int unsigned second_bytes);
    return first < second + second_bytes && second < first + first_bytes;
  endfunction

  // Replay and refetch sets of one mispredicted load at its verdict
  function automatic void measure_mispredict(int unsigned load, longint now);
    bit tainted[RegisterCount];
    logic [63:0] store_address[$];
    int unsigned store_bytes[$];
    int unsigned replayed;
    int unsigned discarded;
    bit memory_case;
    bit branch_case;
    replayed = 0;
    discarded = 0;
    memory_case = 0;
    branch_case = 0;
    foreach (tainted[number]) tainted[number] = 0;
    tainted[executed[load].destination] = 1;

    // Walk the younger instructions dispatched before the verdict
    for (
        int unsigned index = load + 1; index < renamed && dispatch_cycle(index) < now; index++
    ) begin
      bit dependent;
      discarded++;
      dependent = 0;
      foreach (executed[index].source[slot]) begin
        if (executed[index].source[slot] != 0 && tainted[executed[index].source[slot]])
          dependent = 1;
      end
      if (dependent) replayed++;
      if (dependent && executed[index].kind == KindBranch) branch_case = 1;
      if (executed[index].kind == KindLoad) begin
        foreach (store_address[store]) begin
          if (overlaps(
                  executed[index].address,
                  executed[index].bytes,
                  store_address[store],
                  store_bytes[store]
              ))
            memory_case = 1;
        end
      end
      if (dependent && executed[index].kind == KindStore) begin
        store_address.push_back(executed[index].address);
        store_bytes.push_back(executed[index].bytes);
      end
      if (executed[index].destination != 0) tainted[executed[index].destination] = dependent;
    end

    if (discarded >= RobEntries || replayed > discarded)
      fatal_error($sformatf("window of %0d with %0d replayed", discarded, replayed));

    if (shown < show_limit) begin
      shown++;
      $display("%s: mispredict at %0x, predicted %0x, loaded %0x, %0d replayed of %0d%s", label,
               executed[load].pc, executed[load].predicted_value, executed[load].value, replayed,
               discarded, executed[load].token ? "" : ", no token");
    end
    if (executed[load].token) begin
      totals.replay_mispredicts++;
      totals.replayed += replayed;
      totals.discarded += discarded;
      if (memory_case) totals.memory_cases++;
      if (branch_case) totals.branch_cases++;
    end else begin
      totals.fallbacks++;
      totals.fallback_discarded += discarded;
    end
  endfunction

  // Response of one port, mirrored from the model's expectation
  function automatic hlv_lookup_rsp_t response(int unsigned port, ref bit taken[VpqEntries]);
    hlv_lookup_rsp_t rsp;
    int found;
    int index;
    tb_lookup_t record;
    rsp   = '0;
    found = -1;
    foreach (model.inflight[item]) begin
      if (model.inflight[item].cycle == model.cycle - ResponseDelay &&
          model.inflight[item].port == int'(port))
        found = item;
    end
    if (found < 0) return rsp;
    record = model.inflight[found];
    if (record.killed) return rsp;
    rsp.valid = 1'b1;
    rsp.rob_id = record.req.rob_id;
    rsp.reason = record.reason;
    rsp.predicted = record.reason == ReasonPredicted;
    rsp.value = rsp.predicted ? record.value : '0;
    if (record.admitted) begin
      index = -1;
      for (int entry = 0; entry < VpqPerThreadTb; entry++) begin
        int candidate = int'(record.req.thread) * VpqPerThreadTb + entry;
        if (!model.vpq[candidate].held && model.vpq[candidate].free_from <= record.cycle &&
            !taken[candidate]) begin
          index = candidate;
          break;
        end
      end
      if (index < 0) fatal_error("no free VPQ entry for an admitted lookup");
      taken[index]  = 1'b1;
      rsp.vpq_valid = 1'b1;
      rsp.vpq_idx   = VpqIdxBits'(index);
    end
    return rsp;
  endfunction

  // Outputs that the predictor would give, taken from the model itself. The model checks every
  // response against its own expectation, so the bench answers with exactly that expectation and
  // with a VPQ index that the model holds free.
  function automatic tb_outputs_t mirror_outputs(tb_inputs_t in);
    tb_outputs_t out;
    bit taken[VpqEntries];
    out = '0;
    foreach (taken[entry]) taken[entry] = 1'b0;
    out.ready  = in.rst_n && model.prev_rst_n;
    out.pready = out.ready;
    if (!out.ready) return out;
    for (int port = 0; port < NumLookupPorts; port++) out.rsp[port] = response(port, taken);
    for (int thread = 0; thread < NumThreads; thread++) begin
      out.mispredict[thread] = model.mp_valid[thread] ? model.mp_expected[thread] : '0;
    end
    return out;
  endfunction

  // Step the model by one cycle and stop at any disagreement
  function automatic void step_model(tb_inputs_t in, tb_outputs_t out);
    model.step(in, out);
    if (model.step_errors.size() != 0) fatal_error(model.step_errors[0]);
    if (model.forks.size() != 0) fatal_error("two writebacks of one load in one cycle");
  endfunction

  function automatic void step_idle(bit reset_released);
    tb_inputs_t in;
    in = '0;
    in.rst_n = reset_released;
    step_model(in, mirror_outputs(in));
  endfunction

  // Take the responses of the lookups renamed three cycles ago and grant tokens
  function automatic void dispatch_group(tb_outputs_t out, longint now);
    int unsigned credit;
    int unsigned granted;
    longint renamed_at;
    while (token_release.size() > 0 && token_release[0] <= now - 1)
    void'(token_release.pop_front());
    credit = Tokens - token_release.size();
    granted = 0;
    renamed_at = now - ResponseDelay;
    for (int port = 0; port < NumLookupPorts; port++) begin
      int index = lookup_slot[renamed_at%4][port];
      hlv_lookup_rsp_t rsp = out.rsp[port];
      lookup_slot[renamed_at%4][port] = -1;
      if (index < 0) continue;
      if (!rsp.valid || rsp.rob_id != RobIdBits'(index))
        fatal_error($sformatf("no response for the load at %0x", executed[index].pc));
      executed[index].vpq_valid = rsp.vpq_valid;
      if (rsp.vpq_valid) totals.entries++;
      executed[index].vpq_idx = rsp.vpq_idx;
      executed[index].predicted = rsp.predicted;
      executed[index].predicted_value = rsp.value;
      if (!rsp.predicted) continue;
      totals.predicted++;
      if (granted < credit) begin
        executed[index].token = 1'b1;
        granted++;
        token_release.push_back(now + longint'(latency) + 1);
      end else totals.no_token++;
    end
  endfunction

  // Verdicts of the loads dispatched a latency ago, as writebacks
  function automatic void verdicts(ref tb_inputs_t in, input longint now);
    longint renamed_at;
    int port;
    renamed_at = now - longint'(latency) - ResponseDelay;
    if (!group_first.exists(renamed_at)) return;
    port = 0;
    for (int index = group_first[renamed_at]; index < group_last[renamed_at]; index++) begin
      if (!is_lookup(index) || !executed[index].vpq_valid) continue;
      in.wb[port].valid = 1'b1;
      in.wb[port].thread = 1'b0;
      in.wb[port].vpq_idx = executed[index].vpq_idx;
      in.wb[port].rob_id = RobIdBits'(index);
      in.wb[port].consumed = executed[index].predicted;
      in.wb[port].value = executed[index].value;
      port++;
      if (executed[index].predicted && executed[index].predicted_value != executed[index].value) begin
        totals.mispredicts++;
        measure_mispredict(index, now);
      end
    end
    group_first.delete(renamed_at);
    group_last.delete(renamed_at);
  endfunction

  // In-order commit behind the verdicts, two predictor entries a cycle
  function automatic void commits(ref tb_inputs_t in, input longint now);
    int unsigned ports;
    ports = 0;
    for (int unsigned slot = 0; slot < CommitWidth && committed < renamed; slot++) begin
      longint ready_at = dispatch_cycle(committed) + 1;
      if (executed[committed].kind == KindLoad) ready_at += longint'(latency);
      if (ready_at > now) break;
      if (is_lookup(committed) && executed[committed].vpq_valid) begin
        if (ports == NumCommitPorts) break;
        in.commit[ports].valid   = 1'b1;
        in.commit[ports].thread  = 1'b0;
        in.commit[ports].vpq_idx = executed[committed].vpq_idx;
        in.commit[ports].rob_id  = RobIdBits'(committed);
        ports++;
      end
      committed++;
      last_commit = now;
    end
  endfunction

  // Rename up to four instructions, three of them loads, while the ROB has room
  function automatic void rename(ref tb_inputs_t in, input longint now);
    int unsigned port;
    port = 0;
    group_first[now] = renamed;
    for (int unsigned slot = 0; slot < RenameWidth && renamed < executed.size(); slot++) begin
      if (renamed - committed >= RobEntries) break;
      if (is_lookup(renamed)) begin
        if (port == NumLookupPorts) break;
        in.lookup[port].valid = 1'b1;
        in.lookup[port].thread = 1'b0;
        in.lookup[port].domain = '0;
        in.lookup[port].pc = executed[renamed].pc;
        in.lookup[port].rob_id = RobIdBits'(renamed);
        lookup_slot[now%4][port] = renamed;
        totals.loads++;
        port++;
      end
      executed[renamed].rename_cycle = now;
      renamed++;
    end
    group_last[now] = renamed;
  endfunction

  // Reset, enable last-four mode with the chosen profile and wait out the sweep
  function automatic void start_model();
    tb_inputs_t in;
    logic [ApbDataBits-1:0] control;
    control = ApbDataBits'(reg_key(KeyCtrlEnable));
    if (profile_five) control |= ApbDataBits'(reg_key(KeyCtrlProfile));
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) step_idle(1'b0);
    step_idle(1'b1);

    // Write CTRL in a setup and an access cycle
    in = '0;
    in.rst_n = 1'b1;
    in.psel = 1'b1;
    in.pwrite = 1'b1;
    in.paddr = ApbAddrBits'(reg_key(KeyRegCtrl));
    in.pwdata = control;
    in.pstrb = '1;
    in.pprot = 3'b001;
    step_model(in, mirror_outputs(in));
    in.penable = 1'b1;
    step_model(in, mirror_outputs(in));
    if (model.ctrl_reg != control) fatal_error($sformatf("CTRL holds 0x%0x", model.ctrl_reg));

    while (model.ready_cycles <= InitCycles + 1) step_idle(1'b1);
  endfunction

  // Run the program to its last commit
  task automatic run();
    tb_inputs_t in;
    tb_outputs_t out;
    longint start;
    longint now;
    start_model();
    start = model.cycle;
    foreach (lookup_slot[stage, port]) lookup_slot[stage][port] = -1;
    renamed = 0;
    committed = 0;
    last_commit = start;
    while (committed < executed.size()) begin
      now = model.cycle;
      in = '0;
      in.rst_n = 1'b1;
      verdicts(in, now);
      out = mirror_outputs(in);
      dispatch_group(out, now);
      commits(in, now);
      rename(in, now);
      step_model(in, out);
      if (now - last_commit > StallLimit)
        fatal_error($sformatf("no commit for %0d cycles", StallLimit));
      if ((now - start) % ProgressPeriod == 0) begin
        $display("%s: cycle %0d, %0d of %0d instructions committed", label, now - start, committed,
                 executed.size());
      end
    end
    totals.cycles = model.cycle - start;
    totals.instructions = executed.size();

    // Let the last updates land
    for (longint drain = 0; !model.training_idle(); drain++) begin
      if (drain > DrainLimit) fatal_error("training still busy after the drain");
      step_idle(1'b1);
    end
  endtask

  // Compare the run's counts with the model's own
  function automatic void cross_check();
    longint settled;
    longint counts  [NumCounters];
    counts = model.totals[0];
    settled = counts[CntTrained] + counts[CntDropQueueFull] + counts[CntDropStale] +
        counts[CntDropSuppressed] + counts[CntRefusals];
    if (model.stat_responses != totals.loads)
      fatal_error($sformatf("model answered %0d lookups of %0d", model.stat_responses, totals.loads
                  ));
    if (counts[CntLookups] != totals.loads || counts[CntPredictions] != totals.predicted)
      fatal_error($sformatf(
                  "model counted %0d lookups and %0d predictions, bench %0d and %0d",
                  counts[CntLookups],
                  counts[CntPredictions],
                  totals.loads,
                  totals.predicted
                  ));
    if (counts[CntIncorrect] != totals.mispredicts ||
        counts[CntCorrect] + counts[CntIncorrect] != totals.predicted)
      fatal_error($sformatf(
                  "model counted %0d correct and %0d incorrect, bench %0d mispredicts",
                  counts[CntCorrect],
                  counts[CntIncorrect],
                  totals.mispredicts
                  ));
    if (counts[CntCommitted] != totals.entries || counts[CntDropProtocol] != 0)
      fatal_error($sformatf(
                  "model counted %0d commits and %0d protocol drops for %0d entries",
                  counts[CntCommitted],
                  counts[CntDropProtocol],
                  totals.entries
                  ));
    if (settled != counts[CntCommitted])
      fatal_error($sformatf("%0d updates settled for %0d commits", settled, counts[CntCommitted]));
    if (model.totals[1][CntLookups] != 0) fatal_error("thread 1 made a lookup");
    if (totals.replay_mispredicts + totals.fallbacks != totals.mispredicts)
      fatal_error("a mispredict was neither replayed nor refetched");
    $display("%s: predictor trained %0d of %0d committed loads, dropped %0d with a full queue",
             label, counts[CntTrained], counts[CntCommitted], counts[CntDropQueueFull]);
  endfunction

  initial begin
    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "missing +trace=");
    if (!$value$plusargs("latency=%d", latency)) $fatal(1, "missing +latency=");
    if (!$value$plusargs("profile=%s", profile_name)) profile_name = "five";
    if (!$value$plusargs("label=%s", label)) label = trace_path;
    if (!$value$plusargs("show=%d", show_limit)) show_limit = 0;
    if (profile_name != "five" && profile_name != "four")
      $fatal(1, "unknown profile %s", profile_name);
    if (latency < ResponseDelay) $fatal(1, "latency %0d is below the response delay", latency);
    profile_five = profile_name == "five";
    totals = '{default: 0};
    $display("%s: latency %0d cycles, %s-bit counter profile", label, latency,
             profile_five ? "5" : "4");

    read_trace(trace_path);
    sb = new();
    model = new(sb);
    run();
    cross_check();
    $display(
        "%s: %0d cycles, %0d loads, %0d predicted, %0d mispredicts, %0d replayed, %0d refetched",
        label, totals.cycles, totals.loads, totals.predicted, totals.mispredicts,
        totals.replay_mispredicts, totals.fallbacks);
    $display("BENEFIT %s %0d %s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", label,
             latency, profile_name, totals.instructions, totals.loads, totals.predicted,
             totals.mispredicts, totals.replay_mispredicts, totals.replayed, totals.discarded,
             totals.fallbacks, totals.fallback_discarded, totals.no_token, totals.branch_cases,
             totals.memory_cases, totals.cycles);
    $finish;
  end

endmodule
