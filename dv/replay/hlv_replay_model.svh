// Selective-replay reference model

class hlv_replay_model;

  // Sizes that set the array bounds
  localparam int unsigned MaxEntries = 1 << MaxRobIndexBits;
  localparam int unsigned MaxRegisters = 1 << PregIdBits;
  localparam int unsigned NumCounters = 11;

  // Event counter indices
  localparam int unsigned CntGranted = 0;
  localparam int unsigned CntCorrect = 1;
  localparam int unsigned CntMispredicted = 2;
  localparam int unsigned CntDroppedPending = 3;
  localparam int unsigned CntDroppedFreed = 4;
  localparam int unsigned CntRequested = 5;
  localparam int unsigned CntAccepted = 6;
  localparam int unsigned CntRefetch = 7;
  localparam int unsigned CntBarrier = 8;
  localparam int unsigned CntNoToken = 9;
  localparam int unsigned CntErrors = 10;

  // Error bit within a thread's nibble
  localparam int unsigned ErrNoCredit = 0;
  localparam int unsigned ErrVerdict = 1;
  localparam int unsigned ErrOverwrite = 2;
  localparam int unsigned ErrIssue = 3;

  localparam logic [ApbDataBits-1:0] IdValue = 32'h484C5652;

  // Verdict waiting for its match cycle, with what was found in its first cycle
  typedef struct {
    bit thread;
    rob_id_t rob_id;
    bit mispredict;
    bit found;
    int unsigned token;
    bit pending_first;
    bit had_token;
    bit protocol_error;
  } verdict_stage_t;

  typedef int unsigned index_queue_t[$];
  typedef rob_id_t rob_queue_t[$];

  int unsigned index_bits;
  int unsigned entries;
  int unsigned registers;
  int unsigned tokens;
  int unsigned group_size;
  longint unsigned cycle_now;
  bit previous_rst_n;
  int unsigned mismatches;

  // Tokens
  bit token_live[NumThreads][MaxTokens];
  rob_id_t token_rob[NumThreads][MaxTokens];

  // Window entries
  bit entry_valid[NumThreads][MaxEntries];
  bit entry_wrap[NumThreads][MaxEntries];
  token_vector_t entry_vector[NumThreads][MaxEntries];
  bit entry_dst_valid[NumThreads][MaxEntries];
  preg_id_t entry_dst[NumThreads][MaxEntries];
  bit entry_predicted[NumThreads][MaxEntries];
  bit entry_had_token[NumThreads][MaxEntries];
  bit entry_issued[NumThreads][MaxEntries];
  bit entry_pending[NumThreads][MaxEntries];

  // Register table
  bit reg_thread[MaxRegisters];
  token_vector_t reg_vector[MaxRegisters];
  bit reg_own_valid[MaxRegisters];
  int unsigned reg_own[MaxRegisters];
  bit reg_issued[MaxRegisters];
  bit reg_stale[MaxRegisters];

  // Verdict pipeline, barrier and refetch report
  verdict_stage_t match_stage[$];
  bit barrier_valid[NumThreads];
  rob_id_t barrier_rob[NumThreads];
  bit refetch_valid[NumThreads];
  rob_id_t refetch_rob[NumThreads];

  // Select stage 1, the first two ranges, and priority
  int unsigned range_count[NumThreads];
  int unsigned range_low[NumThreads][2];
  int unsigned range_high[NumThreads][2];
  bit priority_thread;

  // APB registers
  logic [1:0] ctrl;
  logic [2*4-1:0] error_bits;
  logic [15:0] holding;

  // Event counters: running totals and the totals a read sees
  longint unsigned totals[NumThreads][NumCounters];
  longint unsigned totals_one_back[NumThreads][NumCounters];
  longint unsigned totals_two_back[NumThreads][NumCounters];

  // Expected outputs of the current cycle
  index_queue_t expected_requests[NumThreads];

  function new(hlv_replay_cfg_t cfg = HlvReplayCfgDefault);
    index_bits = cfg.RobIndexBits;
    entries = hlv_replay_entries(cfg);
    registers = hlv_replay_registers(cfg);
    tokens = cfg.Tokens;
    group_size = 1 << cfg.GroupBits;
    if (group_size > entries) group_size = entries;
    if (entries > MaxEntries || registers > MaxRegisters || tokens > MaxTokens || tokens == 0)
      $fatal(1, "hlv_replay_model: configuration outside the port widths");
    cycle_now = 0;
    previous_rst_n = 0;
    do_reset();
  endfunction

  // Return every state to its reset value
  function void do_reset();
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < MaxTokens; k++) begin
        token_live[t][k] = 0;
        token_rob[t][k] = '0;
      end
      for (int i = 0; i < MaxEntries; i++) begin
        entry_valid[t][i] = 0;
        entry_wrap[t][i] = 0;
        entry_vector[t][i] = '0;
        entry_dst_valid[t][i] = 0;
        entry_dst[t][i] = '0;
        entry_predicted[t][i] = 0;
        entry_had_token[t][i] = 0;
        entry_issued[t][i] = 0;
        entry_pending[t][i] = 0;
      end
      barrier_valid[t] = 0;
      barrier_rob[t] = '0;
      refetch_valid[t] = 0;
      refetch_rob[t] = '0;
      range_count[t] = 0;
      for (int i = 0; i < NumCounters; i++) begin
        totals[t][i] = 0;
        totals_one_back[t][i] = 0;
        totals_two_back[t][i] = 0;
      end
      expected_requests[t].delete();
    end
    for (int r = 0; r < MaxRegisters; r++) begin
      reg_thread[r] = 0;
      reg_vector[r] = '0;
      reg_own_valid[r] = 0;
      reg_own[r] = 0;
      reg_issued[r] = 0;
      reg_stale[r] = 0;
    end
    match_stage.delete();
    priority_thread = 0;
    ctrl = 2'b01;
    error_bits = '0;
    holding = '0;
  endfunction

  // Field helpers
  function int unsigned rob_index(rob_id_t id);
    return int'(id) & ((1 << index_bits) - 1);
  endfunction

  // Id of the next instruction, the barrier of a mispredicted load
  function rob_id_t rob_next(rob_id_t id);
    return rob_id_t'((int'(id) + 1) & ((2 << index_bits) - 1));
  endfunction

  function bit rob_wrap(rob_id_t id);
    return id[index_bits];
  endfunction

  function rob_id_t entry_rob(int unsigned thread, int unsigned index);
    rob_id_t id;
    id = rob_id_t'(index);
    id[index_bits] = entry_wrap[thread][index];
    return id;
  endfunction

  function int unsigned preg_index(preg_id_t id);
    return int'(id) & (registers - 1);
  endfunction

  function bit older(rob_id_t a, rob_id_t b);
    return hlv_replay_older(a, b, index_bits);
  endfunction

  // Oldest of the ids of one cycle, given in verdict port order, with the kept barrier
  // ranking after the ports. A candidate qualifies when no other is older, and the kept id
  // counts as older than a raising id on its index with the other wrap bit. Ids outside one
  // span of 256 (refetch ids of loads outside the window, or ids of a core that breaks its
  // rules) can leave several qualifying, or none in a circle. The lowest qualifying port is
  // then taken, or the lowest port if none qualifies.
  function rob_id_t rank_oldest(rob_queue_t ids, bit has_kept, rob_id_t kept);
    rob_queue_t candidates;
    bit is_kept[$];
    foreach (ids[i]) begin
      candidates.push_back(ids[i]);
      is_kept.push_back(0);
    end
    if (has_kept) begin
      candidates.push_back(kept);
      is_kept.push_back(1);
    end

    // Take the first candidate that nothing precedes
    foreach (candidates[i]) begin
      bit qualifies;
      qualifies = 1;
      foreach (candidates[j]) begin
        bit kept_first;
        kept_first = is_kept[j] && !is_kept[i] && rob_index(candidates[j]) == rob_index(candidates[i]) &&
                     rob_wrap(candidates[j]) != rob_wrap(candidates[i]);
        if (j != i && (older(candidates[j], candidates[i]) || kept_first)) qualifies = 0;
      end
      if (qualifies) return candidates[i];
    end

    // Fall back to the lowest port in a circle
    return candidates[0];
  endfunction

  function bit squashed(bit flush_valid, rob_id_t flush_rob, rob_id_t id);
    return flush_valid && hlv_replay_squashed(id, flush_rob, index_bits);
  endfunction

  function token_vector_t token_bit(int unsigned token);
    token_vector_t vector;
    vector = '0;
    vector[token] = 1'b1;
    return vector;
  endfunction

  function bit entry_matches(int unsigned thread, rob_id_t id);
    int unsigned index;
    index = rob_index(id);
    return entry_valid[thread][index] && entry_wrap[thread][index] == rob_wrap(id);
  endfunction

  // Credit and token queries
  function int unsigned free_count(int unsigned thread);
    int unsigned count;
    count = 0;
    for (int k = 0; k < tokens; k++) if (!token_live[thread][k]) count++;
    return count;
  endfunction

  function int unsigned credit_value(int unsigned thread);
    return (ctrl[0] && !ctrl[1]) ? free_count(thread) : 0;
  endfunction

  function int find_token(int unsigned thread, rob_id_t id);
    for (int k = 0; k < tokens; k++) if (token_live[thread][k] && token_rob[thread][k] == id) return k;
    return -1;
  endfunction

  // Report one mismatch
  function void mismatch(string what, string expected, string observed);
    $display("ERROR cycle %0d: %s expected %s observed %s", cycle_now, what, expected, observed);
    mismatches++;
  endfunction

  // Advance the values a read sees; a clear drops every event up to this cycle
  function void shift_counters(bit clear);
    for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < NumCounters; i++) begin
        if (clear) totals[t][i] = 0;
        totals_two_back[t][i] = clear ? 0 : totals_one_back[t][i];
        totals_one_back[t][i] = totals[t][i];
      end
  endfunction

  // Ranges of a thread in age order from its barrier
  function void thread_ranges(int unsigned thread, output int unsigned low[$], output int unsigned high[$]);
    int unsigned start;
    int unsigned first_group;
    int unsigned groups;
    low.delete();
    high.delete();
    start = barrier_valid[thread] ? rob_index(barrier_rob[thread]) : 0;
    first_group = start / group_size;
    groups = entries / group_size;
    low.push_back(start);
    high.push_back(first_group * group_size + group_size - 1);
    for (int j = 1; j < groups; j++) begin
      int unsigned group;
      group = (first_group + j) % groups;
      low.push_back(group * group_size);
      high.push_back(group * group_size + group_size - 1);
    end
    if (start > first_group * group_size) begin
      low.push_back(first_group * group_size);
      high.push_back(start - 1);
    end
  endfunction

  // Requests of this cycle from the stage-1 range and the pending bits
  function void compute_requests();
    index_queue_t candidates[NumThreads];
    int unsigned take[NumThreads];
    bit other;
    for (int t = 0; t < NumThreads; t++) begin
      candidates[t].delete();
      expected_requests[t].delete();
      for (int r = 0; r < range_count[t]; r++)
        for (int i = range_low[t][r]; i <= range_high[t][r]; i++)
          if (entry_pending[t][i] && candidates[t].size() < NumSlots) candidates[t].push_back(i);
    end

    // Share the slots
    other = !priority_thread;
    if (candidates[priority_thread].size() != 0 && candidates[other].size() != 0) begin
      take[priority_thread] = candidates[priority_thread].size() < NumSlots - 1 ?
          candidates[priority_thread].size() : NumSlots - 1;
      take[other] = candidates[other].size() < NumSlots - take[priority_thread] ?
          candidates[other].size() : NumSlots - take[priority_thread];
    end else begin
      for (int t = 0; t < NumThreads; t++) take[t] = candidates[t].size();
    end
    for (int t = 0; t < NumThreads; t++)
      for (int j = 0; j < take[t]; j++) expected_requests[t].push_back(candidates[t][j]);
  endfunction

  function string index_set_text(int unsigned thread, index_queue_t set);
    string text;
    text = "";
    foreach (set[j]) begin
      if (j != 0) text = {text, " "};
      text = {text, $sformatf("0x%0h", entry_rob(thread, set[j]))};
    end
    return {"{", text, "}"};
  endfunction

  function string rob_set_text(rob_id_t set[$]);
    string text;
    text = "";
    foreach (set[j]) begin
      if (j != 0) text = {text, " "};
      text = {text, $sformatf("0x%0h", set[j])};
    end
    return {"{", text, "}"};
  endfunction

  // APB decode
  function bit apb_mapped(int unsigned address, output bit writable);
    writable = 0;
    case (address)
      'h000, 'h008: return 1;
      'h004, 'h00C, 'h010: begin
        writable = 1;
        return 1;
      end
      default: begin
        for (int t = 0; t < NumThreads; t++)
          if (address >= 'h100 + 'h100 * t && address < 'h100 + 'h100 * t + 8 * NumCounters) return 1;
        return 0;
      end
    endcase
  endfunction

  function logic [ApbDataBits-1:0] status_value();
    logic [ApbDataBits-1:0] value;
    value = '0;
    value[0] = barrier_valid[0];
    value[1] = barrier_valid[1];
    value[8:4] = CreditBits'(free_count(0));
    value[16:12] = CreditBits'(free_count(1));
    return value;
  endfunction

  // Read value of an address, updating the holding register on a _LO read
  function logic [ApbDataBits-1:0] apb_read_value(int unsigned address);
    case (address)
      'h000: return IdValue;
      'h004: return ApbDataBits'(ctrl);
      'h008: return status_value();
      'h00C: return ApbDataBits'(error_bits);
      'h010: return '0;
      default: begin
        int unsigned thread;
        int unsigned index;
        logic [EventCounterBits-1:0] value;
        thread = address >= 'h200;
        index = (address - 'h100 - 'h100 * thread) / 8;
        if (address[2]) return ApbDataBits'(holding);
        value = EventCounterBits'(totals_two_back[thread][index]);
        holding = value[47:32];
        return value[31:0];
      end
    endcase
  endfunction

  // Compare the outputs of a cycle in which the engine is not ready
  function void check_idle_outputs(hlv_replay_tb_in_t in, hlv_replay_tb_out_t out);
    if (out.ready !== 1'b0) mismatch("ready_o", "0", $sformatf("%b", out.ready));
    for (int t = 0; t < NumThreads; t++) begin
      if (out.credit[t] !== '0) mismatch($sformatf("credit_o[%0d]", t), "0", $sformatf("%0d", out.credit[t]));
      if (out.barrier[t] !== '0)
        mismatch($sformatf("barrier_o[%0d]", t), "0", $sformatf("0x%0h", out.barrier[t]));
      if (out.refetch[t] !== '0)
        mismatch($sformatf("refetch_o[%0d]", t), "0", $sformatf("0x%0h", out.refetch[t]));
    end
    for (int s = 0; s < NumSlots; s++)
      if (out.request[s] !== '0)
        mismatch($sformatf("request_o[%0d]", s), "0", $sformatf("0x%0h", out.request[s]));
    if (in.psel && in.penable && out.pready !== 1'b0) mismatch("pready_o", "0", $sformatf("%b", out.pready));
    if (out.pslverr !== 1'b0) mismatch("pslverr_o", "0", $sformatf("%b", out.pslverr));
    if (out.prdata !== '0) mismatch("prdata_o", "0x00000000", $sformatf("0x%08h", out.prdata));
  endfunction

  // Compare the request slots with the expected set of each thread
  function void check_requests(hlv_replay_tb_out_t out);
    for (int t = 0; t < NumThreads; t++) begin
      rob_id_t observed[$];
      bit differs;
      observed.delete();
      for (int s = 0; s < NumSlots; s++)
        if (out.request[s].valid === 1'b1 && out.request[s].thread == t) observed.push_back(out.request[s].rob_id);
      differs = observed.size() != expected_requests[t].size();
      foreach (observed[j]) begin
        int unsigned seen;
        bit known;
        seen = 0;
        foreach (observed[i]) if (observed[i] == observed[j]) seen++;
        known = 0;
        foreach (expected_requests[t][i]) if (entry_rob(t, expected_requests[t][i]) == observed[j]) known = 1;
        if (seen > 1 || !known) differs = 1;
      end
      if (differs)
        mismatch($sformatf("request set of thread %0d", t), index_set_text(t, expected_requests[t]),
                 rob_set_text(observed));
    end
    for (int s = 0; s < NumSlots; s++)
      if ($isunknown(out.request[s].valid)) mismatch($sformatf("request_o[%0d].valid", s), "0 or 1", "X");
  endfunction

  // Check every output of the cycle, then advance the state by one clock edge
  function int unsigned cycle(hlv_replay_tb_in_t in, hlv_replay_tb_out_t out, longint unsigned cycle_number);
    bit expect_ready;
    bit apb_access;
    bit apb_error;
    bit apb_writable;
    int unsigned apb_address;
    logic [ApbDataBits-1:0] apb_data;
    cycle_now = cycle_number;
    mismatches = 0;

    // Reset and the cycle after it
    if (!in.rst_n) begin
      check_idle_outputs(in, out);
      do_reset();
      previous_rst_n = 0;
      return mismatches;
    end
    expect_ready = previous_rst_n;
    previous_rst_n = 1;
    if (!expect_ready) begin
      check_idle_outputs(in, out);
      shift_counters(0);
      return mismatches;
    end

    // Ready, credits, barriers and refetch reports
    if (out.ready !== 1'b1) mismatch("ready_o", "1", $sformatf("%b", out.ready));
    for (int t = 0; t < NumThreads; t++) begin
      if (out.credit[t] !== CreditBits'(credit_value(t)))
        mismatch($sformatf("credit_o[%0d]", t), $sformatf("%0d", credit_value(t)), $sformatf("%0d", out.credit[t]));
      if (out.barrier[t].valid !== barrier_valid[t] ||
          (barrier_valid[t] && out.barrier[t].rob_id !== barrier_rob[t]))
        mismatch($sformatf("barrier_o[%0d]", t),
                 barrier_valid[t] ? $sformatf("0x%0h", barrier_rob[t]) : "invalid",
                 out.barrier[t].valid === 1'b1 ? $sformatf("0x%0h", out.barrier[t].rob_id) :
                                                 $sformatf("valid %b", out.barrier[t].valid));
      if (out.refetch[t].valid !== refetch_valid[t] ||
          (refetch_valid[t] && out.refetch[t].rob_id !== refetch_rob[t]))
        mismatch($sformatf("refetch_o[%0d]", t),
                 refetch_valid[t] ? $sformatf("0x%0h", refetch_rob[t]) : "invalid",
                 out.refetch[t].valid === 1'b1 ? $sformatf("0x%0h", out.refetch[t].rob_id) :
                                                 $sformatf("valid %b", out.refetch[t].valid));
    end

    // Request slots
    compute_requests();
    check_requests(out);

    // APB access phase
    apb_access = in.psel && in.penable;
    apb_error = 0;
    apb_address = int'(in.paddr) & ~3;
    if (apb_access) begin
      string access_text;
      access_text = in.pwrite ? "write" : "read";
      if (out.pready !== 1'b1) mismatch("pready_o", "1", $sformatf("%b", out.pready));
      apb_error = !apb_mapped(apb_address, apb_writable) || in.paddr[1:0] != 0 ||
                  (in.pwrite && !apb_writable) || !in.pprot[0];
      if (out.pslverr !== apb_error)
        mismatch($sformatf("pslverr_o of %s 0x%03h", access_text, in.paddr),
                 $sformatf("%b", apb_error), $sformatf("%b", out.pslverr));
      if (!apb_error && !in.pwrite) begin
        apb_data = apb_read_value(apb_address);
        if (out.prdata !== apb_data)
          mismatch($sformatf("prdata_o of read 0x%03h", in.paddr), $sformatf("0x%08h", apb_data),
                   $sformatf("0x%08h", out.prdata));
      end
    end

    // Check the read data and error outside an error-free read
    if (!apb_access && out.pslverr !== 1'b0)
      mismatch("pslverr_o outside the access phase", "0", $sformatf("%b", out.pslverr));
    if ((!apb_access || apb_error || in.pwrite) && out.prdata !== '0) begin
      string where;
      if (!apb_access) where = "prdata_o outside the access phase";
      else if (apb_error) where = $sformatf("prdata_o of failed access 0x%03h", in.paddr);
      else where = $sformatf("prdata_o of write 0x%03h", in.paddr);
      mismatch(where, "0x00000000", $sformatf("0x%08h", out.prdata));
    end

    advance(in, out, apb_access && !apb_error && in.pwrite, apb_address);
    return mismatches;
  endfunction

  // State of the next cycle
  function void advance(hlv_replay_tb_in_t in, hlv_replay_tb_out_t out, bit apb_write, int unsigned apb_address);
    bit flush_valid[NumThreads];
    rob_id_t flush_rob[NumThreads];
    bit accepted[NumThreads][MaxEntries];
    bit issue_hit[NumThreads][MaxEntries];
    bit marked_pending[NumThreads][MaxEntries];
    bit reg_selected[MaxRegisters];
    bit reg_made_stale[MaxRegisters];
    token_vector_t freed[NumThreads];
    token_vector_t granted_now[NumThreads];
    token_vector_t mispredicted[NumThreads];
    int unsigned events[NumThreads][NumCounters];
    logic [2*4-1:0] new_errors;
    verdict_stage_t next_stage[$];
    rob_queue_t raise_ids[NumThreads];
    rob_queue_t refetch_ids[NumThreads];
    rob_queue_t refetch_window_ids[NumThreads];
    int unsigned pending_before[NumThreads];
    bit shown[NumThreads][MaxEntries];
    int unsigned credit[NumThreads];
    int unsigned next_range_count[NumThreads];
    int unsigned next_range_low[NumThreads][2];
    int unsigned next_range_high[NumThreads][2];
    bit clear_counters;

    // Clear the cycle's scratch state
    for (int t = 0; t < NumThreads; t++) begin
      flush_valid[t] = in.flush[t].valid;
      flush_rob[t] = in.flush[t].rob_id;
      freed[t] = '0;
      granted_now[t] = '0;
      mispredicted[t] = '0;
      raise_ids[t].delete();
      refetch_ids[t].delete();
      refetch_window_ids[t].delete();
      credit[t] = credit_value(t);
      pending_before[t] = 0;
      for (int i = 0; i < NumCounters; i++) events[t][i] = 0;
      for (int i = 0; i < entries; i++) begin
        accepted[t][i] = 0;
        issue_hit[t][i] = 0;
        marked_pending[t][i] = 0;
        shown[t][i] = 0;
        if (entry_pending[t][i]) pending_before[t]++;
      end
    end
    for (int r = 0; r < registers; r++) begin
      reg_selected[r] = 0;
      reg_made_stale[r] = 0;
    end
    new_errors = '0;
    clear_counters = 0;

    // Count requests, barrier cycles and refetch reports shown in this cycle
    for (int t = 0; t < NumThreads; t++) begin
      events[t][CntRequested] += expected_requests[t].size();
      foreach (expected_requests[t][j]) shown[t][expected_requests[t][j]] = 1;
      if (barrier_valid[t]) events[t][CntBarrier]++;
      if (refetch_valid[t]) events[t][CntRefetch]++;
    end

    // Pick the stage-1 range of the next cycle from this cycle's barrier and pending bits
    for (int t = 0; t < NumThreads; t++) begin
      int unsigned low[$];
      int unsigned high[$];
      next_range_count[t] = 0;
      if (pending_before[t] == 0) continue;
      thread_ranges(t, low, high);
      foreach (low[j]) begin
        bit found;
        found = 0;
        for (int i = low[j]; i <= high[j]; i++) if (entry_pending[t][i] && !shown[t][i]) found = 1;
        if (found) begin
          next_range_low[t][next_range_count[t]] = low[j];
          next_range_high[t][next_range_count[t]] = high[j];
          next_range_count[t]++;
          if (next_range_count[t] == 2) break;
        end
      end
    end

    // Take acceptances of slots whose entry is in the expected set
    for (int s = 0; s < NumSlots; s++) begin
      if (out.request[s].valid === 1'b1 && in.request_ready[s]) begin
        bit thread;
        int unsigned index;
        thread = out.request[s].thread;
        index = rob_index(out.request[s].rob_id);
        if (!shown[thread][index] || entry_rob(thread, index) != out.request[s].rob_id) continue;
        events[thread][CntAccepted]++;
        if (!squashed(flush_valid[thread], flush_rob[thread], out.request[s].rob_id)) accepted[thread][index] = 1;
      end
    end

    // Take issue reports
    for (int p = 0; p < NumIssue; p++) begin
      hlv_replay_issue_t issue;
      int unsigned index;
      issue = in.issue[p];
      if (!issue.valid) continue;
      index = rob_index(issue.rob_id);
      if (squashed(flush_valid[issue.thread], flush_rob[issue.thread], issue.rob_id)) continue;
      if (!entry_matches(issue.thread, issue.rob_id)) begin
        new_errors[4*issue.thread+ErrIssue] = 1;
        events[issue.thread][CntErrors]++;
        continue;
      end
      if (accepted[issue.thread][index]) continue;
      issue_hit[issue.thread][index] = 1;
      for (int j = 0; j < NumSources; j++)
        if (issue.src_valid[j] && reg_stale[preg_index(issue.src[j])]) marked_pending[issue.thread][index] = 1;
      if (issue.dst_valid) begin
        reg_selected[preg_index(issue.dst)] = 1;
        if (marked_pending[issue.thread][index]) reg_made_stale[preg_index(issue.dst)] = 1;
      end
    end

    // Resolve verdicts in their match cycle
    foreach (match_stage[j]) begin
      verdict_stage_t stage;
      int unsigned index;
      bit pending_now;
      stage = match_stage[j];
      if (squashed(flush_valid[stage.thread], flush_rob[stage.thread], stage.rob_id)) continue;
      index = rob_index(stage.rob_id);
      pending_now = entry_matches(stage.thread, stage.rob_id) && entry_pending[stage.thread][index];
      if (stage.found) begin
        if (stage.pending_first || pending_now) begin
          events[stage.thread][CntDroppedPending]++;
        end else if (!token_live[stage.thread][stage.token] ||
                     token_rob[stage.thread][stage.token] != stage.rob_id) begin
          events[stage.thread][CntDroppedFreed]++;
        end else begin
          freed[stage.thread][stage.token] = 1;
          if (stage.mispredict) begin
            events[stage.thread][CntMispredicted]++;
            mispredicted[stage.thread][stage.token] = 1;
          end else begin
            events[stage.thread][CntCorrect]++;
          end
        end
      end else if (stage.had_token) begin
        events[stage.thread][CntDroppedFreed]++;
      end else if (stage.protocol_error) begin
        new_errors[4*stage.thread+ErrVerdict] = 1;
        events[stage.thread][CntErrors]++;
      end
    end

    // Take verdicts into the pipeline and raise barriers and refetch reports
    for (int p = 0; p < NumVerdict; p++) begin
      hlv_replay_verdict_t verdict;
      verdict_stage_t stage;
      int token;
      int unsigned index;
      bit valid_entry;
      verdict = in.verdict[p];
      if (!verdict.valid) continue;
      if (squashed(flush_valid[verdict.thread], flush_rob[verdict.thread], verdict.rob_id)) continue;
      index = rob_index(verdict.rob_id);
      valid_entry = entry_matches(verdict.thread, verdict.rob_id);
      token = find_token(verdict.thread, verdict.rob_id);
      stage.thread = verdict.thread;
      stage.rob_id = verdict.rob_id;
      stage.mispredict = verdict.mispredict;
      stage.found = token >= 0;
      stage.token = token >= 0 ? token : 0;
      stage.pending_first = valid_entry && entry_pending[verdict.thread][index];
      stage.had_token = valid_entry && entry_had_token[verdict.thread][index];
      stage.protocol_error = !valid_entry || !entry_predicted[verdict.thread][index];
      next_stage.push_back(stage);

      // Raise the barrier only for a load with a live token, since no other marks anything
      if (verdict.mispredict) begin
        if (stage.found) raise_ids[verdict.thread].push_back(rob_next(verdict.rob_id));
        if (!stage.found && !stage.had_token) begin
          if (valid_entry) refetch_window_ids[verdict.thread].push_back(verdict.rob_id);
          else refetch_ids[verdict.thread].push_back(verdict.rob_id);
        end
      end
    end

    // Free the tokens of squashed loads
    for (int t = 0; t < NumThreads; t++)
      for (int k = 0; k < tokens; k++)
        if (token_live[t][k] && squashed(flush_valid[t], flush_rob[t], token_rob[t][k])) freed[t][k] = 1;

    // Mark the dependents of this cycle's mispredicts
    for (int t = 0; t < NumThreads; t++) begin
      if (mispredicted[t] == '0) continue;
      for (int i = 0; i < entries; i++)
        if (entry_valid[t][i] && (entry_vector[t][i] & mispredicted[t]) != '0 &&
            (entry_issued[t][i] || issue_hit[t][i]) &&
            !squashed(flush_valid[t], flush_rob[t], entry_rob(t, i)) && !accepted[t][i])
          marked_pending[t][i] = 1;
      for (int r = 0; r < registers; r++)
        if (reg_thread[r] == t && (reg_vector[r] & mispredicted[t]) != '0 && (reg_issued[r] || reg_selected[r]))
          reg_made_stale[r] = 1;
    end

    // Apply issue reports and matches, then acceptances
    for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < entries; i++) begin
        if (issue_hit[t][i]) entry_issued[t][i] = 1;
        if (marked_pending[t][i]) entry_pending[t][i] = 1;
      end
    for (int r = 0; r < registers; r++) begin
      if (reg_selected[r]) reg_issued[r] = 1;
      if (reg_made_stale[r]) reg_stale[r] = 1;
    end
    for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < entries; i++)
        if (accepted[t][i]) begin
          entry_pending[t][i] = 0;
          entry_issued[t][i] = 0;
          if (entry_dst_valid[t][i]) begin
            reg_stale[preg_index(entry_dst[t][i])] = 0;
            reg_issued[preg_index(entry_dst[t][i])] = 0;
          end
        end

    // Squash flushed entries
    for (int t = 0; t < NumThreads; t++)
      if (flush_valid[t])
        for (int i = 0; i < entries; i++)
          if (entry_valid[t][i] && squashed(1, flush_rob[t], entry_rob(t, i))) begin
            entry_valid[t][i] = 0;
            entry_pending[t][i] = 0;
          end

    // Dispatch slot by slot, reading the table as it was at the start of the cycle
    begin
      token_vector_t start_vector[MaxRegisters];
      bit start_own_valid[MaxRegisters];
      int unsigned start_own[MaxRegisters];
      token_vector_t bypass_vector[NumThreads][int unsigned];
      bit bypass_own_valid[NumThreads][int unsigned];
      int unsigned bypass_own[NumThreads][int unsigned];
      bit token_live_start[NumThreads][MaxTokens];
      rob_id_t token_rob_start[NumThreads][MaxTokens];
      for (int r = 0; r < registers; r++) begin
        start_vector[r] = reg_vector[r];
        start_own_valid[r] = reg_own_valid[r];
        start_own[r] = reg_own[r];
      end
      token_live_start = token_live;
      token_rob_start = token_rob;
      for (int d = 0; d < NumDispatch; d++) begin
        hlv_replay_dispatch_t dispatch;
        bit thread;
        int unsigned index;
        token_vector_t vector;
        bit granted;
        int unsigned token;
        dispatch = in.dispatch[d];
        if (!dispatch.valid) continue;
        thread = dispatch.thread;
        index = rob_index(dispatch.rob_id);

        // Build the input vector
        vector = '0;
        for (int j = 0; j < NumSources; j++) begin
          int unsigned source;
          if (!dispatch.src_valid[j]) continue;
          source = preg_index(dispatch.src[j]);
          if (bypass_vector[thread].exists(source)) begin
            vector |= bypass_vector[thread][source];
            if (bypass_own_valid[thread][source]) vector |= token_bit(bypass_own[thread][source]);
          end else begin
            vector |= start_vector[source];
            if (start_own_valid[source]) vector |= token_bit(start_own[source]);
          end
        end

        // Grant a token within the credit
        granted = 0;
        token = 0;
        if (dispatch.predicted) begin
          if (credit[thread] > 0) begin
            for (int k = 0; k < tokens; k++)
              if (!granted && !token_live_start[thread][k] && !granted_now[thread][k]) begin
                granted = 1;
                token = k;
              end
            if (!granted) $fatal(1, "hlv_replay_model: credit without a free token");
            credit[thread]--;
            granted_now[thread][token] = 1;
            events[thread][CntGranted]++;
          end else begin
            events[thread][CntNoToken]++;
            if (!ctrl[1]) begin
              new_errors[4*thread+ErrNoCredit] = 1;
              events[thread][CntErrors]++;
            end
          end
        end

        // Free a live token left on the reused index
        for (int k = 0; k < tokens; k++)
          if (token_live_start[thread][k] && rob_index(token_rob_start[thread][k]) == index) begin
            if (!freed[thread][k]) begin
              new_errors[4*thread+ErrOverwrite] = 1;
              events[thread][CntErrors]++;
            end
            freed[thread][k] = 1;
          end

        // Write the entry
        entry_valid[thread][index] = 1;
        entry_wrap[thread][index] = rob_wrap(dispatch.rob_id);
        entry_vector[thread][index] = vector;
        entry_dst_valid[thread][index] = dispatch.dst_valid;
        entry_dst[thread][index] = dispatch.dst;
        entry_predicted[thread][index] = dispatch.predicted;
        entry_had_token[thread][index] = granted;
        entry_issued[thread][index] = 0;
        entry_pending[thread][index] = 0;

        // Write the destination register
        if (dispatch.dst_valid) begin
          int unsigned dst;
          dst = preg_index(dispatch.dst);
          reg_thread[dst] = thread;
          reg_vector[dst] = vector;
          reg_own_valid[dst] = granted;
          reg_own[dst] = token;
          reg_issued[dst] = 0;
          reg_stale[dst] = 0;
          bypass_vector[thread][dst] = vector;
          bypass_own_valid[thread][dst] = granted;
          bypass_own[thread][dst] = token;
        end

        // Write the token
        if (granted) begin
          token_live[thread][token] = 1;
          token_rob[thread][token] = dispatch.rob_id;
        end
      end
    end

    // Free tokens and clear their columns
    for (int t = 0; t < NumThreads; t++) begin
      if (freed[t] == '0) continue;
      for (int k = 0; k < tokens; k++) if (freed[t][k]) token_live[t][k] = 0;
      for (int i = 0; i < entries; i++) entry_vector[t][i] &= ~freed[t];
      for (int r = 0; r < registers; r++)
        if (reg_thread[r] == t) begin
          reg_vector[r] &= ~freed[t];
          if (reg_own_valid[r] && freed[t][reg_own[r]]) reg_own_valid[r] = 0;
        end
    end

    // Barrier of the next cycle
    for (int t = 0; t < NumThreads; t++) begin
      bit keep;
      bit in_match;
      in_match = 0;
      foreach (match_stage[j])
        if (match_stage[j].thread == t && match_stage[j].mispredict && match_stage[j].found &&
            !squashed(flush_valid[t], flush_rob[t], match_stage[j].rob_id))
          in_match = 1;
      keep = barrier_valid[t] && !squashed(flush_valid[t], flush_rob[t], barrier_rob[t]) &&
             (pending_before[t] != 0 || in_match);
      // Rank the raising ids with the kept one
      if (raise_ids[t].size() != 0) begin
        barrier_rob[t] = rank_oldest(raise_ids[t], keep, barrier_rob[t]);
        barrier_valid[t] = 1;
      end else begin
        barrier_valid[t] = keep;
      end
    end

    // Refetch reports, select range, verdict stage and priority
    for (int t = 0; t < NumThreads; t++) begin
      range_count[t] = next_range_count[t];
      range_low[t] = next_range_low[t];
      range_high[t] = next_range_high[t];
      // Report loads held in the window ahead of loads outside it
      refetch_valid[t] = refetch_window_ids[t].size() != 0 || refetch_ids[t].size() != 0;
      if (refetch_window_ids[t].size() != 0) refetch_rob[t] = rank_oldest(refetch_window_ids[t], 0, '0);
      else if (refetch_ids[t].size() != 0) refetch_rob[t] = rank_oldest(refetch_ids[t], 0, '0);
    end
    match_stage = next_stage;
    priority_thread = !priority_thread;

    // Register writes
    if (apb_write) begin
      case (apb_address)
        'h004: if (in.pstrb[0]) ctrl = in.pwdata[1:0];
        'h00C: if (in.pstrb[0]) error_bits &= ~in.pwdata[7:0];
        'h010: if (in.pstrb[0] && in.pwdata[0]) clear_counters = 1;
        default: ;
      endcase
    end
    error_bits |= new_errors;

    // Event counters
    for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < NumCounters; i++) totals[t][i] += events[t][i];
    shift_counters(clear_counters);
  endfunction

  // Queries for tests, on the state at the start of the next cycle
  function bit is_pending(bit thread, int unsigned index);
    return entry_valid[thread][index] && entry_pending[thread][index];
  endfunction

  function int unsigned pending_count(bit thread);
    int unsigned count;
    count = 0;
    for (int i = 0; i < entries; i++) if (entry_pending[thread][i]) count++;
    return count;
  endfunction

  function bit token_live_for(bit thread, logic [8:0] rob_id);
    return find_token(thread, rob_id) >= 0;
  endfunction

  function int unsigned free_tokens(bit thread);
    return free_count(thread);
  endfunction

  // Every event counted so far, without the read lag
  function logic [47:0] counter(bit thread, int unsigned index);
    return EventCounterBits'(totals[thread][index]);
  endfunction

  function logic [31:0] errors();
    return ApbDataBits'(error_bits);
  endfunction

  function bit stale(int unsigned preg);
    return reg_stale[preg_index(preg_id_t'(preg))];
  endfunction
endclass
