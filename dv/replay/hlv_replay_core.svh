// Core model for the selective-replay engine

typedef enum int {
  OpAlu,
  OpLoad,
  OpStore,
  OpBranch
} hlv_replay_op_e;

// One instruction of the golden program
class hlv_replay_instr;
  hlv_replay_op_e op;
  int unsigned arch_dst;
  int unsigned num_src;
  int unsigned arch_src[NumSources];
  longint unsigned imm;
  longint unsigned golden_src[NumSources];
  longint unsigned golden_result;
  int unsigned golden_address;
  bit golden_taken;
endclass

// One instruction in flight
class hlv_replay_entry;
  int unsigned uid;
  bit thread;
  rob_id_t rob_id;
  longint unsigned seq;
  hlv_replay_instr instr;
  bit dst_valid;
  int unsigned dst;
  int unsigned old_dst;
  int unsigned src[NumSources];
  longint unsigned dispatch_cycle;
  bit squashed;

  // Prediction, with a token when marked within the credit
  bit predicted;
  bit with_token;
  longint unsigned prediction;

  // Execution state
  int unsigned generation;
  bit executed;
  int unsigned in_flight;
  bit selected_since_accept;
  bit verdict_given;
  longint unsigned verdict_cycle;
  int unsigned executions;

  // Reads of the last completed execution
  longint unsigned read_src[NumSources];
  int unsigned read_address;
  longint unsigned read_memory;
  longint unsigned result;

  // Memory reads of the latest selection, for the ordering check of stores
  bit memory_read_valid;
  int unsigned memory_address;
  int forward_uid;

  // Last store and branch execution
  bit store_valid;
  int unsigned store_address;
  longint unsigned store_data;
  bit branch_valid;
  bit branch_outcome;
endclass

// One execution between selection and completion
class hlv_replay_execution;
  hlv_replay_entry entry;
  int unsigned generation;
  longint unsigned done_cycle;
  longint unsigned src[NumSources];
  int unsigned address;
  longint unsigned memory;
  longint unsigned result;
  bit outcome;
endclass

