// Transaction-level reference model

localparam int ViewLookup = 0;
localparam int ViewTrain = 1;
localparam int TakerWalk = -1;
localparam int TakerUpdate = -2;
localparam int UrgentWait = 8;
localparam int UrgentQueue = 12;

class hlv_model;
  hlv_scoreboard sb;
  longint cycle;
  bit prev_rst_n;
  int ready_cycles;
  bit ready_now;
  longint trace_from = -1;
  longint trace_to = -1;

  // Results of one step, kept until the model set has compared its worlds
  string step_errors[$];
  longint step_checks;
  int step_isolation;
  tb_fork_t forks[$];

  // Registers and modes
  bit [ApbDataBits-1:0] ctrl_reg;
  bit [ApbDataBits-1:0] caps_reg;
  bit enable;
  bit last_value;
  bit profile;
  bit sharing;
  bit sharing_pending;
  longint partition_cycle;
  bit [2:0] cap[NumThreads];
  longint clear_lookup_at[$];
  longint clear_train_at[$];
  bit inval_now;
  bit [DomainBits-1:0] inval_domain;
  bit clear_now;

  // Invalidation walk
  bit [NumDomains-1:0] walk_mask;
  bit [NumDomains-1:0] pend_mask;
  bit [NumDomains-1:0] mask_next;
  int walk_set;
  int walk_wait;
  longint walk_last_issue;
  longint walk_start;
  tb_walk_op_t walk_ops[$];

  // Table as lookups see it (landed writes) and as operations see it (issue order)
  bit flop_valid[2][NumSets][NumWays];
  bit flop_owner[2][NumSets][NumWays];
  tb_line_t words[2][NumThreads][NumSets][NumWays];
  bit [CounterBits-1:0] counters[2][NumThreads][NumSlots][1 << HistBits];
  bit nru[NumSets][NumWays];
  bit favourite;
  tb_hold_t holds[$];
  tb_change_t changes[$];
  longint landed_through;
  longint word_landed[NumThreads][NumSets][NumWays];
  longint flops_landed[NumSets][NumWays];
  int occupancy[NumThreads];
  int occ_ring[4][NumThreads];
  longint occ_ring_cycle[4];

  // Training queues
  tb_update_t stage[NumThreads][$];
  tb_update_t stage_next[NumThreads][$];
  tb_update_t fifo[NumThreads][$];
  int head_seq[NumThreads];
  int head_wait[NumThreads];
  tb_update_t previous[NumThreads];
  bit previous_valid[NumThreads];
  tb_update_t issued_ops[$];
  int next_seq[NumThreads];

  // Read-port arbitration of the current cycle
  bit arb_valid[NumLookupPorts];
  bit [15:0] arb_needs[NumLookupPorts];
  int arb_leader[NumLookupPorts];
  bit arb_won[NumLookupPorts];
  int arb_taker[NumLookupPorts];
  int arb_record[NumLookupPorts];
  bit [15:0] lookup_needs[NumThreads];

  // VPQ and lookups in flight
  tb_vpq_entry_t vpq[VpqEntries];
  int used[NumThreads];
  tb_lookup_t inflight[$];
  bit mp_valid[NumThreads];
  hlv_mispredict_t mp_expected[NumThreads];

  // Event counters
  longint totals[NumThreads][NumCounters];
  longint totals_ring[4][NumThreads][NumCounters];
  longint totals_ring_cycle[4];
  tb_event_t events[$];
  bit [15:0] holding;
  longint updates_pushed[NumThreads];
  bit counters_cleared;

  // Values each context has trained, to name an isolation fault
  bit iso_values[longint];

  // Statistics
  longint stat_responses;
  longint stat_table_checks[NumThreads];
  longint stat_fresh_words[2];
  longint stat_fresh_flops[2];
  longint stat_predictions[NumThreads];
  longint stat_conflicts[NumThreads];
  longint stat_urgent_conflicts[NumThreads];
  longint stat_issued[NumThreads];
  longint stat_shared_reads[NumThreads];
  longint stat_follows[NumThreads];
  longint stat_urgent_issues[NumThreads];
  longint stat_queue_full[NumThreads];
  longint stat_suppressed_late[NumThreads];
  longint stat_stale[NumThreads];
  longint stat_refusals[NumThreads];
  longint stat_allocations[NumThreads];
  longint stat_evictions[NumThreads];
  longint stat_same_cycle_sets;
  longint stat_same_cycle_line;
  longint stat_held_victims;
  longint stat_held_refusals;
  longint stat_walk_ops;
  longint stat_walk_urgent;
  longint stat_walk_over_update;
  longint stat_walk_clears;
  longint stat_walks;
  longint stat_partition_clears;
  longint stat_partition_lines;
  longint stat_register_reads;
  longint stat_counter_reads;
  longint stat_occupancy_reads;
  longint stat_mispredicts;

  function new(hlv_scoreboard scoreboard);
    sb = scoreboard;
    void'($value$plusargs("model_trace_from=%d", trace_from));
    if (!$value$plusargs("model_trace_to=%d", trace_to)) trace_to = trace_from + 50;
    do_reset();
    prev_rst_n = 0;
  endfunction

  // Checks of one step
  function void fail(string text);
    step_errors.push_back(text);
  endfunction

  function void check(bit condition, string text);
    step_checks++;
    if (!condition) fail(text);
  endfunction

  function bit tracing();
    return trace_from >= 0 && cycle >= trace_from && cycle <= trace_to;
  endfunction

  // Reset of everything; the arrays read as zero because the sweep clears them before any use
  function void do_reset();
    ready_cycles = 0;
    ctrl_reg = 32'h4;
    caps_reg = 32'h202;
    enable = 0;
    last_value = 0;
    profile = 1;
    sharing = 0;
    sharing_pending = 0;
    partition_cycle = -100;
    cap[0] = 2;
    cap[1] = 2;
    clear_lookup_at.delete();
    clear_train_at.delete();
    inval_now = 0;
    clear_now = 0;
    walk_mask = '0;
    pend_mask = '0;
    mask_next = '0;
    walk_set = NumSets;
    walk_wait = 0;
    walk_last_issue = -100;
    walk_ops.delete();
    for (int v = 0; v < 2; v++)
    for (int s = 0; s < NumSets; s++)
    for (int w = 0; w < NumWays; w++) begin
      flop_valid[v][s][w] = 0;
      flop_owner[v][s][w] = 0;
      for (int t = 0; t < NumThreads; t++) words[v][t][s][w] = '0;
    end
    for (int v = 0; v < 2; v++)
    for (int t = 0; t < NumThreads; t++)
    for (int i = 0; i < NumSlots; i++)
    for (int h = 0; h < (1 << HistBits); h++) counters[v][t][i][h] = '0;
    for (int s = 0; s < NumSets; s++) for (int w = 0; w < NumWays; w++) nru[s][w] = 0;
    favourite = 0;
    holds.delete();
    changes.delete();
    landed_through = cycle;
    for (int s = 0; s < NumSets; s++)
    for (int w = 0; w < NumWays; w++) begin
      flops_landed[s][w] = -1;
      for (int t = 0; t < NumThreads; t++) word_landed[t][s][w] = -1;
    end
    for (int k = 0; k < 4; k++) begin
      occ_ring_cycle[k] = -1;
      totals_ring_cycle[k] = -1;
      for (int t = 0; t < NumThreads; t++) begin
        occ_ring[k][t] = 0;
        for (int i = 0; i < NumCounters; i++) totals_ring[k][t][i] = 0;
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      occupancy[t] = 0;
      stage[t].delete();
      stage_next[t].delete();
      fifo[t].delete();
      head_seq[t] = -1;
      head_wait[t] = 0;
      previous_valid[t] = 0;
      next_seq[t] = 1;
      used[t] = 0;
      mp_valid[t] = 0;
      updates_pushed[t] = 0;
      for (int i = 0; i < NumCounters; i++) totals[t][i] = 0;
    end
    issued_ops.delete();
    events.delete();
    holding = 0;
    counters_cleared = 0;
    for (int i = 0; i < VpqEntries; i++) begin
      vpq[i] = '{default: 0};
      vpq[i].free_from = 0;
    end
    inflight.delete();
    iso_values.delete();
  endfunction

  // Events, counted in the cycle given
  function void count_at(int thread, int index, longint when);
    tb_event_t e;
    e.cycle = when;
    e.thread = thread[0];
    e.index = index;
    events.push_back(e);
  endfunction

  function void count(int thread, int index);
    count_at(thread, index, cycle);
  endfunction

  // Total of an event counter, counting the events of this cycle so far
  function longint events_now(int thread, int index);
    longint result;
    result = totals[thread][index];
    foreach (events[k]) if (events[k].cycle == cycle && events[k].thread == thread && events[k].index == index) result++;
    return result;
  endfunction

  // Load a counter as a forced register would, from the next read on
  function void load_counter(int thread, int index, longint value);
    totals[thread][index] = value;
    for (int k = 0; k < 4; k++) totals_ring[k][thread][index] = value;
  endfunction

  function longint isolation_key(bit thread, bit [5:0] domain, bit [7:0] set, bit [9:0] tag,
                                 bit [63:0] value);
    longint unsigned key;
    key = {39'b0, thread, domain, set, tag};
    return longint'(value ^ (key * 64'h9E3779B97F4A7C15) ^ (key << 40));
  endfunction

  // Ways and read ports
  function bit [3:0] allowed_ways(bit thread, bit shared_mode);
    if (shared_mode) return 4'b1111;
    return thread ? 4'b1100 : 4'b0011;
  endfunction

  function bit [15:0] ports_of(bit [2:0] bank, bit [1:0] halves);
    bit [15:0] ports;
    ports = '0;
    for (int h = 0; h < 2; h++) if (halves[h]) ports[2*bank+h] = 1;
    return ports;
  endfunction

  function bit [1:0] lookup_halves(bit thread, bit shared_mode);
    if (shared_mode) return 2'b11;
    return thread ? 2'b10 : 2'b01;
  endfunction

  function bit [1:0] update_halves(tb_update_t u, bit shared_mode);
    if (!shared_mode) return u.thread ? 2'b10 : 2'b01;
    if (u.hit) return u.way[1] ? 2'b10 : 2'b01;
    return 2'b11;
  endfunction

  function int counter_max(bit profile_five);
    return profile_five ? 31 : 15;
  endfunction

  function int threshold(bit profile_five);
    return profile_five ? 16 : 9;
  endfunction

  function int penalty(bit profile_five);
    return profile_five ? 16 : 3;
  endfunction

  function bit [NumDomains-1:0] suppress_mask();
    return walk_mask | pend_mask;
  endfunction

  // Flop change in one view, keeping the occupancy of the lookup view
  function void set_flops(int view, int s, int w, bit valid, bit owner);
    if (view == ViewLookup) begin
      if (flop_valid[view][s][w]) occupancy[flop_owner[view][s][w]]--;
      if (valid) occupancy[owner]++;
    end
    flop_valid[view][s][w] = valid;
    flop_owner[view][s][w] = owner;
  endfunction

  // Partition clear: every line outside its owner's half
  function int partition_clear(int view);
    int cleared;
    cleared = 0;
    for (int s = 0; s < NumSets; s++)
    for (int w = 0; w < NumWays; w++)
    if (flop_valid[view][s][w] && flop_owner[view][s][w] != (w >= 2)) begin
      set_flops(view, s, w, 0, flop_owner[view][s][w]);
      cleared++;
    end
    return cleared;
  endfunction

  // Writes that land by a cycle, in the view of lookups
  function void apply_landings(longint through);
    for (longint k = landed_through + 1; k <= through; k++) begin
      while (changes.size() > 0 && changes[0].cycle <= k) begin
        tb_change_t c;
        c = changes.pop_front();
        if (c.cycle < k) fail($sformatf("model: change of cycle %0d applied late", c.cycle));
        case (c.kind)
          ChangeWord: begin
            words[ViewLookup][c.thread][c.set][c.way] = c.word;
            word_landed[c.thread][c.set][c.way] = k;
          end
          ChangeFlops: begin
            set_flops(ViewLookup, c.set, c.way, c.valid, c.owner);
            flops_landed[c.set][c.way] = k;
          end
          default: counters[ViewLookup][c.thread][c.slot][c.index] = c.value;
        endcase
      end
      while (clear_lookup_at.size() > 0 && clear_lookup_at[0] <= k) begin
        int cleared;
        void'(clear_lookup_at.pop_front());
        cleared = partition_clear(ViewLookup);
        stat_partition_lines += cleared;
        if (tracing()) $display("MODEL %0d: partition clear lands in cycle %0d, %0d lines", cycle, k, cleared);
      end
      occ_ring[k%4] = occupancy;
      occ_ring_cycle[k%4] = k;
    end
    landed_through = through;
  endfunction

  function void schedule(tb_change_t c);
    if (changes.size() > 0 && changes[$].cycle > c.cycle)
      fail($sformatf("model: change of cycle %0d scheduled after one of cycle %0d", c.cycle,
                     changes[$].cycle));
    changes.push_back(c);
  endfunction

  // Prediction from one line of the lookup view
  function void predict_line(tb_line_t line, bit thread, bit lv, bit prof, output bit predicted,
                             output bit [63:0] value);
    int best;
    int best_slot;
    int slots;
    int counter;
    best = -1;
    best_slot = 0;
    slots = lv ? 1 : int'(line.count);
    for (int i = 0; i < slots; i++) begin
      counter = counters[ViewLookup][thread][i][line.hist[i]];
      if (counter > counter_max(prof)) counter = counter_max(prof);
      if (counter > best) begin
        best = counter;
        best_slot = i;
      end
    end
    predicted = best >= threshold(prof);
    value = predicted ? line.value[best_slot] : '0;
  endfunction

  // Outcome of a lookup that kept its read ports, from every write landing by cycle + 1
  function void lookup_outcome(ref tb_lookup_t rec);
    int t;
    int match;
    bit [3:0] ways;
    bit predicted;
    bit [63:0] value;
    t = rec.req.thread;
    ways = allowed_ways(rec.req.thread, rec.sharing);
    match = -1;
    for (int w = 0; w < NumWays; w++) begin
      tb_line_t line;
      if (!ways[w] || !flop_valid[ViewLookup][rec.set][w] || flop_owner[ViewLookup][rec.set][w] != rec.req.thread)
        continue;
      line = words[ViewLookup][t][rec.set][w];
      if (line.domain != rec.req.domain || line.tag != rec.tag) continue;
      if (match >= 0) fail($sformatf("model: thread %0d has two lines of domain %0d tag 0x%0h in set %0d",
                                     t, rec.req.domain, rec.tag, rec.set));
      else match = w;
    end
    rec.hit = 0;
    rec.value = 0;
    if (match < 0) begin
      rec.reason = ReasonTagMiss;
      return;
    end
    predict_line(words[ViewLookup][t][rec.set][match], rec.req.thread, rec.last_value, rec.profile,
                 predicted, value);
    rec.reason = predicted ? ReasonPredicted : ReasonLowConf;
    rec.value = value;
    for (int k = 0; k < 2; k++) begin
      if (word_landed[t][rec.set][match] == rec.cycle + k) stat_fresh_words[k]++;
      if (flops_landed[rec.set][match] == rec.cycle + k) stat_fresh_flops[k]++;
    end
    rec.hit = 1;
    rec.way = match[1:0];
    rec.gen = words[ViewLookup][t][rec.set][match].gen;
  endfunction

  function bit value_isolated(tb_lookup_t rec, bit [63:0] value);
    return
        iso_values.exists(isolation_key(rec.req.thread, rec.req.domain, rec.set, rec.tag, value));
  endfunction

  function string taker_text(int taker);
    if (taker == TakerWalk) return "an urgent walk operation";
    if (taker == TakerUpdate) return "an urgent update of its thread";
    return $sformatf("port %0d", taker);
  endfunction

  function string outcome_text(hlv_reason_e reason, bit [63:0] value);
    if (reason == ReasonPredicted) return $sformatf("predicted 0x%016x", value);
    return reason_name(reason);
  endfunction

  // Response check of one port
  function void check_response(int port, hlv_lookup_rsp_t rsp);
    int found;
    tb_lookup_t rec;
    int t;
    int idx;
    found = -1;
    foreach (inflight[i]) begin
      if (inflight[i].cycle == cycle - 3 && inflight[i].port == port) begin
        found = i;
        break;
      end
    end
    if (found < 0 || inflight[found].killed) begin
      check(!rsp.valid, $sformatf(
            "port %0d: response valid with no live request three cycles earlier (rob_id 0x%0h)",
            port, rsp.rob_id));
      if (found >= 0) inflight.delete(found);
      return;
    end
    rec = inflight[found];
    inflight.delete(found);
    t = rec.req.thread;
    stat_responses++;
    if (!rsp.valid) begin
      check(0, $sformatf("port %0d: no response to lookup of cycle %0d (thread %0d pc 0x%0h rob_id 0x%0h)",
                         port, rec.cycle, t, rec.req.pc, rec.req.rob_id));
      if (rec.admitted) used[t]--;
      return;
    end
    check(rsp.rob_id == rec.req.rob_id, $sformatf("port %0d: rob_id 0x%0h, expected 0x%0h", port,
                                                  rsp.rob_id, rec.req.rob_id));
    check(rsp.predicted == (rsp.reason == ReasonPredicted), $sformatf(
          "port %0d: predicted flag %0d with reason %s", port, rsp.predicted, reason_name(rsp.reason)));
    check(rsp.predicted || rsp.value == 0, $sformatf("port %0d: value 0x%0h without prediction", port,
                                                     rsp.value));
    check(rsp.vpq_valid || rsp.vpq_idx == 0, $sformatf("port %0d: vpq_idx %0d without entry", port,
                                                       rsp.vpq_idx));

    // Count as the block will, from the response
    count(t, CntLookups);
    if (rsp.predicted) begin
      count(t, CntPredictions);
      stat_predictions[t]++;
    end
    if (rsp.reason != ReasonPredicted) count(t, CntRsnBase + int'(rsp.reason));

    // Reason, value and entry
    if (tracing())
      $display("MODEL %0d: port %0d lookup of cycle %0d thread %0d domain %0d set %0d tag 0x%0h got %s, expected %s",
               cycle, port, rec.cycle, t, rec.req.domain, rec.set, rec.tag,
               outcome_text(rsp.reason, rsp.value), outcome_text(rec.reason, rec.value));
    if (rec.reason inside {ReasonTagMiss, ReasonLowConf, ReasonPredicted}) stat_table_checks[t]++;
    if (rec.reason == ReasonBankConflict) begin
      stat_conflicts[t]++;
      if (rec.taker < 0) stat_urgent_conflicts[t]++;
    end
    if (rsp.reason != rec.reason || (rec.reason == ReasonPredicted && rsp.value != rec.value)) begin
      string text;
      bit isolation;
      isolation = rsp.predicted && !value_isolated(rec, rsp.value);
      if (isolation) step_isolation++;
      text = $sformatf(
          "port %0d: lookup of cycle %0d (thread %0d domain %0d pc 0x%0h set %0d tag 0x%0h): got %s, expected %s%s%s",
          port, rec.cycle, t, rec.req.domain, rec.req.pc, rec.set, rec.tag,
          outcome_text(rsp.reason, rsp.value), outcome_text(rec.reason, rec.value),
          rec.reason == ReasonBankConflict ? {" (lost its port to ", taker_text(rec.taker), ")"} : "",
          isolation ? " (ISOLATION: value never trained by this context)" : "");
      check(0, text);
    end else step_checks++;
    if (!rec.admitted) begin
      check(!rsp.vpq_valid, $sformatf("port %0d: VPQ entry given with reason %s", port,
                                      reason_name(rec.reason)));
      return;
    end
    if (!rsp.vpq_valid) begin
      check(0, $sformatf("port %0d: lookup of cycle %0d (thread %0d pc 0x%0h) admitted but got no entry",
                         port, rec.cycle, t, rec.req.pc));
      used[t]--;
      return;
    end
    idx = rsp.vpq_idx;
    check(idx / VpqPerThreadTb == t, $sformatf("port %0d: vpq_idx %0d outside thread %0d's range",
                                               port, idx, t));
    check(!vpq[idx].held && vpq[idx].free_from <= rec.cycle, $sformatf(
          "port %0d: vpq_idx %0d given in cycle %0d is not free (held %0d, free from %0d)", port, idx,
          rec.cycle, vpq[idx].held, vpq[idx].free_from));

    // The entry keeps the expected outcome, which names the line for training
    vpq[idx] = '{default: 0};
    vpq[idx].held = 1;
    vpq[idx].thread = rec.req.thread;
    vpq[idx].rob_id = rec.req.rob_id;
    vpq[idx].lookup_cycle = rec.cycle;
    vpq[idx].rsp_cycle = cycle;
    vpq[idx].predicted = rsp.predicted;
    vpq[idx].pred_value = rsp.value;
    vpq[idx].hit = rec.hit;
    vpq[idx].way = rec.way;
    vpq[idx].gen = rec.gen;
    vpq[idx].domain = rec.req.domain;
    vpq[idx].set = rec.set;
    vpq[idx].tag = rec.tag;
  endfunction

  // Lookup reasons that do not depend on the table, and VPQ admission in port order
  function void admit_lookups(tb_inputs_t in, bit flush_valid[NumThreads],
                              bit [RobIdBits-1:0] flush_id[NumThreads], bit init_busy);
    bit [NumDomains-1:0] mask;
    mask = suppress_mask();
    for (int p = 0; p < NumLookupPorts; p++) begin
      hlv_lookup_req_t rq;
      tb_lookup_t rec;
      int t;
      rq = in.lookup[p];
      arb_record[p] = -1;
      arb_valid[p] = rq.valid && enable && !init_busy;
      if (!rq.valid) continue;
      t = rq.thread;
      if (flush_valid[t] && rob_squashed(rq.rob_id, flush_id[t])) continue;
      rec = '{reason: ReasonPredicted, default: 0};
      rec.cycle = cycle;
      rec.port = p;
      rec.req = rq;
      rec.set = pc_set(rq.pc);
      rec.tag = pc_tag(rq.pc);
      rec.last_value = last_value;
      rec.profile = profile;
      rec.sharing = sharing;
      if (!enable) rec.reason = ReasonOff;
      else if (init_busy) rec.reason = ReasonInit;
      else if (mask[rq.domain]) rec.reason = ReasonSuppressed;
      else if (used[t] >= VpqPerThreadTb) rec.reason = ReasonNoVpq;
      else begin
        rec.admitted = 1;
        used[t]++;
      end
      inflight.push_back(rec);
      arb_record[p] = inflight.size() - 1;
    end
  endfunction

  // Read ports, issue of both threads' oldest updates and of the walk operation
  function void issue_step(tb_inputs_t in, bit init_busy);
    bit [15:0] taken[NumThreads];
    bit [15:0] walk_ports;
    bit [15:0] update_ports[NumThreads];
    int owner[NumThreads][16];
    bit leads[NumLookupPorts];
    bit walk_request;
    bit walk_urgent;
    bit walk_issue;
    bit [NumDomains-1:0] mask;
    mask = suppress_mask();

    // Walk operation of this cycle
    walk_request = walk_mask != 0 && walk_set < NumSets && !init_busy;
    walk_urgent = walk_request && walk_wait >= UrgentWait;
    walk_ports = walk_request ? ports_of(walk_set[2:0], 2'b11) : '0;
    for (int t = 0; t < NumThreads; t++) begin
      taken[t] = walk_urgent ? walk_ports : '0;
      lookup_needs[t] = '0;
      update_ports[t] = '0;
      for (int h = 0; h < 16; h++) owner[t][h] = TakerWalk;
    end

    // Lookup groups in port order, against the urgent walk only
    for (int a = 0; a < NumLookupPorts; a++) begin
      hlv_lookup_req_t ra;
      int leader;
      leads[a] = 0;
      arb_won[a] = 0;
      arb_taker[a] = 0;
      arb_leader[a] = a;
      if (!arb_valid[a]) continue;
      ra = in.lookup[a];
      arb_needs[a] = ports_of(pc_bank(ra.pc), lookup_halves(ra.thread, sharing));
      lookup_needs[ra.thread] |= arb_needs[a];
      leader = -1;
      for (int b = 0; b < a && leader < 0; b++)
      if (arb_valid[b] && leads[b] && in.lookup[b].thread == ra.thread &&
            in.lookup[b].domain == ra.domain && pc_set(in.lookup[b].pc) == pc_set(ra.pc) &&
            pc_tag(in.lookup[b].pc) == pc_tag(ra.pc))
        leader = b;
      if (leader >= 0) begin
        arb_leader[a] = leader;
        continue;
      end
      leads[a] = 1;
      if ((taken[ra.thread] & arb_needs[a]) != 0) begin
        for (int h = 15; h >= 0; h--)
        if (arb_needs[a][h] && taken[ra.thread][h]) arb_taker[a] = owner[ra.thread][h];
      end else begin
        arb_won[a] = 1;
        taken[ra.thread] |= arb_needs[a];
        for (int h = 0; h < 16; h++) if (arb_needs[a][h]) owner[ra.thread][h] = a;
      end
    end

    // Oldest update of each thread
    for (int t = 0; t < NumThreads; t++) begin
      tb_update_t head;
      bit from_fifo;
      bit issue;
      bit removed;
      int sharer;
      bit follow;
      bit [15:0] needs;
      if (fifo[t].size() > 0) begin
        head = fifo[t][0];
        from_fifo = 1;
      end else if (stage[t].size() > 0) begin
        head = stage[t][0];
        from_fifo = 0;
      end else continue;
      if (head.seq != head_seq[t]) begin
        head_seq[t] = head.seq;
        head_wait[t] = 0;
      end
      issue = 0;
      removed = 0;
      if (init_busy) begin
        head_wait[t]++;
      end else if (mask[head.domain]) begin
        count(t, CntDropSuppressed);
        removed = 1;
        if (tracing()) $display("MODEL %0d: thread %0d update %0d suppressed before issue", cycle, t, head.seq);
      end else begin
        head.urgent = head_wait[t] >= UrgentWait || fifo[t].size() >= UrgentQueue;
        head.sharing = sharing;
        head.last_value = last_value;
        head.profile = profile;
        head.cap = cap[t];
        needs = ports_of(head.set[2:0], update_halves(head, sharing));
        head.needs = needs;

        // Reads of a winning lookup group of the thread, or the line of the previous update
        sharer = -1;
        for (int a = 0; a < NumLookupPorts && sharer < 0; a++)
        if (arb_won[a] && in.lookup[a].thread == t && in.lookup[a].domain == head.domain &&
              pc_set(in.lookup[a].pc) == head.set && pc_tag(in.lookup[a].pc) == head.tag &&
              (needs & ~arb_needs[a]) == 0)
          sharer = a;
        follow = previous_valid[t] && previous[t].issue_cycle == cycle - 1 &&
                 previous[t].set == head.set && previous[t].tag == head.tag &&
                 previous[t].domain == head.domain && previous[t].sharing == sharing &&
                 previous[t].hit == head.hit && (!head.hit || previous[t].way == head.way) &&
                 (needs & ~previous[t].read_ports) == 0;
        if (sharer >= 0) begin
          issue = 1;
          head.shared_read = 1;
          head.read_ports = arb_needs[sharer];
        end else if (follow) begin
          issue = 1;
          head.followed = 1;
          head.read_ports = previous[t].read_ports;
        end else begin
          issue = !(walk_urgent && (walk_ports & needs) != 0);
          if (head.urgent && !issue) stat_walk_over_update++;
          if (!head.urgent && (lookup_needs[t] & needs) != 0) issue = 0;
          head.read_ports = needs;
          if (issue) update_ports[t] = needs;
        end
        if (issue) begin
          head.issue_cycle = cycle;
          issued_ops.push_back(head);
          previous[t] = head;
          previous_valid[t] = 1;
          removed = 1;
          stat_issued[t]++;
          if (head.shared_read) stat_shared_reads[t]++;
          if (head.followed) stat_follows[t]++;
          if (head.urgent && !head.shared_read && !head.followed) stat_urgent_issues[t]++;
          if (tracing())
            $display("MODEL %0d: thread %0d issues update %0d set %0d tag 0x%0h domain %0d value 0x%0h hit %0d way %0d%s%s%s",
                     cycle, t, head.seq, head.set, head.tag, head.domain, head.value, head.hit,
                     head.way, head.urgent ? " urgent" : "", head.shared_read ? " sharing a lookup's reads" : "",
                     head.followed ? " following" : "");
        end else head_wait[t]++;
      end
      if (removed) begin
        if (from_fifo) void'(fifo[t].pop_front());
        else void'(stage[t].pop_front());
      end

      // Rest of the input stage into the queue, or dropped
      foreach (stage[t][k]) begin
        if (fifo[t].size() < QueueDepth) fifo[t].push_back(stage[t][k]);
        else begin
          count(t, CntDropQueueFull);
          stat_queue_full[t]++;
          if (tracing()) $display("MODEL %0d: thread %0d update %0d dropped, queue full", cycle, t, stage[t][k].seq);
        end
      end
      stage[t].delete();
    end

    // Lookup groups that lose to an urgent update of their thread
    for (int a = 0; a < NumLookupPorts; a++) begin
      int t;
      if (!arb_valid[a] || !arb_won[a]) continue;
      t = in.lookup[a].thread;
      if ((update_ports[t] & arb_needs[a]) != 0) begin
        arb_won[a] = 0;
        arb_taker[a] = TakerUpdate;
      end
    end

    // Walk operation, lowest priority until urgent
    walk_issue = 0;
    if (walk_urgent) walk_issue = 1;
    else if (walk_request)
      walk_issue = ((lookup_needs[0] | lookup_needs[1] | update_ports[0] | update_ports[1]) & walk_ports) == 0;
    if (walk_issue) begin
      tb_walk_op_t op;
      op.issue_cycle = cycle;
      op.set = walk_set;
      op.mask = walk_mask;
      op.urgent = walk_urgent;
      walk_ops.push_back(op);
      stat_walk_ops++;
      if (walk_urgent) stat_walk_urgent++;
      if (walk_set == NumSets - 1) walk_last_issue = cycle;
      if (tracing()) $display("MODEL %0d: walk issues set %0d%s", cycle, walk_set, walk_urgent ? " urgent" : "");
      walk_set++;
      walk_wait = 0;
    end else if (walk_request) walk_wait++;

    // Outcome of every lookup of the cycle
    for (int a = 0; a < NumLookupPorts; a++) begin
      int r;
      int leader;
      r = arb_record[a];
      if (r < 0) continue;
      if (!inflight[r].admitted) continue;
      leader = arb_leader[a];
      if (!arb_won[leader]) begin
        inflight[r].lost = 1;
        inflight[r].taker = arb_taker[leader];
        inflight[r].reason = ReasonBankConflict;
      end else lookup_outcome(inflight[r]);
      if (tracing())
        $display("MODEL %0d: port %0d thread %0d pc 0x%0h expects %s", cycle, a, inflight[r].req.thread,
                 inflight[r].req.pc, outcome_text(inflight[r].reason, inflight[r].value));
    end
  endfunction

  // Target line of a thread update, in the view of operations
  function int find_target(tb_update_t u, output bit stale);
    bit [3:0] allowed;
    int s;
    int t;
    allowed = allowed_ways(u.thread, u.sharing);
    s = u.set;
    t = u.thread;
    stale = 0;
    if (u.hit) begin
      tb_line_t line;
      line = words[ViewTrain][t][s][u.way];
      if (allowed[u.way] && flop_valid[ViewTrain][s][u.way] && flop_owner[ViewTrain][s][u.way] == u.thread &&
          line.gen == u.gen && line.domain == u.domain && line.tag == u.tag)
        return u.way;
      stale = 1;
      return -1;
    end
    for (int w = 0; w < NumWays; w++) begin
      tb_line_t line;
      line = words[ViewTrain][t][s][w];
      if (allowed[w] && flop_valid[ViewTrain][s][w] && flop_owner[ViewTrain][s][w] == u.thread &&
          line.domain == u.domain && line.tag == u.tag)
        return w;
    end
    return -1;
  endfunction

  function bit [3:0] alloc_candidates(tb_update_t u);
    bit [3:0] candidates;
    int own;
    int s;
    s = u.set;
    if (!u.sharing) return allowed_ways(u.thread, 0);
    own = 0;
    for (int w = 0; w < NumWays; w++)
    if (flop_valid[ViewTrain][s][w] && flop_owner[ViewTrain][s][w] == u.thread) own++;
    if (own < u.cap) return 4'b1111;
    for (int w = 0; w < NumWays; w++)
    candidates[w] = flop_valid[ViewTrain][s][w] && flop_owner[ViewTrain][s][w] == u.thread;
    return candidates;
  endfunction

  function int pick_victim(int s, bit [3:0] candidates);
    for (int w = 0; w < NumWays; w++) if (candidates[w] && !flop_valid[ViewTrain][s][w]) return w;
    for (int w = 0; w < NumWays; w++) if (candidates[w] && !nru[s][w]) return w;
    for (int w = 0; w < NumWays; w++) if (candidates[w]) return w;
    return -1;
  endfunction

  function void touch_nru(int s, int way, bit [3:0] allowed);
    bit all_set;
    nru[s][way] = 1;
    all_set = 1;
    for (int w = 0; w < NumWays; w++) if (allowed[w] && !nru[s][w]) all_set = 0;
    if (all_set) for (int w = 0; w < NumWays; w++) if (allowed[w] && w != way) nru[s][w] = 0;
  endfunction

  // New words of an existing line and its counter writes, by the update rule
  function tb_line_t train_line(tb_update_t u, tb_line_t line, output tb_counter_writes_t writes);
    int slots;
    bit any_match;
    slots = u.last_value ? 1 : int'(line.count);
    any_match = 0;
    writes = '0;
    for (int i = 0; i < slots; i++) begin
      bit match;
      int old_counter;
      bit [HistBits-1:0] old_hist;
      match = line.value[i] == u.value;
      old_hist = line.hist[i];
      old_counter = counters[ViewTrain][u.thread][i][old_hist];
      if (old_counter > counter_max(u.profile)) old_counter = counter_max(u.profile);
      if (match) old_counter = old_counter + 1 > counter_max(u.profile) ? counter_max(u.profile) : old_counter + 1;
      else old_counter = old_counter > penalty(u.profile) ? old_counter - penalty(u.profile) : 0;
      writes.touched[i] = 1;
      writes.index[i] = old_hist;
      writes.value[i] = old_counter[CounterBits-1:0];
      line.hist[i] = {old_hist[HistBits-2:0], match};
      if (match) any_match = 1;
    end
    if (!any_match) begin
      if (!u.last_value) begin
        for (int i = NumSlots - 1; i > 0; i--) begin
          line.value[i] = line.value[i-1];
          line.hist[i]  = line.hist[i-1];
        end
        if (line.count < 4) line.count = line.count + 1;
      end
      line.value[0] = u.value;
      line.hist[0]  = '0;
    end
    return line;
  endfunction

  // Operations issued in one cycle, applied in issue order once their suppression is known
  function void compute_ops(longint i);
    tb_update_t op[NumThreads];
    bit have[NumThreads];
    int target[NumThreads];
    bit stale[NumThreads];
    bit allocate[NumThreads];
    int victim[NumThreads];
    bit dropped[NumThreads];
    tb_line_t word[NumThreads];
    tb_counter_writes_t writes[NumThreads];
    bit have_walk;
    tb_walk_op_t walk;
    bit [3:0] walk_clear;
    int first;
    bit both_same_set;
    int excluded_way;
    tb_hold_t kept[$];
    tb_update_t later[$];

    // Partition clear as operations see it
    while (clear_train_at.size() > 0 && clear_train_at[0] <= i) begin
      void'(clear_train_at.pop_front());
      void'(partition_clear(ViewTrain));
    end

    // Operations of the cycle
    for (int t = 0; t < NumThreads; t++) have[t] = 0;
    foreach (issued_ops[k]) begin
      if (issued_ops[k].issue_cycle == i) begin
        op[issued_ops[k].thread] = issued_ops[k];
        have[issued_ops[k].thread] = 1;
      end else if (issued_ops[k].issue_cycle > i) later.push_back(issued_ops[k]);
      else fail($sformatf("model: update issued in cycle %0d never applied", issued_ops[k].issue_cycle));
    end
    issued_ops = later;
    have_walk = 0;
    if (walk_ops.size() > 0 && walk_ops[0].issue_cycle == i) begin
      walk = walk_ops.pop_front();
      have_walk = 1;
    end

    // Target, stale check or allocation, against every operation issued before
    for (int t = 0; t < NumThreads; t++) begin
      target[t] = -1;
      allocate[t] = 0;
      victim[t] = -1;
      stale[t] = 0;
      dropped[t] = 0;
      if (!have[t]) continue;
      target[t] = find_target(op[t], stale[t]);
      allocate[t] = !stale[t] && target[t] < 0;
    end

    // Victims: the favourite first when both threads allocate in one set
    both_same_set = allocate[0] && allocate[1] && op[0].set == op[1].set;
    first = both_same_set ? int'(favourite) : 0;
    if (both_same_set) begin
      favourite = !favourite;
      stat_same_cycle_sets++;
    end
    excluded_way = -1;
    for (int k = 0; k < NumThreads; k++) begin
      int t;
      bit [3:0] candidates;
      bit [3:0] held;
      t = first ^ k;
      if (!allocate[t]) continue;
      candidates = alloc_candidates(op[t]);
      held = '0;
      foreach (holds[h])
      if (holds[h].thread != t && holds[h].set == op[t].set && holds[h].issue_cycle >= i - 2)
        held[holds[h].way] = 1;
      if (excluded_way >= 0) held[excluded_way] = 1;
      if ((candidates & held) != 0) begin
        stat_held_victims++;
        if ((candidates & ~held) == 0) stat_held_refusals++;
      end
      candidates &= ~held;
      if (candidates == 0) begin
        allocate[t] = 0;
        count(t, CntRefusals);
        stat_refusals[t]++;
        if (tracing()) $display("MODEL %0d: thread %0d update %0d refused in set %0d", cycle, t, op[t].seq, op[t].set);
        continue;
      end
      victim[t] = pick_victim(op[t].set, candidates);
      if (both_same_set) excluded_way = victim[t];
    end

    // Words and counters of each update
    for (int t = 0; t < NumThreads; t++) begin
      writes[t] = '0;
      if (!have[t]) continue;
      if (stale[t]) begin
        count(t, CntDropStale);
        stat_stale[t]++;
        continue;
      end
      if (allocate[t]) begin
        word[t] = '0;
        word[t].domain = op[t].domain;
        word[t].tag = op[t].tag;
        word[t].gen = words[ViewTrain][t][op[t].set][victim[t]].gen + 1;
        word[t].count = 1;
        word[t].value[0] = op[t].value;
      end else if (target[t] >= 0) begin
        word[t] = train_line(op[t], words[ViewTrain][t][op[t].set][target[t]], writes[t]);
      end else continue;
      dropped[t] = mask_next[op[t].domain];
    end

    // NRU touches of this cycle, thread 0 first
    for (int t = 0; t < NumThreads; t++) begin
      if (!have[t] || stale[t]) continue;
      if (allocate[t]) touch_nru(op[t].set, victim[t], allowed_ways(op[t].thread, op[t].sharing));
      else if (target[t] >= 0) touch_nru(op[t].set, target[t], allowed_ways(op[t].thread, op[t].sharing));
    end

    // Victims held for the other thread
    foreach (holds[h]) if (holds[h].issue_cycle >= i - 1) kept.push_back(holds[h]);
    holds = kept;
    for (int t = 0; t < NumThreads; t++) begin
      tb_hold_t hold;
      if (!allocate[t]) continue;
      hold.issue_cycle = i;
      hold.thread = t;
      hold.set = op[t].set;
      hold.way = victim[t];
      holds.push_back(hold);
    end

    // Walk: valid lines of its mask, as seen before this cycle's writes
    walk_clear = '0;
    if (have_walk) begin
      for (int w = 0; w < NumWays; w++)
      if (flop_valid[ViewTrain][walk.set][w] &&
            walk.mask[words[ViewTrain][flop_owner[ViewTrain][walk.set][w]][walk.set][w].domain])
        walk_clear[w] = 1;
    end

    // Apply together: words into each thread's copy, allocations over walk clears
    for (int t = 0; t < NumThreads; t++) begin
      tb_change_t c;
      if (!have[t] || stale[t] || (!allocate[t] && target[t] < 0)) continue;
      if (dropped[t]) begin
        count_at(t, CntDropSuppressed, i + 2);
        stat_suppressed_late[t]++;
        if (tracing()) $display("MODEL %0d: thread %0d update %0d of cycle %0d suppressed at its write", cycle, t, op[t].seq, i);
        continue;
      end
      c = '{kind: ChangeWord, default: 0};
      c.cycle = i + 3;
      c.thread = t;
      c.set = op[t].set;
      c.way = allocate[t] ? victim[t] : target[t];
      c.word = word[t];
      words[ViewTrain][t][c.set][c.way] = word[t];
      schedule(c);
      count_at(t, CntTrained, i + 3);
      if (allocate[t]) begin
        count_at(t, CntAllocations, i + 3);
        stat_allocations[t]++;
        if (flop_valid[ViewTrain][c.set][c.way] && flop_owner[ViewTrain][c.set][c.way] != t)
          stat_evictions[t]++;
      end
      if (!allocate[t] && have[1-t] && allocate[1-t] && victim[1-t] == target[t] && op[1-t].set == op[t].set)
        stat_same_cycle_line++;
      if (tracing())
        $display("MODEL %0d: thread %0d update %0d of cycle %0d %s set %0d way %0d gen %0d count %0d",
                 cycle, t, op[t].seq, i, allocate[t] ? "allocates" : "trains", c.set, c.way,
                 word[t].gen, word[t].count);
    end
    for (int w = 0; w < NumWays; w++) begin
      bit valid;
      bit owner;
      bit change;
      tb_change_t c;
      if (!have_walk) break;
      valid = flop_valid[ViewTrain][walk.set][w];
      owner = flop_owner[ViewTrain][walk.set][w];
      change = 0;
      if (walk_clear[w]) begin
        valid = 0;
        change = 1;
      end
      for (int t = 0; t < NumThreads; t++)
      if (allocate[t] && !dropped[t] && op[t].set == walk.set && victim[t] == w) begin
        valid = 1;
        owner = t;
      end
      if (walk_clear[w] && valid == 0) stat_walk_clears++;
      if (!change) continue;
      flop_valid[ViewTrain][walk.set][w] = valid;
      flop_owner[ViewTrain][walk.set][w] = owner;
      c = '{kind: ChangeFlops, default: 0};
      c.cycle = i + 3;
      c.set = walk.set;
      c.way = w;
      c.valid = valid;
      c.owner = owner;
      schedule(c);
    end
    for (int t = 0; t < NumThreads; t++) begin
      tb_change_t c;
      if (!allocate[t] || dropped[t]) continue;
      if (have_walk && walk.set == op[t].set && walk_clear[victim[t]]) continue;
      flop_valid[ViewTrain][op[t].set][victim[t]] = 1;
      flop_owner[ViewTrain][op[t].set][victim[t]] = t;
      c = '{kind: ChangeFlops, default: 0};
      c.cycle = i + 3;
      c.set = op[t].set;
      c.way = victim[t];
      c.valid = 1;
      c.owner = t;
      schedule(c);
    end

    // Counter writes one cycle after the line
    for (int t = 0; t < NumThreads; t++) begin
      if (!have[t] || dropped[t]) continue;
      for (int slot = 0; slot < NumSlots; slot++) begin
        tb_change_t c;
        if (!writes[t].touched[slot]) continue;
        counters[ViewTrain][t][slot][writes[t].index[slot]] = writes[t].value[slot];
        c = '{kind: ChangeCounter, default: 0};
        c.cycle = i + 4;
        c.thread = t;
        c.slot = slot;
        c.index = writes[t].index[slot];
        c.value = writes[t].value[slot];
        schedule(c);
      end
    end
  endfunction

  // Walk and sharing state of the next cycle, with this cycle's register writes
  function void advance_state(bit init_busy);
    bit [NumDomains-1:0] next_walk;
    bit [NumDomains-1:0] next_pend;
    next_walk = walk_mask;
    next_pend = pend_mask;
    if (walk_mask != 0) begin
      if (walk_set >= NumSets && cycle >= walk_last_issue + 4) begin
        next_walk = '0;
        if (tracing()) $display("MODEL %0d: walk of mask 0x%016x ends", cycle, walk_mask);
      end
    end else if (pend_mask != 0 && !init_busy) begin
      next_walk = pend_mask;
      next_pend = '0;
      walk_set = 0;
      walk_wait = 0;
      walk_start = cycle + 1;
      stat_walks++;
    end
    if (inval_now) next_pend[inval_domain] = 1;
    walk_mask = next_walk;
    pend_mask = next_pend;
    mask_next = next_walk | next_pend;
    if (sharing_pending && cycle + 1 >= partition_cycle + 4) begin
      sharing = 1;
      sharing_pending = 0;
    end
  endfunction

  // Counter totals of the cycle
  function void close_cycle();
    tb_event_t rest[$];
    foreach (events[k]) begin
      if (events[k].cycle < cycle) fail($sformatf("model: event of cycle %0d counted late", events[k].cycle));
      if (events[k].cycle <= cycle) totals[events[k].thread][events[k].index]++;
      else rest.push_back(events[k]);
    end
    events = rest;
    if (clear_now) begin
      counters_cleared = 1;
      for (int t = 0; t < NumThreads; t++)
      for (int i = 0; i < NumCounters; i++) begin
        totals[t][i] = 0;
        for (int k = 0; k < 4; k++) totals_ring[k][t][i] = 0;
      end
    end
    totals_ring[cycle%4] = totals;
    totals_ring_cycle[cycle%4] = cycle;
    clear_now = 0;
    inval_now = 0;
  endfunction

  // Oldest mispredict of a thread, from its candidates in port order. A failing writeback can
  // carry an id that the age compare does not order with the others, so the oldest is taken as
  // the lowest port that no candidate is older than. If every candidate has an older one, the
  // lowest port is reported.
  function void rank_mispredicts(int t, hlv_mispredict_t candidates[$]);
    bit found;
    found = 0;
    mp_expected[t] = candidates.size() > 0 ? candidates[0] : '0;
    foreach (candidates[i]) begin
      bit beaten;
      beaten = 0;
      foreach (candidates[j]) if (rob_older(candidates[j].rob_id, candidates[i].rob_id)) beaten = 1;
      if (!beaten && !found) begin
        mp_expected[t] = candidates[i];
        found = 1;
      end
    end
    mp_valid[t] = candidates.size() > 0;
  endfunction

  // Report due in this cycle
  function bit mispredict_allowed(int t, hlv_mispredict_t report);
    if (report.valid != mp_valid[t]) return 0;
    if (!mp_valid[t]) return 1;
    return report.rob_id == mp_expected[t].rob_id && report.vpq_idx == mp_expected[t].vpq_idx;
  endfunction

  // Writebacks of one cycle
  function void process_writebacks(tb_inputs_t in, bit flush_valid[NumThreads],
                                   bit [RobIdBits-1:0] flush_id[NumThreads]);
    hlv_mispredict_t candidates[NumThreads][$];
    tb_fork_t stored[$];
    for (int p = 0; p < NumWbPorts; p++) begin
      hlv_wb_req_t wb;
      int t;
      bit pass;
      bit mispredict;
      hlv_mispredict_t report;
      wb = in.wb[p];
      if (!wb.valid) continue;
      t = wb.thread;
      if (flush_valid[t] && rob_squashed(wb.rob_id, flush_id[t])) continue;
      pass = vpq[wb.vpq_idx].held && vpq[wb.vpq_idx].thread == wb.thread &&
             vpq[wb.vpq_idx].rob_id == wb.rob_id && vpq[wb.vpq_idx].rsp_cycle <= cycle;
      mispredict = 0;
      if (pass) begin
        if (wb.consumed && vpq[wb.vpq_idx].predicted) mispredict = wb.value != vpq[wb.vpq_idx].pred_value;
        else if (wb.consumed) begin
          count(t, CntDropProtocol);
          mispredict = 1;
        end
        stored.push_back('{index: wb.vpq_idx, value: wb.value});
        vpq[wb.vpq_idx].wb_done = 1;
        vpq[wb.vpq_idx].wb_cycle = cycle;
        vpq[wb.vpq_idx].wb_value = wb.value;
      end else begin
        count(t, CntDropProtocol);
        mispredict = wb.consumed;
      end
      if (mispredict) begin
        stat_mispredicts++;
        report.valid = 1;
        report.rob_id = wb.rob_id;
        report.vpq_idx = wb.vpq_idx;
        candidates[t].push_back(report);
      end
    end
    for (int t = 0; t < NumThreads; t++) rank_mispredicts(t, candidates[t]);

    // Either value of two writebacks of one load in one cycle may be stored
    foreach (stored[k]) begin
      bit seen;
      if (stored[k].value == vpq[stored[k].index].wb_value) continue;
      seen = 0;
      foreach (forks[j]) if (forks[j].index == stored[k].index && forks[j].value == stored[k].value) seen = 1;
      if (!seen) forks.push_back(stored[k]);
    end
  endfunction

  // Commits of one cycle
  function void process_commits(tb_inputs_t in, bit flush_valid[NumThreads],
                                bit [RobIdBits-1:0] flush_id[NumThreads],
                                ref bit free_now[VpqEntries]);
    for (int p = 0; p < NumCommitPorts; p++) begin
      hlv_commit_req_t cm;
      int t;
      bit pass;
      tb_vpq_entry_t e;
      cm = in.commit[p];
      if (!cm.valid) continue;
      t = cm.thread;
      if (flush_valid[t] && rob_squashed(cm.rob_id, flush_id[t])) continue;
      e = vpq[cm.vpq_idx];
      pass = e.held && !free_now[cm.vpq_idx] && e.thread == cm.thread && e.rob_id == cm.rob_id &&
             e.rsp_cycle <= cycle;
      if (!pass) begin
        count(t, CntDropProtocol);
        continue;
      end
      free_now[cm.vpq_idx] = 1;
      if (e.wb_done && e.wb_cycle < cycle) begin
        tb_update_t u;
        count(t, CntCommitted);
        if (e.predicted) count(t, e.wb_value == e.pred_value ? CntCorrect : CntIncorrect);
        u = '{default: 0};
        u.seq = next_seq[t]++;
        u.commit_cycle = cycle;
        u.thread = cm.thread;
        u.domain = e.domain;
        u.set = e.set;
        u.tag = e.tag;
        u.hit = e.hit;
        u.way = e.way;
        u.gen = e.gen;
        u.value = e.wb_value;
        stage_next[t].push_back(u);
        iso_values[isolation_key(u.thread, u.domain, u.set, u.tag, u.value)] = 1;
        updates_pushed[t]++;
      end else count(t, CntDropProtocol);
    end
  endfunction

  // Flush: free squashed entries and kill lookups in flight
  function void process_flushes(bit flush_valid[NumThreads],
                                bit [RobIdBits-1:0] flush_id[NumThreads],
                                ref bit free_now[VpqEntries]);
    for (int t = 0; t < NumThreads; t++) begin
      if (!flush_valid[t]) continue;
      for (int i = 0; i < VpqEntries; i++)
      if (vpq[i].held && vpq[i].thread == t && rob_squashed(vpq[i].rob_id, flush_id[t]))
        free_now[i] = 1;
      foreach (inflight[i]) begin
        if (inflight[i].req.thread == t && !inflight[i].killed &&
            inflight[i].cycle >= cycle - 2 && inflight[i].cycle < cycle &&
            rob_squashed(inflight[i].req.rob_id, flush_id[t])) begin
          inflight[i].killed = 1;
          if (inflight[i].admitted) used[t]--;
        end
      end
    end
  endfunction

  // Registers
  function bit reg_mapped(int address, output bit writable, output bit readable);
    writable = 0;
    readable = 1;
    case (address)
      'h000, 'h010, 'h020, 'h024, 'h028, 'h02C, 'h030, 'h034: return 1;
      'h004, 'h008: begin
        writable = 1;
        return 1;
      end
      'h00C, 'h014: begin
        writable = 1;
        readable = 0;
        return 1;
      end
      default: begin
        if ((address >= 'h100 && address < 'h100 + 8 * NumCounters) ||
            (address >= 'h200 && address < 'h200 + 8 * NumCounters))
          return 1;
        return 0;
      end
    endcase
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  function void apb_access(tb_inputs_t in, tb_outputs_t out);
    bit writable;
    bit readable;
    bit mapped;
    bit error;
    int address;
    address = in.paddr;
    mapped = reg_mapped(address & ~3, writable, readable);
    error = !mapped || address[1:0] != 0 || (in.pwrite && !writable) || !in.pprot[0];
    check(out.pslverr == error, $sformatf("APB %s 0x%03h prot %0d: PSLVERR %0d, expected %0d",
                                          in.pwrite ? "write" : "read", address, in.pprot,
                                          out.pslverr, error));
    if (error)
      check(out.prdata === '0, $sformatf("APB failed access 0x%03h: PRDATA 0x%08h, expected 0", address, out.prdata));
    else if (in.pwrite)
      check(out.prdata === '0, $sformatf("APB write 0x%03h: PRDATA 0x%08h, expected 0", address, out.prdata));
    if (error) return;
    if (in.pwrite) apb_write(address, in.pwdata, in.pstrb);
    else apb_read(address, out.prdata);
  endfunction

  // Read data and error outside the last cycle of an access
  function void apb_quiet(tb_outputs_t out);
    check(out.pslverr === 1'b0, $sformatf("PSLVERR %b outside an access", out.pslverr));
    check(out.prdata === '0, $sformatf("PRDATA 0x%08h outside an access", out.prdata));
  endfunction

  function bit [31:0] status_value();
    bit [31:0] value;
    value = '0;
    value[0] = ready_cycles <= InitCycles;
    value[1] = walk_mask != 0 || pend_mask != 0;
    value[2] = pend_mask != 0;
    value[3] = sharing;
    value[4] = sharing_pending;
    return value;
  endfunction

  function void apb_read(int address, bit [31:0] data);
    bit [31:0] expected;
    int thread;
    int index;
    expected = 0;
    case (address)
      'h000: expected = 32'h484C5650;
      'h004: expected = ctrl_reg;
      'h008: expected = caps_reg;
      'h00C, 'h014: expected = 0;
      'h010: expected = status_value();
      'h020: expected = walk_mask[31:0];
      'h024: expected = walk_mask[63:32];
      'h028: expected = pend_mask[31:0];
      'h02C: expected = pend_mask[63:32];
      'h030, 'h034: begin
        int k;
        k = int'((cycle - 1) % 4);
        thread = address == 'h034;
        check(occ_ring_cycle[k] == cycle - 1, "model: no occupancy of the previous cycle");
        expected = occ_ring[k][thread];
        stat_occupancy_reads++;
      end
      default: begin
        int k;
        longint value;
        thread = address >= 'h200;
        index  = (address - (thread ? 'h200 : 'h100)) / 8;
        if (address[2] == 0) begin
          k = int'((cycle - 2) % 4);
          check(totals_ring_cycle[k] == cycle - 2, "model: no counter totals of two cycles ago");
          value = totals_ring[k][thread][index] & 64'hFFFF_FFFF_FFFF;
          expected = value[31:0];
          holding = value[47:32];
          stat_counter_reads++;
        end else expected = {16'b0, holding};
      end
    endcase
    stat_register_reads++;
    check(data == expected, $sformatf("APB read 0x%03h: 0x%08h, expected 0x%08h", address, data,
                                      expected));
  endfunction

  function void apb_write(int address, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] value;
    case (address)
      'h004: begin
        value = merge(ctrl_reg, data, strobe) & 32'hF;
        mode_write(value);
      end
      'h008: begin
        value = merge(caps_reg, data, strobe) & 32'h707;
        if (value[2:0] > 4) value[2:0] = 4;
        if (value[10:8] > 4) value[10:8] = 4;
        caps_reg = value;
        cap[0]   = value[2:0];
        cap[1]   = value[10:8];
      end
      'h00C: begin
        if (strobe[0]) begin
          inval_now = 1;
          inval_domain = data[5:0];
        end
      end
      'h014: if (strobe[0] && data[0]) clear_now = 1;
      default: ;
    endcase
  endfunction

  function void mode_write(bit [31:0] value);
    ctrl_reg = value;
    enable = value[0];
    last_value = value[1];
    profile = value[2];
    if (!value[3]) begin
      if (sharing_pending) sharing_pending = 0;
      else if (sharing) begin
        sharing = 0;
        partition_cycle = cycle;
        clear_lookup_at.push_back(cycle + 3);
        clear_train_at.push_back(cycle + 2);
        stat_partition_clears++;
      end
    end else if (!sharing && !sharing_pending) begin
      if (cycle >= partition_cycle + 1 && cycle <= partition_cycle + 3) sharing_pending = 1;
      else sharing = 1;
    end
  endfunction

  // No update left that can still change a line or an event counter
  function bit training_idle();
    if (issued_ops.size() > 0 || walk_ops.size() > 0 || changes.size() > 0 || events.size() > 0)
      return 0;
    for (int t = 0; t < NumThreads; t++)
    if (fifo[t].size() > 0 || stage[t].size() > 0 || stage_next[t].size() > 0) return 0;
    return 1;
  endfunction

  // Comparison counts of the run
  function string summary();
    return $sformatf({"responses %0d (table outcomes t0 %0d t1 %0d, bank conflicts t0 %0d t1 %0d of which %0d to urgent operations), ",
                      "register reads %0d (counters %0d, occupancy %0d); updates issued t0 %0d t1 %0d (shared reads %0d, follows %0d, urgent %0d), ",
                      "queue-full drops %0d, stale %0d, refused %0d, suppressed at write %0d, allocations %0d, evictions %0d; ",
                      "same-set allocations in one cycle %0d, held victims %0d (refusals %0d), update and eviction of one line in one cycle %0d; ",
                      "walks %0d, walk operations %0d (urgent %0d), lines cleared by walks %0d, partition clears %0d (%0d lines); ",
                      "hits on line words written in C0 %0d and C1 %0d, on lines allocated in C0 %0d and C1 %0d"},
                     stat_responses, stat_table_checks[0], stat_table_checks[1], stat_conflicts[0], stat_conflicts[1],
                     stat_urgent_conflicts[0] + stat_urgent_conflicts[1], stat_register_reads, stat_counter_reads,
                     stat_occupancy_reads, stat_issued[0], stat_issued[1], stat_shared_reads[0] + stat_shared_reads[1],
                     stat_follows[0] + stat_follows[1], stat_urgent_issues[0] + stat_urgent_issues[1],
                     stat_queue_full[0] + stat_queue_full[1], stat_stale[0] + stat_stale[1],
                     stat_refusals[0] + stat_refusals[1], stat_suppressed_late[0] + stat_suppressed_late[1],
                     stat_allocations[0] + stat_allocations[1], stat_evictions[0] + stat_evictions[1],
                     stat_same_cycle_sets, stat_held_victims, stat_held_refusals, stat_same_cycle_line,
                     stat_walks, stat_walk_ops, stat_walk_urgent, stat_walk_clears, stat_partition_clears,
                     stat_partition_lines, stat_fresh_words[0], stat_fresh_words[1], stat_fresh_flops[0],
                     stat_fresh_flops[1]);
  endfunction

  // One clock cycle at the ports
  function void step(tb_inputs_t in, tb_outputs_t out);
    bit flush_valid[NumThreads];
    bit [RobIdBits-1:0] flush_id[NumThreads];
    bit free_now[VpqEntries];
    bit init_busy;
    bit expected_ready;
    step_errors.delete();
    step_checks = 0;
    step_isolation = 0;
    forks.delete();
    sb.cycle = cycle;
    if (!in.rst_n) begin
      check(!out.ready, "ready_o high while rst_ni is low");
      for (int p = 0; p < NumLookupPorts; p++)
      check(!out.rsp[p].valid, $sformatf("port %0d: response valid during reset", p));
      for (int t = 0; t < NumThreads; t++)
      check(!out.mispredict[t].valid, $sformatf("thread %0d: mispredict during reset", t));
      apb_quiet(out);
      if (prev_rst_n) do_reset();
      prev_rst_n = 0;
      ready_now = 0;
      landed_through = cycle + 1;
      occ_ring[(cycle+1)%4] = occupancy;
      occ_ring_cycle[(cycle+1)%4] = cycle + 1;
      close_cycle();
      cycle++;
      return;
    end
    expected_ready = prev_rst_n;
    prev_rst_n = 1;
    check(out.ready == expected_ready, $sformatf("ready_o %0d, expected %0d", out.ready,
                                                 expected_ready));
    ready_now = out.ready;
    if (!out.ready) begin
      for (int p = 0; p < NumLookupPorts; p++)
      check(!out.rsp[p].valid, $sformatf("port %0d: response valid while not ready", p));
      for (int t = 0; t < NumThreads; t++)
      check(!out.mispredict[t].valid, $sformatf("thread %0d: mispredict while not ready", t));
      apb_quiet(out);
      apply_landings(cycle + 1);
      close_cycle();
      cycle++;
      return;
    end
    ready_cycles++;
    init_busy = ready_cycles <= InitCycles;

    // Writes that lookups of this cycle see
    apply_landings(cycle + 1);

    // Responses and reports due in this cycle
    for (int p = 0; p < NumLookupPorts; p++) check_response(p, out.rsp[p]);
    for (int t = 0; t < NumThreads; t++) begin
      check(mispredict_allowed(t, out.mispredict[t]),
            $sformatf("thread %0d: mispredict report valid %0d rob_id 0x%0h idx %0d, expected valid %0d rob_id 0x%0h idx %0d",
                      t, out.mispredict[t].valid, out.mispredict[t].rob_id,
                      out.mispredict[t].vpq_idx, mp_valid[t], mp_expected[t].rob_id,
                      mp_expected[t].vpq_idx));
    end

    // Transfers of this cycle
    for (int t = 0; t < NumThreads; t++) begin
      flush_valid[t] = in.flush[t].valid;
      flush_id[t] = in.flush[t].rob_id;
    end
    for (int i = 0; i < VpqEntries; i++) free_now[i] = 0;
    // Check commits before this cycle's writebacks, which a commit does not see yet
    process_commits(in, flush_valid, flush_id, free_now);
    process_writebacks(in, flush_valid, flush_id);
    admit_lookups(in, flush_valid, flush_id, init_busy);
    issue_step(in, init_busy);
    if (in.psel && in.penable) begin
      check(out.pready == out.ready, "PREADY differs from ready_o");
      apb_access(in, out);
    end else begin
      apb_quiet(out);
    end
    process_flushes(flush_valid, flush_id, free_now);
    for (int i = 0; i < VpqEntries; i++) begin
      if (free_now[i]) begin
        if (vpq[i].held) used[vpq[i].thread]--;
        vpq[i].held = 0;
        vpq[i].free_from = cycle + 1;
      end
    end

    // Next cycle's masks decide the suppression of the updates issued in the previous cycle
    advance_state(init_busy);
    compute_ops(cycle - 1);
    for (int t = 0; t < NumThreads; t++) begin
      stage[t] = stage_next[t];
      stage_next[t].delete();
    end
    close_cycle();
    cycle++;
  endfunction

  // Another world in which an entry holds a different written-back value
  function void take_fork(tb_fork_t f);
    vpq[f.index].wb_value = f.value;
    forks.delete();
  endfunction
endclass

// Worlds of the model that differ only where the specification leaves the stored value free
class hlv_model_set;
  hlv_scoreboard sb;
  hlv_model worlds[$];
  int max_worlds = 16;
  longint stat_forks;

  function new(hlv_scoreboard scoreboard);
    hlv_model first;
    sb = scoreboard;
    first = new(scoreboard);
    worlds.push_back(first);
  endfunction

  function hlv_model primary();
    return worlds[0];
  endfunction

  function void step(tb_inputs_t in, tb_outputs_t out);
    hlv_model alive[$];
    hlv_model next[$];
    longint now;
    now = worlds[0].cycle;
    foreach (worlds[i]) worlds[i].step(in, out);

    // Keep the worlds whose outputs all matched, or report the first one's faults
    foreach (worlds[i]) if (worlds[i].step_errors.size() == 0) alive.push_back(worlds[i]);
    if (alive.size() == 0) begin
      alive.push_back(worlds[0]);
      sb.cycle = now;
      foreach (worlds[0].step_errors[k]) sb.error(worlds[0].step_errors[k]);
      sb.isolation_errors += worlds[0].step_isolation;
    end
    sb.checks += alive[0].step_checks;

    // Open a world for each combination of other values that may have been stored
    foreach (alive[i]) begin
      hlv_model branch[$];
      tb_fork_t forks[$];
      bit done[int];
      forks = alive[i].forks;
      alive[i].forks.delete();
      branch.push_back(alive[i]);
      foreach (forks[k]) begin
        hlv_model grown[$];
        if (done.exists(forks[k].index)) continue;
        done[forks[k].index] = 1;
        foreach (branch[b]) begin
          grown.push_back(branch[b]);
          foreach (forks[j]) begin
            hlv_model copy;
            if (forks[j].index != forks[k].index) continue;
            copy = new branch[b];
            copy.take_fork(forks[j]);
            grown.push_back(copy);
            stat_forks++;
          end
        end
        branch = grown;
      end
      foreach (branch[b]) next.push_back(branch[b]);
    end
    if (next.size() > max_worlds) begin
      sb.cycle = now;
      sb.error($sformatf("model: %0d open outcomes of same-cycle writebacks, more than %0d", next.size(), max_worlds));
      while (next.size() > max_worlds) void'(next.pop_back());
    end
    worlds = next;
  endfunction

  function void load_counter(int thread, int index, longint value);
    foreach (worlds[i]) worlds[i].load_counter(thread, index, value);
  endfunction
endclass
