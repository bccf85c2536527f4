// Rename, load pipe, ROB and APB models

typedef struct {
  bit [RobIdBits-1:0] rob_id;
  bit is_load;
  bit [63:0] pc;
  bit [DomainBits-1:0] domain;
  bit [63:0] value;
  longint lookup_cycle;
  int port;
  bit responded;
  bit has_entry;
  bit [VpqIdxBits-1:0] vpq_idx;
  bit predicted;
  bit [63:0] pred_value;
  int wb_count;
  longint wb_cycle;
} tb_rob_entry_t;

// One load PC and its value pattern
typedef struct {
  bit [63:0] pc;
  int kind;
  bit [63:0] base;
  bit [63:0] stride;
  int period;
  longint occurrence;
} tb_load_pc_t;

// Value that the core models write back for a load of a domain. Values differ by domain, so that
// a prediction across domains is visible
function automatic bit [63:0] domain_value(bit [DomainBits-1:0] domain, bit [63:0] value);
  return value ^ (64'(domain) << 56);
endfunction

localparam int PatternConstant = 0;
localparam int PatternStrided = 1;
localparam int PatternRepeating = 2;
localparam int PatternRandom = 3;

class hlv_core_bfm;
  hlv_rng rng;
  longint cycle;

  // Traffic knobs
  int lookup_percent = 100;
  bit [NumLookupPorts-1:0] port_mask = '1;
  int commit_width = NumCommitPorts;
  int thread_percent[NumThreads] = '{50, 50};
  bit alternate_threads;
  int gap_percent = 10;
  int max_inflight = 96;
  int wb_percent = 60;
  int wb_again_percent = 0;
  int consume_percent = 90;
  int consume_unpredicted_percent = 0;
  int commit_percent = 90;
  int flush_percent = 1;
  int branch_percent = 5;
  int domain_change_percent = 0;
  int bad_wb_percent = 0;
  int bad_commit_percent = 0;
  int early_commit_percent = 0;
  bit lookups_on = 1;
  bit wb_on = 1;
  bit commit_on = 1;
  bit flush_in_wb_cycle;

  // Per-thread state
  tb_rob_entry_t rob[NumThreads][$];
  bit [RobIdBits-1:0] next_rob_id[NumThreads];
  tb_load_pc_t loads[NumThreads][$];
  int load_pos[NumThreads];
  bit [DomainBits-1:0] domain[NumThreads];
  bit [DomainBits-1:0] domain_pool[NumThreads][$];

  // Directed transfers for the next cycle, placed by tests
  hlv_lookup_req_t forced_lookup[NumLookupPorts];
  bit forced_lookup_valid[NumLookupPorts];
  hlv_wb_req_t forced_wb[NumWbPorts];
  bit forced_wb_valid[NumWbPorts];
  hlv_commit_req_t forced_commit[NumCommitPorts];
  bit forced_commit_valid[NumCommitPorts];
  hlv_flush_req_t forced_flush[NumThreads];
  bit forced_flush_valid[NumThreads];

  // Statistics
  longint lookups_sent[NumThreads];
  longint wbs_sent;
  longint commits_sent;
  longint flushes_sent;
  longint predicted_seen[NumThreads];
  longint wrong_value_seen[NumThreads];
  longint consumed_sent;
  longint mispredicts_seen[NumThreads];

  function new(longint unsigned seed);
    rng = new(seed);
    for (int t = 0; t < NumThreads; t++) begin
      next_rob_id[t] = rng.below(512);
      load_pos[t] = 0;
      domain[t] = t;
    end
    clear_forced();
  endfunction

  function void clear_forced();
    for (int p = 0; p < NumLookupPorts; p++) forced_lookup_valid[p] = 0;
    for (int p = 0; p < NumWbPorts; p++) forced_wb_valid[p] = 0;
    for (int p = 0; p < NumCommitPorts; p++) forced_commit_valid[p] = 0;
    for (int t = 0; t < NumThreads; t++) forced_flush_valid[t] = 0;
  endfunction

  // A loop body of load PCs with value patterns
  function void make_program(int thread, bit [63:0] base, int count, int constant_percent,
                             int strided_percent, int repeating_percent);
    tb_load_pc_t entry;
    bit [63:0] pc;
    int roll;
    loads[thread].delete();
    load_pos[thread] = 0;
    pc = base;
    for (int i = 0; i < count; i++) begin
      entry.pc = pc;
      roll = rng.below(100);
      if (roll < constant_percent) entry.kind = PatternConstant;
      else if (roll < constant_percent + strided_percent) entry.kind = PatternStrided;
      else if (roll < constant_percent + strided_percent + repeating_percent)
        entry.kind = PatternRepeating;
      else entry.kind = PatternRandom;
      entry.base = rng.next64();
      entry.stride = rng.chance(50) ? 8 : rng.range(1, 4096);
      entry.period = rng.range(2, 4);
      entry.occurrence = 0;
      loads[thread].push_back(entry);
      pc += rng.chance(25) ? 2 : 4 * rng.range(1, 3);
    end
  endfunction

  function void add_load(int thread, bit [63:0] pc, int kind, bit [63:0] base, bit [63:0] stride,
                         int period);
    tb_load_pc_t entry;
    entry.pc = pc;
    entry.kind = kind;
    entry.base = base;
    entry.stride = stride;
    entry.period = period;
    entry.occurrence = 0;
    loads[thread].push_back(entry);
  endfunction

  function bit [63:0] pattern_value(ref tb_load_pc_t entry);
    bit [63:0] value;
    case (entry.kind)
      PatternConstant: value = entry.base;
      PatternStrided: value = entry.base + entry.stride * entry.occurrence;
      PatternRepeating: value = entry.base + 64'(entry.occurrence % entry.period) * 64'h1_0000_0001;
      default: value = rng.next64();
    endcase
    entry.occurrence++;
    return value;
  endfunction

  function int inflight(int thread);
    if (rob[thread].size() == 0) return 0;
    return int'((next_rob_id[thread] - rob[thread][0].rob_id) & 9'h1FF);
  endfunction

  // Rename: allocate ROB ids in order and present the lookups of the loads
  function bit make_lookup(int thread, int port, output hlv_lookup_req_t req);
    tb_rob_entry_t entry;
    int pos;
    req = '0;
    if (loads[thread].size() == 0) return 0;
    if (inflight(thread) >= max_inflight) return 0;
    while (rng.chance(
        gap_percent
    ) && inflight(
        thread
    ) < max_inflight - 1) begin
      entry = '{default: 0};
      entry.rob_id = next_rob_id[thread];
      entry.is_load = 0;
      entry.wb_cycle = -1;
      rob[thread].push_back(entry);
      next_rob_id[thread]++;
    end
    if (rng.chance(branch_percent)) load_pos[thread] = rng.below(loads[thread].size());
    if (domain_pool[thread].size() > 0 && rng.chance(domain_change_percent))
      domain[thread] = domain_pool[thread][rng.below(domain_pool[thread].size())];
    pos = load_pos[thread];
    load_pos[thread] = (pos + 1) % loads[thread].size();
    entry = '{default: 0};
    entry.rob_id = next_rob_id[thread];
    entry.is_load = 1;
    entry.pc = loads[thread][pos].pc;
    entry.domain = domain[thread];
    entry.value = domain_value(entry.domain, pattern_value(loads[thread][pos]));
    entry.lookup_cycle = cycle;
    entry.port = port;
    entry.wb_cycle = -1;
    rob[thread].push_back(entry);
    next_rob_id[thread]++;
    req.valid = 1;
    req.thread = thread;
    req.domain = entry.domain;
    req.pc = entry.pc;
    req.rob_id = entry.rob_id;
    lookups_sent[thread]++;
    return 1;
  endfunction

  // Responses of this cycle, before the inputs are driven
  function void observe_responses(hlv_lookup_rsp_t rsp[NumLookupPorts],
                                  hlv_mispredict_t mispredict[NumThreads]);
    for (int t = 0; t < NumThreads; t++) begin
      if (mispredict[t].valid) mispredicts_seen[t]++;
      foreach (rob[t][i]) begin
        hlv_lookup_rsp_t r;
        if (!rob[t][i].is_load || rob[t][i].responded || rob[t][i].lookup_cycle > cycle - 3)
          continue;
        rob[t][i].responded = 1;
        r = rsp[rob[t][i].port];
        if (rob[t][i].lookup_cycle == cycle - 3 && r.valid && r.rob_id == rob[t][i].rob_id) begin
          rob[t][i].has_entry = r.vpq_valid;
          rob[t][i].vpq_idx = r.vpq_idx;
          rob[t][i].predicted = r.predicted;
          rob[t][i].pred_value = r.value;
          if (r.predicted) predicted_seen[t]++;
          if (r.predicted && r.value != rob[t][i].value) wrong_value_seen[t]++;
        end
      end
    end
  endfunction

  // Inputs of one cycle
  function void generate_inputs(ref tb_inputs_t in);
    hlv_lookup_req_t req[NumLookupPorts];
    int wb_count;
    int thread;
    int candidates[$];
    in.lookup = '0;
    in.wb = '0;
    in.commit = '0;
    in.flush = '0;

    // Rename
    for (int p = 0; p < NumLookupPorts; p++) begin
      req[p] = '0;
      if (forced_lookup_valid[p]) begin
        req[p] = forced_lookup[p];
        add_forced_lookup(req[p], p);
      end else if (lookups_on && port_mask[p] && rng.chance(lookup_percent)) begin
        if (alternate_threads) thread = (cycle % 2 == 0) ? 0 : 1;
        else thread = rng.below(100) < thread_percent[0] ? 0 : 1;
        if (thread_percent[thread] == 0) continue;
        void'(make_lookup(thread, p, req[p]));
      end
      in.lookup[p] = req[p];
    end

    // Load pipes, out of order
    wb_count = 0;
    for (int p = 0; p < NumWbPorts; p++) begin
      if (forced_wb_valid[p]) begin
        in.wb[p] = forced_wb[p];
        wb_count++;
      end
    end
    if (wb_on) begin
      for (int t = 0; t < NumThreads; t++)
      foreach (rob[t][i])
      if (rob[t][i].is_load && rob[t][i].has_entry && (rob[t][i].wb_count == 0 || rng.chance(
              wb_again_percent
          )))
        candidates.push_back(t * 1024 + i);
      for (int p = 0; p < NumWbPorts && candidates.size() > 0; p++) begin
        int pick;
        int t;
        int i;
        if (in.wb[p].valid || !rng.chance(wb_percent)) continue;
        pick = rng.below(candidates.size());
        t = candidates[pick] / 1024;
        i = candidates[pick] % 1024;
        candidates.delete(pick);
        in.wb[p].valid = 1;
        in.wb[p].thread = t;
        in.wb[p].vpq_idx = rob[t][i].vpq_idx;
        in.wb[p].rob_id = rob[t][i].rob_id;
        in.wb[p].value = rob[t][i].value;
        in.wb[p].consumed = rob[t][i].predicted ? rng.chance(consume_percent) :
            rng.chance(consume_unpredicted_percent);
        if (rng.chance(bad_wb_percent)) begin
          if (rng.chance(50)) in.wb[p].rob_id = rng.below(512);
          else in.wb[p].vpq_idx = rng.below(64);
        end
        if (in.wb[p].consumed) consumed_sent++;
        rob[t][i].wb_count++;
        rob[t][i].wb_cycle = cycle;
        wbs_sent++;
      end
    end

    // ROB commit, in order per thread
    generate_commits(in);

    // Flushes
    for (int t = 0; t < NumThreads; t++) begin
      if (forced_flush_valid[t]) begin
        in.flush[t] = forced_flush[t];
        squash(t, forced_flush[t].rob_id);
      end else if (rng.chance(flush_percent) && rob[t].size() > 0) begin
        int pick;
        pick = rng.below(rob[t].size() + 1);
        // Prefer a load written back in this cycle, to squash it in its writeback cycle
        if (flush_in_wb_cycle) begin
          foreach (rob[t][i]) if (rob[t][i].wb_cycle == cycle && rng.chance(50)) pick = i;
        end
        in.flush[t].valid  = 1;
        in.flush[t].rob_id = pick < rob[t].size() ? rob[t][pick].rob_id : next_rob_id[t];
        squash(t, in.flush[t].rob_id);
        flushes_sent++;
      end
    end
    clear_forced();
  endfunction

  function void add_forced_lookup(hlv_lookup_req_t req, int port);
    tb_rob_entry_t entry;
    entry = '{default: 0};
    entry.rob_id = req.rob_id;
    entry.is_load = 1;
    entry.pc = req.pc;
    entry.domain = req.domain;
    entry.lookup_cycle = cycle;
    entry.port = port;
    entry.wb_cycle = -1;
    entry.value = domain_value(req.domain, forced_value[req.thread]);
    rob[req.thread].push_back(entry);
    next_rob_id[req.thread] = req.rob_id + 1;
  endfunction

  bit [63:0] forced_value[NumThreads];

  function void generate_commits(ref tb_inputs_t in);
    int port;
    bit committed_this_cycle[NumThreads];
    port = 0;
    for (int p = 0; p < NumCommitPorts; p++) begin
      if (forced_commit_valid[p]) begin
        in.commit[p] = forced_commit[p];
        port = p + 1;
      end
    end
    for (int t = 0; t < NumThreads; t++) committed_this_cycle[t] = 0;
    if (!commit_on) return;
    while (port < commit_width) begin
      int t;
      int ready_threads[$];
      for (int u = 0; u < NumThreads; u++) begin
        retire_silent(u);
        if (rob[u].size() > 0 && rob[u][0].is_load && rob[u][0].has_entry &&
            ((rob[u][0].wb_cycle >= 0 && rob[u][0].wb_cycle < cycle) ||
             rng.chance(
                early_commit_percent
            )))
          ready_threads.push_back(u);
      end
      if (ready_threads.size() == 0 || !rng.chance(commit_percent)) break;
      t = ready_threads[rng.below(ready_threads.size())];
      in.commit[port].valid = 1;
      in.commit[port].thread = t;
      in.commit[port].vpq_idx = rob[t][0].vpq_idx;
      in.commit[port].rob_id = rob[t][0].rob_id;
      if (rng.chance(bad_commit_percent)) begin
        if (rng.chance(50)) in.commit[port].rob_id = rng.below(512);
        else in.commit[port].vpq_idx = rng.below(64);
      end
      void'(rob[t].pop_front());
      commits_sent++;
      port++;
    end
  endfunction

  // Instructions that retire without a commit transfer
  function void retire_silent(int thread);
    while (rob[thread].size() > 0) begin
      if (!rob[thread][0].is_load) void'(rob[thread].pop_front());
      else if (rob[thread][0].responded && !rob[thread][0].has_entry)
        void'(rob[thread].pop_front());
      else break;
    end
  endfunction

  function void squash(int thread, bit [RobIdBits-1:0] flush_id);
    while (rob[thread].size() > 0 && rob_squashed(
        rob[thread][$].rob_id, flush_id
    ))
    void'(rob[thread].pop_back());
    next_rob_id[thread] = flush_id;
  endfunction

  // Drop every load's entry knowledge after the block was reset
  function void forget_lookups_in_flight();
    for (int t = 0; t < NumThreads; t++)
    foreach (rob[t][i]) if (!rob[t][i].responded) rob[t][i].responded = 1;
  endfunction