class hlv_replay_core;
  localparam int unsigned ArchRegs = 8;
  localparam int unsigned MaxAddresses = 16;
  localparam int unsigned Registers = 1 << PregIdBits;
  localparam int unsigned RobIds = 1 << RobIdBits;
  localparam longint unsigned Poison = 64'hDEAD_0000_BAD0_0000;

  // Knobs, rates in parts per thousand
  bit thread_active[NumThreads];
  int unsigned dispatch_rate;
  int unsigned max_in_flight;
  int unsigned addresses;
  int unsigned load_share;
  int unsigned store_share;
  int unsigned branch_share;
  int unsigned predict_rate;
  int unsigned wrong_rate;
  int unsigned issue_rate;
  int unsigned reselect_rate;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned ready_rate;
  int unsigned accept_bound;
  int unsigned exception_rate;
  int unsigned commit_width;
  int unsigned commit_rate;
  int unsigned stall_limit;
  bit refetch_only;
  bit expect_zero_credit;
  bit drain;
  int unsigned hold_not_ready;

  // Golden program per thread
  hlv_replay_instr code[NumThreads][$];
  longint unsigned code_base[NumThreads];
  longint unsigned golden_regs[NumThreads][ArchRegs];
  longint unsigned golden_memory[NumThreads][MaxAddresses];
  longint unsigned fetch_seq[NumThreads];

  // Architectural state reached by commit
  longint unsigned committed_memory[NumThreads][MaxAddresses];
  longint unsigned commit_golden_regs[NumThreads][ArchRegs];
  longint unsigned commit_golden_memory[NumThreads][MaxAddresses];
  int unsigned commit_map[NumThreads][ArchRegs];

  // Rename and registers
  int unsigned rename_map[NumThreads][ArchRegs];
  int unsigned free_list[$];
  longint unsigned register_value[Registers];
  bit register_ready[Registers];

  // Window
  hlv_replay_entry rob[NumThreads][$];
  rob_id_t rob_tail[NumThreads];
  hlv_replay_execution executing[$];
  int unsigned next_uid;
  int unsigned shown_cycles[int unsigned];

  // Cycle state
  longint unsigned cycle;
  hlv_replay_entry flush_from[NumThreads];
  hlv_replay_entry accepted[$];
  hlv_replay_verdict_t verdicts[NumVerdict];
  int unsigned verdict_count;
  int unsigned late_dst[$];
  longint unsigned late_value[$];
  bit engine_up;
  longint unsigned last_commit_cycle;
  bit hung;
  int unsigned errors;

  // Counts since the engine last left reset, compared with the event counters
  longint unsigned granted[NumThreads];
  longint unsigned no_token[NumThreads];
  longint unsigned requests_seen[NumThreads];
  longint unsigned handshakes[NumThreads];
  longint unsigned barrier_cycles[NumThreads];
  longint unsigned refetches_seen[NumThreads];
  longint unsigned token_loads_committed[NumThreads];
  longint unsigned verdicts_with_token[NumThreads];

  // Totals over the whole test
  longint unsigned commits[NumThreads];
  longint unsigned replays_done[NumThreads];
  longint unsigned replays_ignored[NumThreads];
  longint unsigned flushes[NumThreads];
  longint unsigned rob_wraps[NumThreads];
  longint unsigned mispredicts_sent[NumThreads];
  longint unsigned verdicts_sent[NumThreads];
  longint unsigned engine_resets;
  longint unsigned c8_squashed;
  longint unsigned issue_reports;
  longint unsigned selections_void;

  function new();
    thread_active = '{1, 1};
    dispatch_rate = 700;
    max_in_flight = 48;
    addresses = 4;
    load_share = 300;
    store_share = 150;
    branch_share = 100;
    predict_rate = 800;
    wrong_rate = 250;
    issue_rate = 700;
    reselect_rate = 5;
    min_latency = 1;
    max_latency = 4;
    ready_rate = 700;
    accept_bound = 8;
    exception_rate = 2;
    commit_width = 4;
    commit_rate = 800;
    stall_limit = 3000;
    refetch_only = 0;
    expect_zero_credit = 0;
    drain = 0;
    hold_not_ready = 0;
    reset_state();
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic longint unsigned random64();
    return {$urandom, $urandom};
  endfunction

  function void error(string what);
    errors++;
    $display("ERROR cycle %0d: core: %s", cycle, what);
  endfunction

  // Value functions of the program
  function automatic longint unsigned mix(longint unsigned value);
    value ^= value >> 31;
    value *= 64'h9E37_79B9_7F4A_7C15;
    value ^= value >> 29;
    return value;
  endfunction

  function automatic longint unsigned alu_result(longint unsigned src[NumSources],
                                                 int unsigned count, longint unsigned imm);
    longint unsigned value;
    value = imm;
    for (int i = 0; i < count; i++) value = mix(value + src[i] + 64'(i));
    return value;
  endfunction

  function automatic int unsigned address_of(longint unsigned base, longint unsigned imm);
    return int'((base + imm) % 64'(addresses));
  endfunction

  function automatic bit branch_taken(longint unsigned src[NumSources], int unsigned count,
                                      longint unsigned imm);
    longint unsigned value;
    value = imm;
    for (int i = 0; i < count; i++) value ^= src[i];
    return value[3];
  endfunction

  // Set up registers, memory and program from scratch
  function void reset_state();
    int unsigned preg;
    free_list.delete();
    for (int p = 0; p < Registers; p++) begin
      register_value[p] = Poison;
      register_ready[p] = 0;
    end
    preg = 0;
    for (int t = 0; t < NumThreads; t++) begin
      code[t].delete();
      rob[t].delete();
      code_base[t] = 0;
      fetch_seq[t] = 0;
      rob_tail[t] = rob_id_t'($urandom);
      for (int r = 0; r < ArchRegs; r++) begin
        golden_regs[t][r] = random64();
        commit_golden_regs[t][r] = golden_regs[t][r];
        rename_map[t][r] = preg;
        commit_map[t][r] = preg;
        register_value[preg] = golden_regs[t][r];
        register_ready[preg] = 1;
        preg++;
      end
      for (int a = 0; a < MaxAddresses; a++) begin
        golden_memory[t][a] = random64();
        committed_memory[t][a] = golden_memory[t][a];
        commit_golden_memory[t][a] = golden_memory[t][a];
      end
    end
    for (int p = preg; p < Registers; p++) free_list.push_back(p);
    executing.delete();
    shown_cycles.delete();
    next_uid = 1;
    last_commit_cycle = 0;
    engine_up = 0;
  endfunction

  // Program generator with its in-order interpreter
  function void generate_instr(int unsigned thread);
    hlv_replay_instr instr;
    int unsigned roll;
    instr = new();
    roll = $urandom % 1000;
    if (roll < load_share) instr.op = OpLoad;
    else if (roll < load_share + store_share) instr.op = OpStore;
    else if (roll < load_share + store_share + branch_share) instr.op = OpBranch;
    else instr.op = OpAlu;
    case (instr.op)
      OpAlu: instr.num_src = pick(1, NumSources);
      OpLoad: instr.num_src = 1;
      OpStore: instr.num_src = 2;
      default: instr.num_src = pick(1, 2);
    endcase
    for (int i = 0; i < NumSources; i++) begin
      instr.arch_src[i] = (i < instr.num_src) ? $urandom % ArchRegs : 0;
      instr.golden_src[i] = (i < instr.num_src) ? golden_regs[thread][instr.arch_src[i]] : 0;
    end
    instr.imm = random64();
    instr.arch_dst = $urandom % ArchRegs;
    case (instr.op)
      OpAlu: begin
        instr.golden_result = alu_result(instr.golden_src, instr.num_src, instr.imm);
        golden_regs[thread][instr.arch_dst] = instr.golden_result;
      end
      OpLoad: begin
        instr.golden_address = address_of(instr.golden_src[0], instr.imm);
        instr.golden_result = golden_memory[thread][instr.golden_address];
        golden_regs[thread][instr.arch_dst] = instr.golden_result;
      end
      OpStore: begin
        instr.golden_address = address_of(instr.golden_src[0], instr.imm);
        instr.golden_result = instr.golden_src[1];
        golden_memory[thread][instr.golden_address] = instr.golden_result;
      end
      default: begin
        instr.golden_taken = branch_taken(instr.golden_src, instr.num_src, instr.imm);
      end
    endcase
    code[thread].push_back(instr);
  endfunction

  function hlv_replay_instr instr_at(int unsigned thread, longint unsigned seq);
    while (seq - code_base[thread] >= code[thread].size()) generate_instr(thread);
    return code[thread][seq-code_base[thread]];
  endfunction

  function automatic bit has_dst(hlv_replay_instr instr);
    return instr.op inside {OpAlu, OpLoad};
  endfunction

  function automatic bit older(rob_id_t a, rob_id_t b);
    return hlv_replay_older(a, b, MaxRobIndexBits);
  endfunction

  function hlv_replay_entry find_entry(bit thread, rob_id_t rob_id);
    foreach (rob[thread][i]) if (rob[thread][i].rob_id == rob_id) return rob[thread][i];
    return null;
  endfunction

  function int position_of(hlv_replay_entry entry);
    foreach (rob[entry.thread][i]) if (rob[entry.thread][i] == entry) return i;
    return -1;
  endfunction

  // Keep the oldest flush point of a thread
  function void add_flush(hlv_replay_entry entry);
    if (entry == null) return;
    if (flush_from[entry.thread] == null || older(entry.rob_id, flush_from[entry.thread].rob_id))
      flush_from[entry.thread] = entry;
  endfunction

  function hlv_replay_entry next_entry(hlv_replay_entry entry);
    int position;
    position = position_of(entry);
    if (position < 0 || position + 1 >= rob[entry.thread].size()) return null;
    return rob[entry.thread][position+1];
  endfunction

  // Squash from an entry on, restore the map and refetch from it
  function void squash_from(hlv_replay_entry first);
    int position;
    bit thread;
    thread = first.thread;
    position = position_of(first);
    if (position < 0) return;
    for (int i = rob[thread].size() - 1; i >= position; i--) begin
      hlv_replay_entry entry;
      entry = rob[thread][i];
      entry.squashed = 1;
      if (entry.dst_valid) begin
        rename_map[thread][entry.instr.arch_dst] = entry.old_dst;
        register_ready[entry.dst] = 0;
        register_value[entry.dst] = Poison;
        free_list.push_back(entry.dst);
      end
      if (shown_cycles.exists(entry.uid)) shown_cycles.delete(entry.uid);
      rob[thread].delete(i);
    end
    fetch_seq[thread] = first.seq;
    rob_tail[thread] = first.rob_id;
  endfunction

  // Squash every uncommitted instruction when the engine's reset starts
  function void engine_fell();
    engine_resets++;
    for (int t = 0; t < NumThreads; t++) begin
      c8_squashed += rob[t].size();
      if (rob[t].size() > 0) squash_from(rob[t][0]);
    end
    shown_cycles.delete();
  endfunction

  function void engine_rose();
    for (int t = 0; t < NumThreads; t++) begin
      granted[t] = 0;
      no_token[t] = 0;
      requests_seen[t] = 0;
      handshakes[t] = 0;
      barrier_cycles[t] = 0;
      refetches_seen[t] = 0;
      token_loads_committed[t] = 0;
      verdicts_with_token[t] = 0;
    end
  endfunction

  // Read the memory seen by a load at its selection
  function void load_memory(hlv_replay_entry load, int unsigned address,
                            output longint unsigned value, output int forward_uid);
    int position;
    position = position_of(load);
    value = committed_memory[load.thread][address];
    forward_uid = -1;
    for (int i = position - 1; i >= 0; i--) begin
      hlv_replay_entry store;
      store = rob[load.thread][i];
      if (store.instr.op == OpStore && store.store_valid && store.store_address == address) begin
        value = store.store_data;
        forward_uid = int'(store.uid);
        return;
      end
    end
  endfunction

  function bit is_accepted(hlv_replay_entry entry);
    foreach (accepted[i]) if (accepted[i] == entry) return 1;
    return 0;
  endfunction

  function bit sources_ready(hlv_replay_entry entry);
    for (int i = 0; i < entry.instr.num_src; i++) if (!register_ready[entry.src[i]]) return 0;
    return 1;
  endfunction

  // Start an execution: the sources and the memory are read now
  function hlv_replay_execution select(hlv_replay_entry entry);
    hlv_replay_execution execution;
    execution = new();
    execution.entry = entry;
    execution.generation = entry.generation;
    execution.done_cycle = cycle + pick(min_latency, max_latency);
    for (int i = 0; i < NumSources; i++)
      execution.src[i] = (i < entry.instr.num_src) ? register_value[entry.src[i]] : 0;
    case (entry.instr.op)
      OpAlu: execution.result = alu_result(execution.src, entry.instr.num_src, entry.instr.imm);
      OpLoad: begin
        int forward_uid;
        execution.address = address_of(execution.src[0], entry.instr.imm);
        load_memory(entry, execution.address, execution.memory, forward_uid);
        execution.result = execution.memory;
        entry.memory_read_valid = 1;
        entry.memory_address = execution.address;
        entry.forward_uid = forward_uid;
      end
      OpStore: begin
        execution.address = address_of(execution.src[0], entry.instr.imm);
        execution.result = execution.src[1];
      end
      default: execution.outcome = branch_taken(execution.src, entry.instr.num_src, entry.instr.imm);
    endcase
    entry.executed = 0;
    entry.in_flight++;
    entry.selected_since_accept = 1;
    entry.executions++;
    return execution;
  endfunction

  // Finish an execution that is not void
  function void complete(hlv_replay_execution execution);
    hlv_replay_entry entry;
    entry = execution.entry;
    entry.in_flight--;
    entry.executed = entry.in_flight == 0;
    entry.read_src = execution.src;
    entry.read_address = execution.address;
    entry.read_memory = execution.memory;
    entry.result = execution.result;
    case (entry.instr.op)
      OpAlu: begin
        register_value[entry.dst] = execution.result;
        register_ready[entry.dst] = 1;
      end
      OpLoad: begin
        if (entry.predicted) begin
          bit mispredict;
          mispredict = execution.result != entry.prediction;
          entry.verdict_given = 1;
          entry.verdict_cycle = cycle;
          late_dst.push_back(entry.dst);
          late_value.push_back(execution.result);
          verdicts[verdict_count].valid = 1;
          verdicts[verdict_count].thread = entry.thread;
          verdicts[verdict_count].rob_id = entry.rob_id;
          verdicts[verdict_count].mispredict = mispredict;
          verdict_count++;
          verdicts_sent[entry.thread]++;
          if (entry.with_token) verdicts_with_token[entry.thread]++;
          if (mispredict) mispredicts_sent[entry.thread]++;
        end else begin
          register_value[entry.dst] = execution.result;
          register_ready[entry.dst] = 1;
        end
      end
      OpStore: begin
        bit changed;
        bit had_value;
        int unsigned old_address;
        changed = !entry.store_valid || entry.store_address != execution.address ||
            entry.store_data != execution.result;
        had_value = entry.store_valid;
        old_address = entry.store_address;
        entry.store_valid = 1;
        entry.store_address = execution.address;
        entry.store_data = execution.result;
        if (changed) begin
          int position;
          position = position_of(entry);
          for (int i = position + 1; i < rob[entry.thread].size(); i++) begin
            hlv_replay_entry load;
            load = rob[entry.thread][i];
            if (load.instr.op != OpLoad || !load.memory_read_valid) continue;
            if (load.forward_uid == int'(entry.uid) || load.memory_address == execution.address ||
                (had_value && load.memory_address == old_address)) begin
              add_flush(load);
              break;
            end
          end
        end
      end
      default: begin
        if (execution.outcome != entry.instr.golden_taken ||
            (entry.branch_valid && execution.outcome != entry.branch_outcome))
          add_flush(next_entry(entry));
        entry.branch_valid = 1;
        entry.branch_outcome = execution.outcome;
      end
    endcase
  endfunction

  // Check the last execution against the golden program, then retire
  function void commit_entry(hlv_replay_entry entry);
    hlv_replay_instr instr;
    bit thread;
    string what;
    instr = entry.instr;
    thread = entry.thread;
    what = $sformatf("thread %0d seq %0d rob %0d op %s", thread, entry.seq, entry.rob_id,
                     instr.op.name());
    for (int i = 0; i < instr.num_src; i++)
      if (entry.read_src[i] != instr.golden_src[i])
        error($sformatf("commit of %s: source %0d (p%0d) read %h, actual value %h", what, i,
                        entry.src[i], entry.read_src[i], instr.golden_src[i]));
    if (instr.op inside {OpLoad, OpStore} && entry.read_address != instr.golden_address)
      error($sformatf("commit of %s: address %0d, actual %0d", what, entry.read_address,
                      instr.golden_address));
    if (instr.op == OpLoad && entry.read_memory != instr.golden_result)
      error($sformatf("commit of %s: loaded %h, actual %h", what, entry.read_memory,
                      instr.golden_result));
    if (entry.dst_valid && register_value[entry.dst] != instr.golden_result)
      error($sformatf("commit of %s: p%0d holds %h, actual %h", what, entry.dst,
                      register_value[entry.dst], instr.golden_result));
    if (instr.op == OpBranch && entry.branch_outcome != instr.golden_taken)
      error($sformatf("commit of %s: branch resolved %0d, actual %0d", what, entry.branch_outcome,
                      instr.golden_taken));

    // Retire
    if (entry.dst_valid) begin
      free_list.push_back(entry.old_dst);
      commit_map[thread][instr.arch_dst] = entry.dst;
      commit_golden_regs[thread][instr.arch_dst] = instr.golden_result;
    end
    if (instr.op == OpStore) begin
      committed_memory[thread][entry.store_address] = entry.store_data;
      commit_golden_memory[thread][instr.golden_address] = instr.golden_result;
    end
    if (entry.with_token) token_loads_committed[thread]++;
    while (code_base[thread] <= entry.seq) begin
      void'(code[thread].pop_front());
      code_base[thread]++;
    end
    commits[thread]++;
    last_commit_cycle = cycle;
  endfunction

  // One cycle: read the outputs at its start and fill the core's inputs
  function void step(ref hlv_replay_tb_in_t in, input hlv_replay_tb_out_t now,
                     input longint unsigned cycle_number);
    hlv_replay_entry candidates[$];
    int unsigned issue_count;
    bit up;

    cycle = cycle_number;
    flush_from = '{null, null};
    accepted.delete();
    late_dst.delete();
    late_value.delete();
    verdict_count = 0;
    in.dispatch = '0;
    in.issue = '0;
    in.verdict = '0;
    in.flush = '0;
    in.request_ready = '0;

    // Follow the engine's reset
    up = now.ready && in.rst_n;
    if (!up) begin
      if (engine_up) engine_fell();
      engine_up = 0;
      last_commit_cycle = cycle;
      return;
    end
    if (!engine_up) engine_rose();
    engine_up = 1;
    if (hold_not_ready > 0) hold_not_ready--;

    // Outputs seen in this cycle
    for (int t = 0; t < NumThreads; t++) begin
      if (now.barrier[t].valid) barrier_cycles[t]++;
      if (now.credit[t] > MaxTokens) error($sformatf("credit_o[%0d] is %0d", t, now.credit[t]));
      if (expect_zero_credit && now.credit[t] != 0)
        error($sformatf("credit_o[%0d] is %0d in a mode without credit", t, now.credit[t]));
    end

    // Replay requests and acceptances
    for (int s = 0; s < NumSlots; s++) begin
      hlv_replay_entry entry;
      bit ready;
      ready = hold_not_ready == 0 && chance(ready_rate);
      if (!now.request[s].valid) begin
        in.request_ready[s] = ready;
        continue;
      end
      requests_seen[now.request[s].thread]++;
      entry = find_entry(now.request[s].thread, now.request[s].rob_id);
      if (entry == null) begin
        error($sformatf("request slot %0d for thread %0d rob %0d, not in flight", s,
                        now.request[s].thread, now.request[s].rob_id));
        in.request_ready[s] = ready;
        if (ready) handshakes[now.request[s].thread]++;
        continue;
      end
      if (!entry.selected_since_accept)
        error($sformatf("request slot %0d for thread %0d rob %0d, not selected since %s", s,
                        entry.thread, entry.rob_id,
                        entry.executions > 0 ? "its last acceptance" : "its dispatch"));
      if (!now.barrier[entry.thread].valid || older(entry.rob_id, now.barrier[entry.thread].rob_id))
        error($sformatf("request for thread %0d rob %0d older than the barrier %0d/%0d",
                        entry.thread, entry.rob_id, now.barrier[entry.thread].valid,
                        now.barrier[entry.thread].rob_id));
      if (!shown_cycles.exists(entry.uid)) shown_cycles[entry.uid] = 0;
      if (hold_not_ready == 0 && shown_cycles[entry.uid] >= accept_bound) ready = 1;
      in.request_ready[s] = ready;
      if (ready) begin
        handshakes[entry.thread]++;
        if (!is_accepted(entry)) accepted.push_back(entry);
        shown_cycles.delete(entry.uid);
      end else begin
        shown_cycles[entry.uid]++;
      end
    end

    // Completions; an execution of an entry accepted now is void
    for (int i = 0; i < executing.size(); i++) begin
      hlv_replay_execution execution;
      hlv_replay_entry entry;
      execution = executing[i];
      entry = execution.entry;
      if (entry.squashed || execution.generation != entry.generation || is_accepted(entry))
      begin
        selections_void++;
        executing.delete(i);
        i--;
        continue;
      end
      if (execution.done_cycle > cycle) continue;
      if (entry.instr.op == OpLoad && entry.predicted) begin
        bit busy;
        busy = verdict_count == NumVerdict;
        for (int v = 0; v < verdict_count; v++)
          if (verdicts[v].thread == entry.thread && verdicts[v].rob_id == entry.rob_id) busy = 1;
        if (busy) begin
          execution.done_cycle = cycle + 1;
          continue;
        end
      end
      complete(execution);
      executing.delete(i);
      i--;
    end
    for (int v = 0; v < verdict_count; v++) in.verdict[v] = verdicts[v];

    // Refetch reports
    for (int t = 0; t < NumThreads; t++) begin
      hlv_replay_entry load;
      if (!now.refetch[t].valid) continue;
      refetches_seen[t]++;
      load = find_entry(t, now.refetch[t].rob_id);
      if (load == null) begin
        error($sformatf("refetch report for thread %0d rob %0d, not in flight", t,
                        now.refetch[t].rob_id));
        continue;
      end
      if (load.instr.op != OpLoad || !load.predicted || load.with_token)
        error($sformatf("refetch report for thread %0d rob %0d, which %s", t, load.rob_id,
                        load.with_token ? "was given a token" : "never gave such a verdict"));
      add_flush(next_entry(load));
    end

    // Exceptions
    for (int t = 0; t < NumThreads; t++)
      if (!drain && rob[t].size() > 0 && chance(exception_rate))
        add_flush(rob[t][$urandom%rob[t].size()]);

    // Selection
    for (int t = 0; t < NumThreads; t++)
      foreach (rob[t][i]) begin
        hlv_replay_entry entry;
        entry = rob[t][i];
        if (entry.dispatch_cycle >= cycle || !sources_ready(entry)) continue;
        if (entry.in_flight == 0 && !entry.executed) candidates.push_back(entry);
        else if (entry.in_flight == 0 && !drain && chance(reselect_rate))
          candidates.push_back(entry);
      end
    candidates.shuffle();
    issue_count = 0;
    foreach (candidates[i]) begin
      hlv_replay_entry entry;
      if (issue_count == NumIssue) break;
      entry = candidates[i];
      if (!chance(issue_rate)) continue;
      executing.push_back(select(entry));
      in.issue[issue_count].valid = 1;
      in.issue[issue_count].thread = entry.thread;
      in.issue[issue_count].rob_id = entry.rob_id;
      in.issue[issue_count].dst_valid = entry.dst_valid;
      in.issue[issue_count].dst = entry.dst_valid ? preg_id_t'(entry.dst) : '0;
      for (int s = 0; s < NumSources; s++) begin
        in.issue[issue_count].src_valid[s] = s < entry.instr.num_src;
        in.issue[issue_count].src[s] = s < entry.instr.num_src ? preg_id_t'(entry.src[s]) : '0;
      end
      issue_count++;
      issue_reports++;
    end

    // Acceptances take effect after this cycle's selections, which they void
    foreach (accepted[i]) begin
      hlv_replay_entry entry;
      entry = accepted[i];
      if (flush_from[entry.thread] != null && !older(entry.rob_id, flush_from[entry.thread].rob_id))
      begin
        replays_ignored[entry.thread]++;
        continue;
      end
      entry.generation++;
      entry.executed = 0;
      entry.in_flight = 0;
      entry.selected_since_accept = 0;
      if (entry.dst_valid) register_ready[entry.dst] = 0;
      replays_done[entry.thread]++;
    end

    // Loaded values of predicted loads, written at the verdict
    foreach (late_dst[i]) begin
      register_value[late_dst[i]] = late_value[i];
      register_ready[late_dst[i]] = 1;
    end

    // Flushes
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_from[t] == null) continue;
      in.flush[t].valid = 1;
      in.flush[t].rob_id = flush_from[t].rob_id;
      flushes[t]++;
      squash_from(flush_from[t]);
    end

    // Commit
    for (int t = 0; t < NumThreads; t++) begin
      if (!chance(commit_rate) && !drain) continue;
      for (int n = 0; n < commit_width && rob[t].size() > 0; n++) begin
        hlv_replay_entry entry;
        entry = rob[t][0];
        if (!entry.executed || entry.in_flight > 0) break;
        if (now.barrier[t].valid && !older(entry.rob_id, now.barrier[t].rob_id)) break;
        if (entry.predicted && !(entry.verdict_given && entry.verdict_cycle < cycle)) break;
        for (int s = 0; s < NumSlots; s++)
          if (now.request[s].valid && now.request[s].thread == t &&
              now.request[s].rob_id == entry.rob_id)
            error($sformatf("thread %0d rob %0d may commit while it is requested", t,
                            entry.rob_id));
        commit_entry(entry);
        void'(rob[t].pop_front());
      end
    end

    // Dispatch
    dispatch(in, now);

    // Progress
    if (!hung && cycle - last_commit_cycle > stall_limit &&
        (rob[0].size() > 0 || rob[1].size() > 0)) begin
      error($sformatf("no commit for %0d cycles", stall_limit));
      hung = 1;
    end
  endfunction

  function void dispatch(ref hlv_replay_tb_in_t in, input hlv_replay_tb_out_t now);
    int unsigned slot;
    int unsigned credit_used[NumThreads];
    bit order[NumSlots];
    if (drain) return;
    credit_used = '{0, 0};

    // Interleave the threads over the slots, program order within each
    for (int s = 0; s < NumSlots; s++) order[s] = $urandom % 2;
    slot = 0;
    for (int s = 0; s < NumSlots; s++) begin
      bit thread;
      hlv_replay_instr instr;
      hlv_replay_entry entry;
      thread = order[s];
      if (!thread_active[thread] || in.flush[thread].valid) continue;
      if (!chance(dispatch_rate)) continue;
      if (rob[thread].size() >= max_in_flight) continue;
      instr = instr_at(thread, fetch_seq[thread]);
      if (has_dst(instr) && free_list.size() == 0) continue;

      // Rename
      entry = new();
      entry.uid = next_uid++;
      entry.thread = thread;
      entry.rob_id = rob_tail[thread];
      entry.seq = fetch_seq[thread];
      entry.instr = instr;
      entry.dispatch_cycle = cycle;
      entry.forward_uid = -1;
      for (int i = 0; i < NumSources; i++)
        entry.src[i] = i < instr.num_src ? rename_map[thread][instr.arch_src[i]] : 0;
      entry.dst_valid = has_dst(instr);
      if (entry.dst_valid) begin
        entry.dst = free_list.pop_front();
        entry.old_dst = rename_map[thread][instr.arch_dst];
        rename_map[thread][instr.arch_dst] = entry.dst;
        register_ready[entry.dst] = 0;
        register_value[entry.dst] = Poison;
      end

      // Prediction within the credit, or beyond it in refetch-only mode
      if (instr.op == OpLoad && chance(predict_rate)) begin
        if (credit_used[thread] < now.credit[thread]) begin
          entry.predicted = 1;
          entry.with_token = 1;
          credit_used[thread]++;
          granted[thread]++;
        end else if (refetch_only) begin
          entry.predicted = 1;
          no_token[thread]++;
        end
      end
      if (entry.predicted) begin
        entry.prediction = chance(wrong_rate) ? instr.golden_result ^ (random64() | 1) :
            instr.golden_result;
        register_value[entry.dst] = entry.prediction;
        register_ready[entry.dst] = 1;
      end

      // Present
      in.dispatch[slot].valid = 1;
      in.dispatch[slot].thread = thread;
      in.dispatch[slot].rob_id = entry.rob_id;
      in.dispatch[slot].dst_valid = entry.dst_valid;
      in.dispatch[slot].dst = entry.dst_valid ? preg_id_t'(entry.dst) : '0;
      for (int i = 0; i < NumSources; i++) begin
        in.dispatch[slot].src_valid[i] = i < instr.num_src;
        in.dispatch[slot].src[i] = i < instr.num_src ? preg_id_t'(entry.src[i]) : '0;
      end
      in.dispatch[slot].predicted = entry.predicted;
      slot++;
      rob[thread].push_back(entry);
      fetch_seq[thread]++;
      rob_tail[thread] = rob_tail[thread] + 1;
      if (rob_tail[thread] == 0) rob_wraps[thread]++;
    end
  endfunction

  function bit idle();
    return rob[0].size() == 0 && rob[1].size() == 0;
  endfunction

  // Architectural state after the drain
  function void check_state();
    for (int t = 0; t < NumThreads; t++) begin
      for (int r = 0; r < ArchRegs; r++)
        if (register_value[commit_map[t][r]] != commit_golden_regs[t][r])
          error($sformatf("thread %0d x%0d holds %h, actual %h", t, r,
                          register_value[commit_map[t][r]], commit_golden_regs[t][r]));
      for (int a = 0; a < addresses; a++)
        if (committed_memory[t][a] != commit_golden_memory[t][a])
          error($sformatf("thread %0d memory %0d holds %h, actual %h", t, a,
                          committed_memory[t][a], commit_golden_memory[t][a]));
    end
    if (free_list.size() + NumThreads * ArchRegs != Registers)
      error($sformatf("%0d registers free after the drain, %0d expected", free_list.size(),
                      Registers - NumThreads * ArchRegs));
  endfunction

  function string summary();
    return $sformatf({"commits %0d/%0d, replays %0d/%0d (ignored %0d/%0d), flushes %0d/%0d, ",
                      "verdicts %0d/%0d (mispredict %0d/%0d), wraps %0d/%0d, resets %0d, ",
                      "C8 squashed %0d, void executions %0d, issue reports %0d"}, commits[0],
                     commits[1], replays_done[0], replays_done[1], replays_ignored[0],
                     replays_ignored[1], flushes[0], flushes[1], verdicts_sent[0],
                     verdicts_sent[1], mispredicts_sent[0], mispredicts_sent[1], rob_wraps[0],
                     rob_wraps[1], engine_resets, c8_squashed, selections_void, issue_reports);
  endfunction

endclass