endclass

// APB4 master with a queue of transfers
typedef struct {
  int id;
  bit write;
  bit [ApbAddrBits-1:0] address;
  bit [31:0] data;
  bit [3:0] strobe;
  bit [2:0] prot;
} tb_apb_op_t;

typedef struct {
  int id;
  bit [31:0] data;
  bit error;
  longint cycle;
} tb_apb_result_t;

class hlv_apb_master;
  tb_apb_op_t ops[$];
  tb_apb_result_t results[$];
  int next_id;
  int state;
  tb_apb_op_t current;

  function int push(bit write, bit [ApbAddrBits-1:0] address, bit [31:0] data,
                    bit [3:0] strobe = 4'hF, bit [2:0] prot = 3'b001);
    tb_apb_op_t op;
    op.id = next_id++;
    op.write = write;
    op.address = address;
    op.data = data;
    op.strobe = strobe;
    op.prot = prot;
    ops.push_back(op);
    return op.id;
  endfunction

  function void generate_inputs(ref tb_inputs_t in);
    in.psel = 0;
    in.penable = 0;
    in.pwrite = 0;
    in.paddr = '0;
    in.pwdata = '0;
    in.pstrb = '0;
    in.pprot = '0;
    if (state == 0 && ops.size() > 0) begin
      current = ops.pop_front();
      state   = 1;
    end else if (state == 1) begin
      state = 2;
    end
    if (state != 0) begin
      in.psel = 1;
      in.penable = state == 2;
      in.pwrite = current.write;
      in.paddr = current.address;
      in.pwdata = current.write ? current.data : '0;
      in.pstrb = current.write ? current.strobe : '0;
      in.pprot = current.prot;
    end
  endfunction

  function void observe(tb_inputs_t in, tb_outputs_t out, longint cycle);
    tb_apb_result_t result;
    if (state == 2 && out.pready) begin
      result.id = current.id;
      result.data = out.prdata;
      result.error = out.pslverr;
      result.cycle = cycle;
      results.push_back(result);
      state = 0;
    end
  endfunction

  // Transfers are abandoned by a reset of the block
  function void abort();
    state = 0;
  endfunction

  function bit take_result(int id, output tb_apb_result_t result);
    foreach (results[i]) begin
      if (results[i].id == id) begin
        result = results[i];
        results.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction
endclass
