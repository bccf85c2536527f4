// Transaction-level reference model

class hlv_model;
  hlv_scoreboard sb;
  longint cycle;
  bit prev_rst_n;
  int ready_cycles;
  bit ready_now;

  // Mode fields as lookups and updates see them
  bit enable;
  bit last_value;
  bit profile;
  bit sharing;
  bit [2:0] cap[NumThreads];
  bit [ApbDataBits-1:0] ctrl_reg;
  bit [ApbDataBits-1:0] caps_reg;
  bit sharing_requested;
  bit sharing_ambiguous;
  bit walk_possible;
  bit [NumDomains-1:0] inval_mask;
  longint inval_cycle[NumDomains];
  longint partition_cycle;
  bit partition_pending;
  bit partition_walk_possible;
  bit [NumDomains-1:0] deferred_inval;
  longint deferred_inval_cycle;
  bit deferred_partition;

  // Table
  tb_line_t lines[NumSets][NumWays];
  bit nru[NumSets][NumWays];
  bit [CounterBits-1:0] counters[NumThreads][NumSlots][1 << HistBits];
  int occupancy[NumThreads];
  bit set_ambiguous[NumSets];

  // Training updates not yet certainly visible to every lookup
  tb_update_t pending[NumThreads][$];
  int next_seq[NumThreads];
  int retired_seq[NumThreads];
  int line_floor[NumThreads];
  longint issue_floor[NumThreads];
  longint next_gseq;
  tb_update_t arrivals_next[$];
  tb_update_t arrivals_now[$];

  // Queue occupancy bounds: variant 0 drains as fast as possible, variant 1 as slowly. Variant 1
  // bounds the drops only together with the issue-rule drain below, and alone (shared mode, walk)
  // it can miss a drop that the rules allow
  tb_queue_item_t sim_fifo[NumThreads][2][$];
  tb_queue_item_t sim_stage[NumThreads][2][$];
  int sim_head_seq[NumThreads][2];
  int sim_wait[NumThreads][2];
  int sim_urgent_wait[NumThreads][2];
  bit [15:0] lookup_ports[NumThreads];

  // Queue drain by the issue rules of the specification, used in partitioned mode with no walk
  // to guess which possible drops happen
  tb_queue_item_t spec_fifo[NumThreads][$];
  tb_queue_item_t spec_stage[NumThreads][$];
  int spec_head_seq[NumThreads];
  int spec_wait[NumThreads];
  tb_queue_item_t spec_last_issue[NumThreads];
  longint spec_last_issue_cycle[NumThreads];
  bit spec_valid[NumThreads];
  bit [24:0] read_groups[$];

  // VPQ and lookups in flight
  tb_vpq_entry_t vpq[VpqEntries];
  int used[NumThreads];
  tb_lookup_t inflight[$];
  int lookups_of_cycle[$];

  // Mispredict reports expected in the next cycle
  bit mp_valid[NumThreads];
  hlv_mispredict_t mp_expected[NumThreads];

  // Event counters as ranges
  longint cnt_lo[NumThreads][NumCounters];
  longint cnt_hi[NumThreads][NumCounters];
  longint cnt_prev_lo[NumThreads][NumCounters];
  longint cnt_prev_hi[NumThreads][NumCounters];
  longint cnt_prev2_lo[NumThreads][NumCounters];
  longint last_walk_command;
  int inval_caught;
  int inval_undone;
  longint updates_pushed[NumThreads];
  bit counters_cleared;
  bit exact[NumThreads];
  bit training_counters_loose[NumThreads];
  int last_lo_read;
  bit [15:0] last_lo_high;
  bit last_lo_valid;

  // Values each context has trained, for the isolation check
  bit iso_values[longint];
  string expected_detail;
  string expected_latest;
  longint explain_cycle = -1;

  // Statistics
  longint stat_exact_checks;
  longint stat_loose_checks;
  longint stat_responses;
  longint stat_predictions[NumThreads];
  longint stat_lookups[NumThreads];
  longint stat_conflicts_accepted;
  longint stat_maybe_drops[NumThreads];
  longint stat_drops_settled[NumThreads];
  longint stat_exact_by_thread[NumThreads];
  longint stat_loose_by_thread[NumThreads];

  // Possible queue-full drops not yet settled by a read of DROP_QUEUE_FULL. While a thread has
  // any, its table is still checked on the guess that none happened, and the mismatches wait
  // here until a read shows whether the guess held
  bit unsettled_drops[NumThreads][$];
  longint last_drop_event[NumThreads];
  string held_errors[NumThreads][$];
  longint last_clear_cycle;
  longint stat_mispredicts;

  function new(hlv_scoreboard scoreboard);
    sb = scoreboard;
    void'($value$plusargs("explain=%d", explain_cycle));
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        lines[s][w] = '0;
        nru[s][w]   = 0;
      end
    end
    clear_counter_tables();
    do_reset();
    prev_rst_n = 0;
  endfunction

  function void clear_counter_tables();
    for (int t = 0; t < NumThreads; t++)
    for (int i = 0; i < NumSlots; i++)
    for (int h = 0; h < (1 << HistBits); h++) counters[t][i][h] = '0;
  endfunction

  // Reset of everything but the arrays, which the sweep clears
  function void do_reset();
    ready_cycles = 0;
    ctrl_reg = 32'h4;
    caps_reg = 32'h202;
    enable = 0;
    last_value = 0;
    profile = 1;
    sharing = 0;
    sharing_requested = 0;
    sharing_ambiguous = 0;
    walk_possible = 0;
    inval_mask = '0;
    partition_pending = 0;
    partition_walk_possible = 0;
    deferred_inval = '0;
    deferred_partition = 0;
    cap[0] = 2;
    cap[1] = 2;
    for (int s = 0; s < NumSets; s++) begin
      set_ambiguous[s] = 0;
      nru_uncertain[s] = 0;
      for (int w = 0; w < NumWays; w++) begin
        lines[s][w] = '0;
        nru[s][w]   = 0;
      end
    end
    clear_counter_tables();
    for (int t = 0; t < NumThreads; t++) begin
      pending[t].delete();
      next_seq[t] = 1;
      retired_seq[t] = 0;
      line_floor[t] = 0;
      issue_floor[t] = 0;
      unsettled_drops[t].delete();
      held_errors[t].delete();
      last_drop_event[t] = -10;
      occupancy[t] = 0;
      used[t] = 0;
      mp_valid[t] = 0;
      exact[t] = 1;
      training_counters_loose[t] = 0;
      updates_pushed[t] = 0;
      lookup_ports[t] = '0;
      spec_fifo[t].delete();
      spec_stage[t].delete();
      spec_head_seq[t] = 0;
      spec_wait[t] = 0;
      spec_last_issue_cycle[t] = -10;
      spec_valid[t] = 1;
      for (int v = 0; v < 2; v++) begin
        sim_fifo[t][v].delete();
        sim_stage[t][v].delete();
        sim_head_seq[t][v] = 0;
        sim_wait[t][v] = 0;
        sim_urgent_wait[t][v] = 0;
      end
      for (int i = 0; i < NumCounters; i++) begin
        cnt_lo[t][i] = 0;
        cnt_hi[t][i] = 0;
        cnt_prev_lo[t][i] = 0;
        cnt_prev_hi[t][i] = 0;
        cnt_prev2_lo[t][i] = 0;
      end
    end
    arrivals_next.delete();
    arrivals_now.delete();
    for (int i = 0; i < VpqEntries; i++) begin
      vpq[i] = '{default: 0};
      vpq[i].free_from = 0;
    end
    inflight.delete();
    counters_cleared = 0;
    last_lo_valid = 0;
    iso_values.delete();
  endfunction

  // Event counting
  function void count(int thread, int index, longint amount = 1);
    cnt_lo[thread][index] += amount;
    cnt_hi[thread][index] += amount;
  endfunction

  function void count_maybe(int thread, int index, longint amount = 1);
    cnt_hi[thread][index] += amount;
  endfunction

  function longint isolation_key(bit thread, bit [5:0] domain, bit [7:0] set, bit [9:0] tag,
                                 bit [63:0] value);
    longint unsigned key;
    key = {39'b0, thread, domain, set, tag};
    return longint'(value ^ (key * 64'h9E3779B97F4A7C15) ^ (key << 40));
  endfunction

  // Sets of thread and ways a mode allows
  function bit [3:0] allowed_ways(bit thread, bit shared_mode);
    if (shared_mode) return 4'b1111;
    return thread ? 4'b1100 : 4'b0011;
  endfunction

  function bit [15:0] port_needs(bit [2:0] bank, bit thread, bit shared_mode);
    bit [15:0] needs;
    needs = '0;
    if (shared_mode) begin
      needs[2*bank]   = 1;
      needs[2*bank+1] = 1;
    end else begin
      needs[2*bank+thread] = 1;
    end
    return needs;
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

  // Window of one thread's updates that a lookup can see
  function int last_seq_committed_by(int thread, longint limit);
    int result;
    result = retired_seq[thread];
    foreach (pending[thread][i]) begin
      if (pending[thread][i].commit_cycle <= limit) result = pending[thread][i].seq;
      else break;
    end
    return result;
  endfunction

  // Last update whose write can have landed by a cycle, one issue per thread and cycle
  function int last_seq_written_by(int thread, longint limit);
    int result;
    result = retired_seq[thread];
    foreach (pending[thread][i]) begin
      if (pending[thread][i].earliest_write <= limit) result = pending[thread][i].seq;
      else break;
    end
    return result;
  endfunction

  // Line of the table after a prefix of each thread's updates
  function tb_line_t view_line(int set, int way, int prefix[NumThreads]);
    longint   best_gseq;
    tb_line_t result;
    result = lines[set][way];
    best_gseq = -1;
    for (int t = 0; t < NumThreads; t++) begin
      foreach (pending[t][i]) begin
        if (pending[t][i].seq > prefix[t] && pending[t][i].wrote_line &&
            pending[t][i].set == set && pending[t][i].way_written == way) begin
          if (best_gseq < 0 || pending[t][i].gseq < best_gseq) begin
            best_gseq = pending[t][i].gseq;
            result = pending[t][i].line_before;
          end
          break;
        end
      end
    end
    return result;
  endfunction

  function bit [CounterBits-1:0] view_counter(int thread, int slot, int index, int prefix);
    foreach (pending[thread][i]) begin
      if (pending[thread][i].seq > prefix && pending[thread][i].counter_touched[slot] &&
          pending[thread][i].counter_index[slot] == index)
        return pending[thread][i].counter_before[slot];
    end
    return counters[thread][slot][index];
  endfunction

  // Prediction from a line and a counter prefix
  function void predict_line(tb_line_t line, bit thread, int counter_prefix, bit lv, bit prof,
                             output bit predicted, output bit [63:0] value);
    int best;
    int best_slot;
    int slots;
    int counter;
    best = -1;
    best_slot = 0;
    slots = lv ? 1 : int'(line.count);
    for (int i = 0; i < slots; i++) begin
      counter = view_counter(thread, i, line.hist[i], counter_prefix);
      if (counter > counter_max(prof)) counter = counter_max(prof);
      if (counter > best) begin
        best = counter;
        best_slot = i;
      end
    end
    predicted = best >= threshold(prof);
    value = predicted ? line.value[best_slot] : '0;
  endfunction

  // Lowest counter prefix for a line prefix: every counter write before the last visible line
  // write has landed, because one thread writes at most one line per cycle
  function int counter_prefix_low(int thread, int line_prefix);
    int last_written;
    last_written = -1;
    for (int i = pending[thread].size() - 1; i >= 0; i--) begin
      if (pending[thread][i].seq > line_prefix) continue;
      if (last_written < 0) begin
        if (pending[thread][i].status == UpdWritten) last_written = pending[thread][i].seq;
      end else if (pending[thread][i].counter_touched != 0) begin
        return pending[thread][i].seq;
      end
    end
    return last_written < 0 ? line_prefix : retired_seq[thread];
  endfunction

  // Check a table-dependent response against every legal visibility
  function bit match_table_outcome(tb_lookup_t rec, hlv_lookup_rsp_t rsp, output bit hit,
                                   output bit [1:0] hit_way, output bit [3:0] hit_gen,
                                   output string expected_text);
    int t;
    int other;
    int kmin[NumThreads];
    int kmax[NumThreads];
    int kc_min;
    int kc_max;
    int breaks_own[$];
    int breaks_other[$];
    int prefix[NumThreads];
    bit [3:0] ways;
    tb_line_t line;
    int match_way;
    tb_line_t match_line;
    bit predicted;
    bit [63:0] value;
    int next_break;
    int kc_low;
    int kc_high;
    int counter_breaks[$];
    hlv_reason_e reason;
    t = rec.req.thread;
    other = 1 - t;
    hit = 0;
    hit_way = 0;
    hit_gen = 0;
    expected_text = "";
    ways = allowed_ways(rec.req.thread, rec.sharing);
    // Line writes landing by cycle + 1 are seen, counter writes one cycle behind their line
    for (int u = 0; u < NumThreads; u++) begin
      kmax[u] = last_seq_written_by(u, rec.cycle + 1);
      kmin[u] = last_seq_committed_by(u, rec.cycle + 1 - WriteMax);
      if (line_floor[u] > kmin[u]) kmin[u] = line_floor[u];
      if (kmin[u] > kmax[u]) kmin[u] = kmax[u];
    end
    kc_max = last_seq_written_by(t, rec.cycle);
    kc_min = last_seq_committed_by(t, rec.cycle - WriteMax);

    // Breakpoints of the line view
    breaks_own.push_back(kmin[t]);
    foreach (pending[t][i]) begin
      if (pending[t][i].seq > kmin[t] && pending[t][i].seq <= kmax[t] &&
          pending[t][i].wrote_line && pending[t][i].set == rec.set &&
          ways[pending[t][i].way_written])
        breaks_own.push_back(pending[t][i].seq);
    end
    breaks_other.push_back(kmin[other]);
    if (rec.sharing) begin
      foreach (pending[other][i]) begin
        if (pending[other][i].seq > kmin[other] && pending[other][i].seq <= kmax[other] &&
            pending[other][i].wrote_line && pending[other][i].set == rec.set)
          breaks_other.push_back(pending[other][i].seq);
      end
    end

    foreach (breaks_own[bi]) begin
      next_break = (bi + 1 < breaks_own.size()) ? breaks_own[bi+1] - 1 : kmax[t];
      foreach (breaks_other[oi]) begin
        prefix[t] = breaks_own[bi];
        prefix[other] = breaks_other[oi];
        match_way = -1;
        for (int w = 0; w < NumWays; w++) begin
          if (!ways[w]) continue;
          line = view_line(rec.set, w, prefix);
          if (line.valid && line.owner == rec.req.thread && line.domain == rec.req.domain &&
              line.tag == rec.tag) begin
            if (match_way >= 0) sb.error($sformatf("model: two lines match set %0d", rec.set));
            match_way  = w;
            match_line = line;
          end
        end
        if (match_way < 0) begin
          if (expected_text == "") expected_text = "tag miss";
          if (rsp.reason == ReasonTagMiss) begin
            line_floor[t] = prefix[t];
            return 1;
          end
          continue;
        end

        // Counter prefixes allowed for this line view
        kc_low = counter_prefix_low(t, prefix[t]);
        if (kc_low < kc_min) kc_low = kc_min;
        kc_high = next_break < kc_max ? next_break : kc_max;
        if (kc_low > kc_high) continue;
        counter_breaks.delete();
        counter_breaks.push_back(kc_low);
        foreach (pending[t][i]) begin
          if (pending[t][i].seq > kc_low && pending[t][i].seq <= kc_high &&
              pending[t][i].counter_touched != 0)
            counter_breaks.push_back(pending[t][i].seq);
        end
        foreach (counter_breaks[ci]) begin
          predict_line(match_line, rec.req.thread, counter_breaks[ci], rec.last_value, rec.profile,
                       predicted, value);
          reason = predicted ? ReasonPredicted : ReasonLowConf;
          if (rec.cycle == explain_cycle)
            $display(
                "EXPLAIN port %0d line prefix %0d counter prefix %0d (window %0d..%0d): hist %03h count %0d counters %0d %0d %0d %0d -> %s",
                rec.port,
                prefix[t],
                counter_breaks[ci],
                kc_min,
                kc_max,
                match_line.hist[0],
                match_line.count,
                view_counter(
                    t, 0, match_line.hist[0], counter_breaks[ci]
                ),
                view_counter(
                    t, 1, match_line.hist[1], counter_breaks[ci]
                ),
                view_counter(
                    t, 2, match_line.hist[2], counter_breaks[ci]
                ),
                view_counter(
                    t, 3, match_line.hist[3], counter_breaks[ci]
                ),
                reason_name(
                    reason
                )
            );
          if (expected_text == "")
            expected_text = predicted ? $sformatf("predicted 0x%016x", value) : "low confidence";
          expected_latest = $sformatf(
              "line way %0d gen %0d count %0d hist %03h %03h %03h %03h, counters (prefix %0d, window %0d..%0d) %0d %0d %0d %0d, line prefix %0d of %0d..%0d",
              match_way,
              match_line.gen,
              match_line.count,
              match_line.hist[0],
              match_line.hist[1],
              match_line.hist[2],
              match_line.hist[3],
              counter_breaks[ci],
              kc_min,
              kc_max,
              view_counter(
                  t, 0, match_line.hist[0], counter_breaks[ci]
              ),
              view_counter(
                  t, 1, match_line.hist[1], counter_breaks[ci]
              ),
              view_counter(
                  t, 2, match_line.hist[2], counter_breaks[ci]
              ),
              view_counter(
                  t, 3, match_line.hist[3], counter_breaks[ci]
              ),
              prefix[t],
              kmin[t],
              kmax[t]
          );
          if (rsp.reason == reason && (!predicted || rsp.value == value)) begin
            hit = 1;
            hit_way = match_way[1:0];
            hit_gen = match_line.gen;
            line_floor[t] = prefix[t];
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  // Isolation: could this thread and domain have trained the value at this PC
  function bit value_isolated(tb_lookup_t rec, bit [63:0] value);
    return
        iso_values.exists(isolation_key(rec.req.thread, rec.req.domain, rec.set, rec.tag, value));
  endfunction

  function string taker_text(int state);
    if (state == -1) return "killed by a flush";
    if (state == -2) return "admitted";
    return reason_name(state);
  endfunction

  // Response check of one port
  function void check_response(int port, hlv_lookup_rsp_t rsp);
    int found;
    tb_lookup_t rec;
    bit hit;
    bit [1:0] hit_way;
    bit [3:0] hit_gen;
    string expected_text;
    bit accepted;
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
      sb.check(!rsp.valid, $sformatf(
               "port %0d: response valid with no live request three cycles earlier (rob_id 0x%0h)",
               port,
               rsp.rob_id
               ));
      if (found >= 0) inflight.delete(found);
      return;
    end
    rec = inflight[found];
    inflight.delete(found);
    t = rec.req.thread;
    stat_responses++;
    sb.checks++;
    if (!rsp.valid) begin
      sb.error($sformatf(
               "port %0d: no response to lookup of cycle %0d (thread %0d pc 0x%0h rob_id 0x%0h)",
               port,
               rec.cycle,
               t,
               rec.req.pc,
               rec.req.rob_id
               ));
      if (rec.admitted) used[t]--;
      return;
    end
    sb.check(rsp.rob_id == rec.req.rob_id, $sformatf(
             "port %0d: rob_id 0x%0h, expected 0x%0h", port, rsp.rob_id, rec.req.rob_id));
    sb.check(
        rsp.predicted == (rsp.reason == ReasonPredicted), $sformatf(
        "port %0d: predicted flag %0d with reason %s", port, rsp.predicted, reason_name(rsp.reason)
        ));
    sb.check(rsp.predicted || rsp.value == 0, $sformatf(
             "port %0d: value 0x%0h without prediction", port, rsp.value));
    sb.check(rsp.vpq_valid || rsp.vpq_idx == 0, $sformatf(
             "port %0d: vpq_idx %0d without entry", port, rsp.vpq_idx));
    stat_lookups[t]++;
    count(t, CntLookups);
    if (rsp.predicted) begin
      count(t, CntPredictions);
      stat_predictions[t]++;
    end
    if (rsp.reason != ReasonPredicted) count(t, CntRsnBase + int'(rsp.reason));

    // Lookup of a domain whose walk may have ended before it: the block may have admitted it
    if (!rec.admitted && rec.suppress_ambiguous && rec.base_reason == ReasonSuppressed &&
        rsp.vpq_valid && used[t] < VpqPerThreadTb) begin
      idx = rsp.vpq_idx;
      sb.check(rsp.reason inside {ReasonBankConflict, ReasonTagMiss}, $sformatf(
               "port %0d: lookup of cycle %0d (thread %0d domain %0d) after its walk: reason %s",
               port,
               rec.cycle,
               t,
               rec.req.domain,
               reason_name(
                   rsp.reason
               )
               ));
      sb.check(idx / VpqPerThreadTb == t && !vpq[idx].held && vpq[idx].free_from <= rec.cycle,
               $sformatf(
               "port %0d: vpq_idx %0d given in cycle %0d is not free", port, idx, rec.cycle));
      used[t]++;
      vpq[idx] = '{default: 0};
      vpq[idx].held = 1;
      vpq[idx].thread = rec.req.thread;
      vpq[idx].rob_id = rec.req.rob_id;
      vpq[idx].lookup_cycle = rec.cycle;
      vpq[idx].rsp_cycle = cycle;
      vpq[idx].outcome_known = 0;
      vpq[idx].domain = rec.req.domain;
      vpq[idx].set = rec.set;
      vpq[idx].tag = rec.tag;
      return;
    end

    // Outcomes that do not depend on the table
    if (!rec.admitted) begin
      accepted = rsp.reason == rec.base_reason;
      if (!accepted && rec.suppress_ambiguous && rec.base_reason == ReasonSuppressed)
        accepted = rsp.reason inside {ReasonNoVpq, ReasonBankConflict, ReasonTagMiss};
      sb.check(accepted, $sformatf(
               "port %0d: lookup of cycle %0d (thread %0d pc 0x%0h): reason %s, expected %s",
               port,
               rec.cycle,
               t,
               rec.req.pc,
               reason_name(
                   rsp.reason
               ),
               reason_name(
                   rec.base_reason
               )
               ));
      sb.check(!rsp.vpq_valid, $sformatf(
               "port %0d: VPQ entry given with reason %s", port, reason_name(rec.base_reason)));
      return;
    end

    // Admitted: the entry index must be free and in the thread's range
    if (!rsp.vpq_valid) begin
      sb.error($sformatf(
               "port %0d: lookup of cycle %0d (thread %0d pc 0x%0h) admitted but got no entry (reason %s)",
               port,
               rec.cycle,
               t,
               rec.req.pc,
               reason_name(
                   rsp.reason
               )
               ));
      used[t]--;
      return;
    end
    idx = rsp.vpq_idx;
    sb.check(idx / VpqPerThreadTb == t, $sformatf(
             "port %0d: vpq_idx %0d outside thread %0d's range", port, idx, t));
    sb.check(!vpq[idx].held && vpq[idx].free_from <= rec.cycle, $sformatf(
             "port %0d: vpq_idx %0d given in cycle %0d is not free (held %0d, free from %0d)",
             port,
             idx,
             rec.cycle,
             vpq[idx].held,
             vpq[idx].free_from
             ));
    hit = 0;
    hit_way = 0;
    hit_gen = 0;
    if (rec.conflict_exact) begin
      sb.check(rsp.reason == ReasonBankConflict, $sformatf(
               "port %0d: lookup of cycle %0d (thread %0d pc 0x%0h) lost its read port to port %0d (%s), reason %s",
               port,
               rec.cycle,
               t,
               rec.req.pc,
               rec.taker_port,
               taker_text(
                   rec.taker_state
               ),
               reason_name(
                   rsp.reason
               )
               ));
    end else if (rsp.reason == ReasonBankConflict) begin
      sb.check(rec.conflict_possible, $sformatf(
               "port %0d: lookup of cycle %0d (thread %0d pc 0x%0h bank %0d) got bank conflict with no urgent training or walk able to take its port",
               port,
               rec.cycle,
               t,
               rec.req.pc,
               pc_bank(
                   rec.req.pc
               )
               ));
      stat_conflicts_accepted++;
    end else if (!(rsp.reason inside {ReasonTagMiss, ReasonLowConf, ReasonPredicted})) begin
      sb.error($sformatf(
               "port %0d: admitted lookup of cycle %0d got reason %s",
               port,
               rec.cycle,
               reason_name(
                   rsp.reason
               )
               ));
    end else if (!exact[t] || set_ambiguous[rec.set] || rec.sharing_ambiguous) begin
      stat_loose_checks++;
      stat_loose_by_thread[t]++;
      if (rsp.predicted && !value_isolated(rec, rsp.value)) begin
        sb.isolation_errors++;
        sb.error($sformatf(
                 "ISOLATION port %0d: thread %0d domain %0d pc 0x%0h predicted 0x%016x, which it never trained",
                 port,
                 t,
                 rec.req.domain,
                 rec.req.pc,
                 rsp.value
                 ));
      end
    end else begin
      stat_exact_checks++;
      stat_exact_by_thread[t]++;
      expected_detail = "";
      expected_latest = "";
      if (!match_table_outcome(rec, rsp, hit, hit_way, hit_gen, expected_text)) begin
        string text;
        if (rsp.predicted && !value_isolated(rec, rsp.value)) sb.isolation_errors++;
        text = $sformatf(
            "port %0d: lookup of cycle %0d (thread %0d domain %0d pc 0x%0h set %0d tag 0x%0h): got %s%s, expected %s%s",
            port,
            rec.cycle,
            t,
            rec.req.domain,
            rec.req.pc,
            rec.set,
            rec.tag,
            reason_name(
                rsp.reason
            ),
            rsp.predicted ? $sformatf(
                " 0x%016x", rsp.value
            ) : "",
            expected_text == "" ? "?" : expected_text,
            (rsp.predicted && !value_isolated(
                rec, rsp.value
            )) ? " (ISOLATION: value never trained by this context)" : ""
        );
        if (expected_latest != "") text = {text, "; latest view: ", expected_latest};
        if (unsettled_drops[t].size() > 0 && (!rsp.predicted || value_isolated(rec, rsp.value)))
          held_errors[t].push_back($sformatf("cycle %0d: %s", cycle, text));
        else sb.error(text);
      end
    end

    // Record the outcome as the block gave it
    vpq[idx] = '{default: 0};
    vpq[idx].held = 1;
    vpq[idx].thread = rec.req.thread;
    vpq[idx].rob_id = rec.req.rob_id;
    vpq[idx].lookup_cycle = rec.cycle;
    vpq[idx].rsp_cycle = cycle;
    vpq[idx].predicted = rsp.predicted;
    vpq[idx].pred_value = rsp.value;
    vpq[idx].hit = hit;
    vpq[idx].way = hit_way;
    vpq[idx].gen = hit_gen;
    vpq[idx].outcome_known = exact[t];
    vpq[idx].domain = rec.req.domain;
    vpq[idx].set = rec.set;
    vpq[idx].tag = rec.tag;
  endfunction

  // Identical lookups of one cycle get one outcome
  function void check_groups(tb_outputs_t out);
    foreach (inflight[i]) begin
      bit leader_live;
      if (inflight[i].cycle != cycle - 3 || inflight[i].killed) continue;
      if (inflight[i].group_leader == inflight[i].port) continue;
      leader_live = 0;
      foreach (inflight[j])
      if (inflight[j].cycle == cycle - 3 && inflight[j].port == inflight[i].group_leader)
        leader_live = !inflight[j].killed;
      if (!leader_live) continue;
      begin
        hlv_lookup_rsp_t a;
        hlv_lookup_rsp_t b;
        a = out.rsp[inflight[i].group_leader];
        b = out.rsp[inflight[i].port];
        if (a.reason inside {ReasonTagMiss, ReasonLowConf, ReasonPredicted, ReasonBankConflict})
          sb.check(a.reason == b.reason && a.value == b.value, $sformatf(
                   "identical lookups on ports %0d and %0d of cycle %0d got %s and %s",
                   inflight[i].group_leader,
                   inflight[i].port,
                   cycle - 3,
                   reason_name(
                       a.reason
                   ),
                   reason_name(
                       b.reason
                   )
                   ));
      end
    end
  endfunction

  // Training update applied to the table in commit order
  function void apply_update(ref tb_update_t u);
    int s;
    int t;
    bit [3:0] allowed;
    int target;
    int own_lines;
    bit [3:0] candidates;
    int victim;
    tb_line_t line;
    bit any_match;
    bit match;
    int slots;
    int old_counter;
    int new_counter;
    bit [HistBits-1:0] old_hist;
    s = u.set;
    t = u.thread;
    allowed = allowed_ways(u.thread, u.sharing);
    target = -1;
    u.wrote_line = 0;
    u.counter_touched = '0;
    u.allocated = 0;
    if (u.hit) begin
      line = lines[s][u.way];
      if (allowed[u.way] && line.valid && line.gen == u.gen && line.owner == u.thread &&
          line.domain == u.domain && line.tag == u.tag)
        target = u.way;
      else begin
        u.status = UpdStale;
        count(t, CntDropStale);
        return;
      end
    end else begin
      for (int w = 0; w < NumWays; w++) begin
        line = lines[s][w];
        if (allowed[w] && line.valid && line.owner == u.thread && line.domain == u.domain &&
            line.tag == u.tag)
          target = w;
      end
    end

    if (target < 0) begin
      // Allocation
      own_lines = 0;
      for (int w = 0; w < NumWays; w++)
      if (lines[s][w].valid && lines[s][w].owner == u.thread) own_lines++;
      if (!u.sharing) candidates = allowed;
      else if (own_lines < u.cap) candidates = 4'b1111;
      else begin
        candidates = '0;
        for (int w = 0; w < NumWays; w++)
        candidates[w] = lines[s][w].valid && lines[s][w].owner == u.thread;
      end
      if (candidates == 0) begin
        u.status = UpdRefused;
        count(t, CntRefusals);
        return;
      end
      victim = -1;
      for (int w = 0; w < NumWays && victim < 0; w++)
      if (candidates[w] && !lines[s][w].valid) victim = w;
      if (victim < 0 && $countones(candidates) > 1 && set_nru_uncertain(s)) set_ambiguous[s] = 1;
      for (int w = 0; w < NumWays && victim < 0; w++) if (candidates[w] && !nru[s][w]) victim = w;
      for (int w = 0; w < NumWays && victim < 0; w++) if (candidates[w]) victim = w;
      u.line_before = lines[s][victim];
      if (lines[s][victim].valid) occupancy[lines[s][victim].owner]--;
      line = '0;
      line.valid = 1;
      line.owner = u.thread;
      line.domain = u.domain;
      line.tag = u.tag;
      line.gen = lines[s][victim].gen + 1;
      line.count = 1;
      line.value[0] = u.value;
      lines[s][victim] = line;
      occupancy[t]++;
      u.allocated = 1;
      u.wrote_line = 1;
      u.way_written = victim;
      u.line_after = line;
      u.status = UpdWritten;
      count(t, CntAllocations);
      count(t, CntTrained);
      touch_nru(s, victim, allowed);
      return;
    end

    // Update of an existing line
    line = lines[s][target];
    u.line_before = line;
    slots = u.last_value ? 1 : int'(line.count);
    any_match = 0;
    for (int i = 0; i < slots; i++) begin
      match = line.value[i] == u.value;
      old_hist = line.hist[i];
      old_counter = counters[t][i][old_hist];
      if (old_counter > counter_max(u.profile)) old_counter = counter_max(u.profile);
      if (match)
        new_counter = old_counter + 1 > counter_max(
            u.profile
        ) ? counter_max(
            u.profile
        ) : old_counter + 1;
      else new_counter = old_counter > penalty(u.profile) ? old_counter - penalty(u.profile) : 0;
      u.counter_touched[i] = 1;
      u.counter_index[i] = old_hist;
      u.counter_before[i] = counters[t][i][old_hist];
      counters[t][i][old_hist] = new_counter[CounterBits-1:0];
      line.hist[i] = {old_hist[HistBits-2:0], match};
      if (match) any_match = 1;
    end
    if (u.last_value) begin
      if (!any_match) begin
        line.value[0] = u.value;
        line.hist[0]  = '0;
      end
    end else if (!any_match) begin
      for (int i = NumSlots - 1; i > 0; i--) begin
        line.value[i] = line.value[i-1];
        line.hist[i]  = line.hist[i-1];
      end
      line.value[0] = u.value;
      line.hist[0]  = '0;
      if (line.count < 4) line.count = line.count + 1;
    end
    lines[s][target] = line;
    u.wrote_line = 1;
    u.way_written = target;
    u.line_after = line;
    u.status = UpdWritten;
    count(t, CntTrained);
    touch_nru(s, target, allowed);
  endfunction

  bit nru_uncertain[NumSets];

  function bit set_nru_uncertain(int s);
    return nru_uncertain[s];
  endfunction

  function void touch_nru(int s, int way, bit [3:0] allowed);
    bit all_set;
    nru[s][way] = 1;
    all_set = 1;
    for (int w = 0; w < NumWays; w++) if (allowed[w] && !nru[s][w]) all_set = 0;
    if (all_set) for (int w = 0; w < NumWays; w++) if (allowed[w] && w != way) nru[s][w] = 0;
  endfunction

  // Cross-thread updates of one set in shared mode can land in either order
  function void note_cross_thread_order(tb_update_t u);
    int other;
    if (!u.sharing) return;
    other = 1 - u.thread;
    foreach (pending[other][i]) begin
      if (pending[other][i].set == u.set && pending[other][i].status == UpdWritten &&
          pending[other][i].commit_cycle + WriteMax >= u.commit_cycle + WriteMin) begin
        if (u.allocated || pending[other][i].allocated) set_ambiguous[u.set] = 1;
        else nru_uncertain[u.set] = 1;
      end
    end
  endfunction

  // Training queue occupancy, fast and slow drain
  function void queue_step(bit init_busy);
    for (int t = 0; t < NumThreads; t++) begin
      for (int v = 0; v < 2; v++) begin
        tb_queue_item_t head;
        bit have_head;
        bit issue;
        bit urgent;
        bit from_fifo;
        have_head = 0;
        from_fifo = 0;
        if (sim_fifo[t][v].size() > 0) begin
          head = sim_fifo[t][v][0];
          have_head = 1;
          from_fifo = 1;
        end else if (sim_stage[t][v].size() > 0) begin
          head = sim_stage[t][v][0];
          have_head = 1;
        end
        issue = 0;
        if (have_head) begin
          if (head.seq != sim_head_seq[t][v]) begin
            sim_head_seq[t][v] = head.seq;
            sim_wait[t][v] = 0;
            sim_urgent_wait[t][v] = 0;
          end
          if (init_busy) issue = 0;
          else if (v == 0) issue = 1;
          else begin
            urgent = sim_wait[t][v] >= 9 || sim_fifo[t][v].size() >= 13;
            if (urgent) begin
              issue = !(sharing || walk_possible) || sim_urgent_wait[t][v] >= 3;
              sim_urgent_wait[t][v]++;
            end else begin
              issue = (lookup_ports[t] & port_needs(head.bank, t[0], sharing)) == 0 &&
                  !walk_possible;
              if (sharing && sim_fifo[1-t][v].size() + sim_stage[1-t][v].size() > 0) issue = 0;
            end
          end
          sim_wait[t][v]++;
          if (issue) begin
            if (from_fifo) void'(sim_fifo[t][v].pop_front());
            else void'(sim_stage[t][v].pop_front());
          end
        end
      end
    end
  endfunction

  // Earliest line write: issue from the cycle after commit, one issue per thread and cycle,
  // line written three cycles after issue
  function void set_earliest_write(ref tb_update_t u);
    longint issue;
    issue = u.commit_cycle + 1;
    if (issue < issue_floor[u.thread] + 1) issue = issue_floor[u.thread] + 1;
    u.earliest_write = issue + 3;
    if (u.status inside {UpdWritten, UpdStale, UpdRefused} && !u.maybe_dropped)
      issue_floor[u.thread] = issue;
  endfunction

  // One cycle of the issue rules for one thread: the oldest update issues when it is urgent,
  // when it takes the line of the update issued in the cycle before, when it shares a winning
  // lookup's reads, or when no lookup of its thread needs its read port
  function void spec_queue_step(int t, bit init_busy);
    tb_queue_item_t head;
    bit from_fifo;
    bit issue;
    if (sharing || walk_possible || init_busy) begin
      spec_valid[t] = 0;
    end else if (spec_fifo[t].size() == 0 && spec_stage[t].size() == 0) begin
      spec_valid[t] = 1;
    end
    if (spec_fifo[t].size() > 0) begin
      head = spec_fifo[t][0];
      from_fifo = 1;
    end else if (spec_stage[t].size() > 0) begin
      head = spec_stage[t][0];
      from_fifo = 0;
    end else return;
    if (head.seq != spec_head_seq[t]) begin
      spec_head_seq[t] = head.seq;
      spec_wait[t] = 0;
    end
    issue = !init_busy;
    if (issue && spec_wait[t] < 8 && spec_fifo[t].size() < 12) begin
      issue = (lookup_ports[t] & port_needs(head.bank, t[0], 0)) == 0;
      if (spec_last_issue_cycle[t] == cycle - 1 && spec_last_issue[t].set == head.set &&
          spec_last_issue[t].tag == head.tag && spec_last_issue[t].domain == head.domain)
        issue = 1;
      foreach (read_groups[i])
      if (read_groups[i] == {t[0], head.domain, head.set, head.tag}) issue = 1;
    end
    if (!issue) begin
      spec_wait[t]++;
      return;
    end
    spec_last_issue[t] = head;
    spec_last_issue_cycle[t] = cycle;
    if (from_fifo) void'(spec_fifo[t].pop_front());
    else void'(spec_stage[t].pop_front());
  endfunction

  // Updates entering the input stage in this cycle
  function void admit_arrivals(bit init_busy);
    bit dropped[2];
    bit spec_dropped;
    foreach (arrivals_now[i]) begin
      tb_queue_item_t item;
      item.seq = arrivals_now[i].seq;
      item.bank = arrivals_now[i].set[2:0];
      item.arrival = cycle;
      item.set = arrivals_now[i].set;
      item.tag = arrivals_now[i].tag;
      item.domain = arrivals_now[i].domain;
      for (int v = 0; v < 2; v++) sim_stage[arrivals_now[i].thread][v].push_back(item);
      spec_stage[arrivals_now[i].thread].push_back(item);
    end
    queue_step(init_busy);
    for (int t = 0; t < NumThreads; t++) spec_queue_step(t, init_busy);
    foreach (arrivals_now[i]) begin
      tb_update_t u;
      int t;
      u = arrivals_now[i];
      t = u.thread;

      // Take the mode of the update's earliest issue cycle
      u.last_value = last_value;
      u.profile = profile;
      u.sharing = sharing;
      u.cap = cap[t];
      for (int v = 0; v < 2; v++) begin
        dropped[v] = 0;
        foreach (sim_stage[t][v][j]) begin
          if (sim_stage[t][v][j].seq == u.seq) begin
            if (sim_fifo[t][v].size() < QueueDepth) sim_fifo[t][v].push_back(sim_stage[t][v][j]);
            else dropped[v] = 1;
          end
        end
      end
      spec_dropped = 0;
      foreach (spec_stage[t][j]) begin
        if (spec_stage[t][j].seq == u.seq) begin
          if (spec_fifo[t].size() < QueueDepth) spec_fifo[t].push_back(spec_stage[t][j]);
          else spec_dropped = 1;
        end
      end
      if (dropped[0]) begin
        u.status = UpdQueueFull;
        count(t, CntDropQueueFull);
        last_drop_event[t] = cycle;
      end else begin
        // Count a drop of the issue-rule drain as possible too. The slow drain is no upper bound
        // on occupancy, because after dropping an update that the rules keep it holds one fewer,
        // and its other head can issue in a cycle in which the rules make the head wait
        if (dropped[1] || (spec_valid[t] && spec_dropped)) begin
          u.maybe_dropped = 1;
          count_maybe(t, CntDropQueueFull);
          stat_maybe_drops[t]++;
          last_drop_event[t] = cycle;
          if (exact[t]) unsettled_drops[t].push_back(spec_valid[t] && spec_dropped);
        end
        if (u.maybe_dropped && spec_valid[t] && spec_dropped) begin
          // Guess dropped: the read of DROP_QUEUE_FULL confirms the guess or makes the thread loose
          u.status = UpdQueueFull;
        end else if (inval_mask[u.domain]) begin
          u.status = UpdSuppressed;
          if (cycle > inval_cycle[u.domain] + NumSets) begin
            // The walk may have ended, in which case the block trains this update
            count_maybe(t, CntDropSuppressed);
            if (exact[t])
              sb.note($sformatf(
                      "thread %0d: update of domain %0d after the earliest end of its walk: table checked loosely",
                      t,
                      u.domain
                      ));
            exact[t] = 0;
            training_counters_loose[t] = 1;
          end else count(t, CntDropSuppressed);
        end else begin
          apply_update(u);
          note_cross_thread_order(u);
        end
      end
      set_earliest_write(u);
      pending[t].push_back(u);
    end
    for (int t = 0; t < NumThreads; t++) begin
      for (int v = 0; v < 2; v++) sim_stage[t][v].delete();
      spec_stage[t].delete();
    end
    arrivals_now = arrivals_next;
    arrivals_next.delete();
  endfunction

  // Conflict with urgent training or a walk is possible for this lookup
  // An update of the bank that has waited 8 cycles, or any update of the bank while 12 or
  // more may be queued, that may not have been written yet
  function bit urgent_conflict_possible(int thread, bit [2:0] bank);
    int queued;
    if (walk_possible) return 1;
    queued = 0;
    foreach (pending[thread][i])
    if (pending[thread][i].seq > line_floor[thread] &&
          !(pending[thread][i].status inside {UpdQueueFull, UpdSuppressed}) &&
          pending[thread][i].commit_cycle + WriteMax >= cycle)
      queued++;
    if (queued >= 12) begin
      foreach (pending[thread][i])
      if (pending[thread][i].seq > line_floor[thread] && pending[thread][i].set[2:0] == bank &&
            pending[thread][i].commit_cycle + WriteMax >= cycle)
        return 1;
    end
    foreach (pending[thread][i]) begin
      if (pending[thread][i].seq <= line_floor[thread]) continue;
      if (pending[thread][i].status inside {UpdQueueFull, UpdSuppressed}) continue;
      if (pending[thread][i].set[2:0] == bank && pending[thread][i].commit_cycle + 9 <= cycle &&
          pending[thread][i].commit_cycle + WriteMax >= cycle)
        return 1;
    end
    return 0;
  endfunction

  // Lookup admission and read-port arbitration of one cycle
  function void admit_lookups(tb_inputs_t in, bit flush_valid[NumThreads],
                              bit [RobIdBits-1:0] flush_id[NumThreads], bit init_busy);
    tb_lookup_t rec;
    bit [15:0] taken[NumThreads];
    bit arbitrated[NumLookupPorts];
    bit leads[NumLookupPorts];
    bit lost[NumLookupPorts];
    int record[NumLookupPorts];
    int live_leader[NumLookupPorts];
    bit [8+TagBits-1:0] line_key[NumLookupPorts];
    int owner[NumThreads][16];
    int taker[NumLookupPorts];
    for (int t = 0; t < NumThreads; t++) begin
      taken[t] = '0;
      lookup_ports[t] = '0;
    end
    lookups_of_cycle.delete();
    read_groups.delete();
    for (int p = 0; p < NumLookupPorts; p++) begin
      hlv_lookup_req_t rq;
      int t;
      rq = in.lookup[p];
      record[p] = -1;
      arbitrated[p] = rq.valid && enable && !init_busy;
      if (!rq.valid) continue;
      t = rq.thread;
      if (flush_valid[t] && rob_squashed(rq.rob_id, flush_id[t])) continue;
      rec = '{base_reason: ReasonPredicted, default: 0};
      rec.cycle = cycle;
      rec.port = p;
      rec.req = rq;
      rec.set = pc_set(rq.pc);
      rec.tag = pc_tag(rq.pc);
      rec.last_value = last_value;
      rec.profile = profile;
      rec.sharing = sharing;
      rec.sharing_ambiguous = sharing_ambiguous;
      rec.group_leader = p;
      rec.has_base_reason = 1;
      if (!enable) rec.base_reason = ReasonOff;
      else if (init_busy) rec.base_reason = ReasonInit;
      else if (inval_mask[rq.domain]) begin
        rec.base_reason = ReasonSuppressed;
        rec.suppress_ambiguous = cycle > inval_cycle[rq.domain] + 256;
      end else if (used[t] >= VpqPerThreadTb) rec.base_reason = ReasonNoVpq;
      else begin
        rec.has_base_reason = 0;
        rec.admitted = 1;
        used[t]++;
      end
      inflight.push_back(rec);
      record[p] = inflight.size() - 1;
      lookups_of_cycle.push_back(inflight.size() - 1);
    end

    // Ports go to every request of an enabled block, also to one that is killed, suppressed or
    // refused an entry in this cycle, because the block assigns them before those checks
    for (int a = 0; a < NumLookupPorts; a++) begin
      hlv_lookup_req_t ra;
      bit [15:0] needs;
      int leader;
      leads[a] = 0;
      lost[a] = 0;
      live_leader[a] = -1;
      if (!arbitrated[a]) continue;
      ra = in.lookup[a];
      line_key[a] = {pc_set(ra.pc), pc_tag(ra.pc)};
      needs = port_needs(pc_bank(ra.pc), ra.thread, sharing);
      lookup_ports[ra.thread] |= needs;

      // Join the group of an identical lower request
      leader = -1;
      for (int b = 0; b < a && leader < 0; b++) begin
        if (arbitrated[b] && leads[b] && in.lookup[b].thread == ra.thread &&
            in.lookup[b].domain == ra.domain && line_key[b] == line_key[a])
          leader = b;
      end
      taker[a] = -1;
      if (leader >= 0) begin
        lost[a] = lost[leader];
        taker[a] = taker[leader];
        live_leader[a] = live_leader[leader];
      end else begin
        leads[a] = 1;
        if ((taken[ra.thread] & needs) != 0) begin
          lost[a] = 1;
          for (int h = 15; h >= 0; h--)
          if (needs[h] && taken[ra.thread][h]) taker[a] = owner[ra.thread][h];
        end else begin
          taken[ra.thread] |= needs;
          for (int h = 0; h < 16; h++) if (needs[h]) owner[ra.thread][h] = a;
          read_groups.push_back({ra.thread, ra.domain, line_key[a]});
        end
      end

      // Responses of a group are compared with its lowest admitted member
      if (record[a] < 0) continue;
      inflight[record[a]].conflict_exact = lost[a];
      if (lost[a]) begin
        inflight[record[a]].taker_port = taker[a];
        if (record[taker[a]] < 0) inflight[record[a]].taker_state = -1;
        else if (inflight[record[taker[a]]].admitted) inflight[record[a]].taker_state = -2;
        else inflight[record[a]].taker_state = int'(inflight[record[taker[a]]].base_reason);
      end
      if (!inflight[record[a]].admitted) continue;
      if (live_leader[a] < 0) live_leader[a] = a;
      inflight[record[a]].group_leader = live_leader[a];
      if (leader >= 0 && live_leader[leader] < 0) live_leader[leader] = a;
    end
  endfunction

  // Conflicts with training become known once the queues have stepped
  function void mark_possible_conflicts();
    foreach (lookups_of_cycle[a]) begin
      int ia;
      ia = lookups_of_cycle[a];
      if (inflight[ia].admitted && !inflight[ia].conflict_exact)
        inflight[ia].conflict_possible = urgent_conflict_possible(
            inflight[ia].req.thread, pc_bank(inflight[ia].req.pc)
        );
    end
  endfunction

  // Writebacks of one cycle
  function void process_writebacks(tb_inputs_t in, bit flush_valid[NumThreads],
                                   bit [RobIdBits-1:0] flush_id[NumThreads]);
    bit have[NumThreads];
    hlv_mispredict_t best[NumThreads];
    bit [ValueBits-1:0] first_value[VpqEntries];
    bit written_now[VpqEntries];
    for (int t = 0; t < NumThreads; t++) have[t] = 0;
    for (int i = 0; i < VpqEntries; i++) written_now[i] = 0;
    for (int p = 0; p < NumWbPorts; p++) begin
      hlv_wb_req_t wb;
      int t;
      bit pass;
      bit mispredict;
      wb = in.wb[p];
      if (!wb.valid) continue;
      t = wb.thread;
      if (flush_valid[t] && rob_squashed(wb.rob_id, flush_id[t])) continue;
      pass = vpq[wb.vpq_idx].held && vpq[wb.vpq_idx].thread == wb.thread &&
             vpq[wb.vpq_idx].rob_id == wb.rob_id && vpq[wb.vpq_idx].rsp_cycle <= cycle;
      mispredict = 0;
      if (pass) begin
        if (wb.consumed && vpq[wb.vpq_idx].predicted) begin
          mispredict = wb.value != vpq[wb.vpq_idx].pred_value;
          store_value(wb.vpq_idx, wb.value, written_now, first_value);
        end else if (wb.consumed) begin
          // Whether this case stores the value is not stated, so both are accepted
          count(t, CntDropProtocol);
          mispredict = 1;
          store_value(wb.vpq_idx, wb.value, written_now, first_value);
          vpq[wb.vpq_idx].wb_store_ambiguous = 1;
        end else begin
          store_value(wb.vpq_idx, wb.value, written_now, first_value);
        end
      end else begin
        count(t, CntDropProtocol);
        mispredict = wb.consumed;
      end
      if (mispredict) begin
        stat_mispredicts++;
        if (!have[t] || rob_older(wb.rob_id, best[t].rob_id)) begin
          have[t] = 1;
          best[t].valid = 1;
          best[t].rob_id = wb.rob_id;
          best[t].vpq_idx = wb.vpq_idx;
        end
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      mp_valid[t] = have[t];
      mp_expected[t] = have[t] ? best[t] : '0;
    end
  endfunction

  function void store_value(int idx, bit [63:0] value, ref bit written_now[VpqEntries],
                            ref bit [63:0] first_value[VpqEntries]);
    if (written_now[idx] && first_value[idx] != value) vpq[idx].wb_value_ambiguous = 1;
    else if (!written_now[idx]) vpq[idx].wb_value_ambiguous = 0;
    written_now[idx] = 1;
    first_value[idx] = value;
    vpq[idx].wb_store_ambiguous = 0;
    vpq[idx].wb_done = 1;
    vpq[idx].wb_cycle = cycle;
    vpq[idx].wb_value = value;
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
        if (e.wb_store_ambiguous) begin
          count_maybe(t, CntDropProtocol);
          count_maybe(t, CntCommitted);
          exact[t] = 0;
          training_counters_loose[t] = 1;
        end else count(t, CntCommitted);
        if (e.predicted) begin
          if (e.wb_value_ambiguous) begin
            count_maybe(t, CntCorrect);
            count_maybe(t, CntIncorrect);
            exact[t] = 0;
          end else if (e.wb_value == e.pred_value) count(t, CntCorrect);
          else count(t, CntIncorrect);
        end
        if (!e.outcome_known) begin
          exact[t] = 0;
          training_counters_loose[t] = 1;
        end
        u = '{status: UpdPending, default: 0};
        u.seq = next_seq[t]++;
        u.gseq = next_gseq++;
        u.commit_cycle = cycle;
        u.thread = cm.thread;
        u.domain = e.domain;
        u.set = e.set;
        u.tag = e.tag;
        u.hit = e.hit;
        u.way = e.way;
        u.gen = e.gen;
        u.value = e.wb_value;
        u.status = UpdPending;
        arrivals_next.push_back(u);
        iso_values[isolation_key(u.thread, u.domain, u.set, u.tag, u.value)] = 1;
        updates_pushed[t]++;
      end else begin
        count(t, CntDropProtocol);
      end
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
            rob_squashed(
                inflight[i].req.rob_id, flush_id[t]
            )) begin
          inflight[i].killed = 1;
          if (inflight[i].admitted) used[t]--;
        end
      end
    end
  endfunction

  // Updates that every later lookup sees leave the pending lists
  function void retire_pending();
    for (int t = 0; t < NumThreads; t++) begin
      while (pending[t].size() > 0 && pending[t][0].commit_cycle + WriteMax + 5 < cycle) begin
        retired_seq[t] = pending[t][0].seq;
        if (line_floor[t] < retired_seq[t]) line_floor[t] = retired_seq[t];
        void'(pending[t].pop_front());
      end
    end
  endfunction

  // Walk effects, applied once no lookup of the old mode is in flight
  function void apply_deferred_walks();
    if (deferred_inval != 0 && cycle >= deferred_inval_cycle + 3) begin
      for (int s = 0; s < NumSets; s++)
      for (int w = 0; w < NumWays; w++)
      if (lines[s][w].valid && deferred_inval[lines[s][w].domain]) begin
        occupancy[lines[s][w].owner]--;
        lines[s][w].valid = 0;
      end
      deferred_inval = '0;
    end
    if (deferred_partition && cycle >= partition_cycle + 3) begin
      for (int s = 0; s < NumSets; s++)
      for (int w = 0; w < NumWays; w++)
      if (lines[s][w].valid && lines[s][w].owner != (w >= 2)) begin
        occupancy[lines[s][w].owner]--;
        lines[s][w].valid = 0;
      end
      deferred_partition = 0;
    end
  endfunction

  function bit training_in_flight(longint since);
    for (int t = 0; t < NumThreads; t++)
    foreach (pending[t][i]) if (pending[t][i].commit_cycle + WriteMax >= since) return 1;
    return arrivals_now.size() > 0 || arrivals_next.size() > 0;
  endfunction

  function bit quiescent();
    return !training_in_flight(cycle) && !walk_possible && deferred_inval == 0 &&
        !deferred_partition;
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

  function void apb_access(tb_inputs_t in, tb_outputs_t out, output bit checked_read,
                           output bit [31:0] expected_data, output bit data_exact);
    bit writable;
    bit readable;
    bit mapped;
    bit error;
    int address;
    checked_read = 0;
    data_exact = 0;
    expected_data = 0;
    address = in.paddr;
    mapped = reg_mapped(address & ~3, writable, readable);
    error = !mapped || address[1:0] != 0 || (in.pwrite && !writable) || !in.pprot[0];
    sb.check(out.pslverr == error, $sformatf(
             "APB %s 0x%03h prot %0d: PSLVERR %0d, expected %0d",
             in.pwrite ? "write" : "read",
             address,
             in.pprot,
             out.pslverr,
             error
             ));
    if (error) return;
    if (in.pwrite) begin
      apb_write(address, in.pwdata, in.pstrb);
      return;
    end
    checked_read = 1;
    apb_read(address, out.prdata, expected_data, data_exact);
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
          inval_caught = 0;
          inval_undone = 0;
          if (!inval_mask[data[5:0]]) inval_in_flight(data[5:0]);
          inval_mask[data[5:0]] = 1;
          last_walk_command = cycle;
          inval_cycle[data[5:0]] = cycle;
          deferred_inval[data[5:0]] = 1;
          deferred_inval_cycle = cycle;
          walk_possible = 1;
        end
      end
      'h014: begin
        if (strobe[0] && data[0]) begin
          clear_counters();
          last_clear_cycle = cycle;
        end
      end
      default: ;
    endcase
  endfunction

  function void mode_write(bit [31:0] value);
    bit changed_training;
    changed_training = value[1] != ctrl_reg[1] || value[2] != ctrl_reg[2] ||
                       value[3] != ctrl_reg[3];
    if (changed_training && training_in_flight(cycle - 2)) begin
      sb.note("mode changed while training updates are in flight: table checked loosely");
      exact[0] = 0;
      exact[1] = 0;
    end
    ctrl_reg = value;
    enable = value[0];
    last_value = value[1];
    profile = value[2];
    if (!value[3] && sharing_requested) begin
      if (sharing_ambiguous && cycle < partition_cycle + NumSets) begin
        // Cancel the pending return: the partition walk cannot have ended yet, so the effective
        // mode is still partitioned and no walk starts
        sharing_ambiguous = 0;
      end else begin
        if (sharing_ambiguous) begin
          // The walk may have ended, so either the return was cancelled or a new walk starts
          sb.note(
              "partitioned write after the earliest end of the partition walk: table checked loosely");
          exact[0] = 0;
          exact[1] = 0;
        end else last_walk_command = cycle;
        sharing = 0;
        sharing_ambiguous = 0;
        walk_possible = 1;
        partition_walk_possible = 1;
        deferred_partition = 1;
        partition_cycle = cycle;
      end
    end else if (value[3] && !sharing_requested) begin
      if (partition_walk_possible) sharing_ambiguous = 1;
      else sharing = 1;
    end
    sharing_requested = value[3];
  endfunction

  // Updates of a domain already applied by the model that an INVAL write in this cycle stops.
  // An update that would write its line two cycles after the write or later is dropped, so one
  // whose earliest write is that late is undone when no newer update depends on it, and one whose
  // write window spans that cycle may land either way
  function void inval_in_flight(bit [DomainBits-1:0] domain);
    int order_thread[$];
    int order_index [$];
    bit placed;
    for (int t = 0; t < NumThreads; t++) begin
      foreach (pending[t][i]) begin
        if (pending[t][i].domain != domain || pending[t][i].status != UpdWritten ||
            pending[t][i].commit_cycle + WriteMax < cycle + 2)
          continue;
        placed = 0;
        foreach (order_thread[k]) begin
          if (pending[order_thread[k]][order_index[k]].gseq < pending[t][i].gseq) begin
            order_thread.insert(k, t);
            order_index.insert(k, i);
            placed = 1;
            break;
          end
        end
        if (!placed) begin
          order_thread.push_back(t);
          order_index.push_back(i);
        end
      end
    end

    // Newest first, so that an undone update no longer blocks the undo of an older one
    foreach (order_thread[k]) begin
      int t;
      int i;
      t = order_thread[k];
      i = order_index[k];
      inval_caught++;
      nru_uncertain[pending[t][i].set] = 1;
      if (pending[t][i].earliest_write >= cycle + 2 && !pending[t][i].maybe_dropped && undo_update(
              t, i
          )) begin
        pending[t][i].status = UpdSuppressed;
        inval_undone++;
        count(t, CntTrained, -1);
        if (pending[t][i].allocated) count(t, CntAllocations, -1);
        pending[t][i].allocated = 0;
        count(t, CntDropSuppressed);
        continue;
      end
      cnt_hi[t][CntDropSuppressed]++;
      cnt_lo[t][CntTrained]--;
      if (pending[t][i].allocated) cnt_lo[t][CntAllocations]--;
      if (pending[t][i].counter_touched != 0 && exact[t]) begin
        sb.note($sformatf(
                "INVAL %0d: an update of thread %0d may or may not train its counters: table checked loosely",
                domain,
                t
                ));
        exact[t] = 0;
      end
      if (pending[t][i].allocated && pending[t][i].line_before.valid &&
          pending[t][i].line_before.domain != domain)
        set_ambiguous[pending[t][i].set] = 1;
    end
  endfunction

  // Take an update back out of the table, unless a newer update wrote its line or its counters
  function bit undo_update(int t, int i);
    tb_update_t u;
    u = pending[t][i];
    for (int v = 0; v < NumThreads; v++) begin
      foreach (pending[v][j]) begin
        if (pending[v][j].gseq <= u.gseq || pending[v][j].status != UpdWritten) continue;
        if (u.wrote_line && pending[v][j].wrote_line && pending[v][j].set == u.set &&
            pending[v][j].way_written == u.way_written)
          return 0;
        if (v == t)
          for (int slot = 0; slot < NumSlots; slot++)
          if (u.counter_touched[slot] && pending[v][j].counter_touched[slot] &&
                pending[v][j].counter_index[slot] == u.counter_index[slot])
            return 0;
      end
    end
    if (u.wrote_line) begin
      lines[u.set][u.way_written] = u.line_before;
      if (u.allocated) begin
        occupancy[t]--;
        if (u.line_before.valid) occupancy[u.line_before.owner]++;
      end
    end
    for (int slot = 0; slot < NumSlots; slot++)
    if (u.counter_touched[slot]) counters[t][slot][u.counter_index[slot]] = u.counter_before[slot];
    pending[t][i].wrote_line = 0;
    pending[t][i].counter_touched = '0;
    return 1;
  endfunction

  function void clear_counters();
    counters_cleared = 1;
    for (int t = 0; t < NumThreads; t++) begin
      for (int i = 0; i < NumCounters; i++) begin
        cnt_lo[t][i] = 0;
        cnt_hi[t][i] = 0;
      end
      // Training events of updates in flight may land on either side of the clear
      foreach (pending[t][i]) begin
        if (pending[t][i].commit_cycle + WriteMax >= cycle) begin
          case (pending[t][i].status)
            UpdWritten: begin
              count_maybe(t, CntTrained);
              if (pending[t][i].allocated) count_maybe(t, CntAllocations);
            end
            UpdStale: count_maybe(t, CntDropStale);
            UpdRefused: count_maybe(t, CntRefusals);
            UpdSuppressed: count_maybe(t, CntDropSuppressed);
            default: ;
          endcase
        end
      end
    end
  endfunction

  function void apb_read(int address, bit [31:0] data, output bit [31:0] expected,
                         output bit exact_data);
    int thread;
    int index;
    longint lo;
    longint hi;
    expected   = 0;
    exact_data = 1;
    case (address)
      'h000: expected = 32'h484C5650;
      'h004: expected = ctrl_reg;
      'h008: expected = caps_reg;
      'h00C, 'h014: expected = 0;
      'h010: begin
        // Sweep ends after 128 ready cycles; one cycle either side is accepted
        if (ready_cycles < InitCycles - 1 || ready_cycles > InitCycles + 2) begin
          sb.check(data[0] == (ready_cycles <= InitCycles), $sformatf(
                   "STATUS.INIT_BUSY %0d in ready cycle %0d", data[0], ready_cycles));
        end
        if (!walk_possible && !sharing_ambiguous) begin
          sb.check(data[4:1] == {1'b0, sharing, 1'b0, 1'b0}, $sformatf(
                   "STATUS 0x%0h with no walk, sharing %0d", data, sharing));
        end else begin
          sb.check(cycle > last_walk_command + 256 || data[1] || data[2], $sformatf(
                   "STATUS 0x%0h: no walk busy or pending %0d cycles after a command",
                   data,
                   cycle - last_walk_command
                   ));
          if (data[2:1] == 0 && (deferred_inval == 0 && !deferred_partition)) begin
            walk_possible = 0;
            partition_walk_possible = 0;
            inval_mask = '0;
            if (sharing_ambiguous && data[3]) begin
              sharing = 1;
              sharing_ambiguous = 0;
            end
          end
        end
        sb.check(data[31:5] == 0, $sformatf("STATUS reserved bits 0x%0h", data));
        exact_data = 0;
      end
      'h020, 'h024, 'h028, 'h02C: begin
        if (walk_possible) exact_data = 0;
        else expected = 0;
      end
      'h030, 'h034: begin
        if (!quiescent()) exact_data = 0;
        else expected = occupancy[address=='h034];
      end
      default: begin
        thread = address >= 'h200;
        index  = (address - (thread ? 'h200 : 'h100)) / 8;
        if (address[2] == 0) begin
          // Counter values move while traffic runs, so a range over two cycles is accepted
          lo = cnt_prev2_lo[thread][index] - training_events_in_flight(thread, index);
          hi = cnt_hi[thread][index];
          if (training_counters_loose[thread] &&
              index inside {CntDropQueueFull, CntDropStale, CntAllocations, CntRefusals, CntTrained}) begin
            hi = 64'h7FFFFFFFFFFF;
            lo = (index == CntDropQueueFull) ? lo : 0;
          end
          sb.check(
              longint'(data) >= (lo & 32'hFFFFFFFF) && longint'(data) <= hi, $sformatf(
              "counter %0d of thread %0d: LO 0x%0h, expected %0d..%0d", index, thread, data, lo, hi
              ));
          if (index == CntDropQueueFull) settle_drops(thread, data);
          last_lo_read = address;
          last_lo_valid = 1;
          last_lo_high = (lo >> 32) == (hi >> 32) ? 16'(lo >> 32) : 16'hFFFF;
          exact_data = 0;
        end else begin
          if (last_lo_valid && last_lo_read == address - 4 && last_lo_high != 16'hFFFF)
            expected = {16'b0, last_lo_high};
          else exact_data = 0;
        end
      end
    endcase
    if (exact_data)
      sb.check(data == expected, $sformatf(
               "APB read 0x%03h: 0x%08h, expected 0x%08h", address, data, expected));
  endfunction

  // A read of DROP_QUEUE_FULL settles the possible drops when no drop can be near the read
  function void settle_drops(int thread, bit [31:0] data);
    longint certain;
    longint dropped;
    int possible;
    int guessed;
    possible = unsettled_drops[thread].size();
    if (possible == 0 || last_drop_event[thread] >= cycle - 4 || last_clear_cycle >= cycle - 4)
      return;
    guessed = 0;
    foreach (unsettled_drops[thread][i]) guessed += unsettled_drops[thread][i] != 0;
    certain = cnt_prev2_lo[thread][CntDropQueueFull];
    dropped = longint'(data) - (certain & 32'hFFFFFFFF);
    if (dropped == guessed) begin
      stat_drops_settled[thread] += possible;
      foreach (held_errors[thread][i]) sb.error(held_errors[thread][i]);
    end else begin
      sb.note($sformatf(
              "thread %0d: DROP_QUEUE_FULL shows %0d of %0d possible drops happened, %0d were guessed; thread %0d's table is checked loosely from here",
              thread,
              dropped,
              possible,
              guessed,
              thread
              ));
      exact[thread] = 0;
      training_counters_loose[thread] = 1;
    end
    if (dropped >= 0 && dropped <= possible) begin
      cnt_lo[thread][CntDropQueueFull] += dropped;
      cnt_prev_lo[thread][CntDropQueueFull] += dropped;
      cnt_hi[thread][CntDropQueueFull] -= possible - dropped;
    end
    foreach (pending[thread][i]) pending[thread][i].maybe_dropped = 0;
    unsettled_drops[thread].delete();
    held_errors[thread].delete();
  endfunction

  // Training events the model counted that the block may still have to count
  function longint training_events_in_flight(int thread, int index);
    longint result;
    result = 0;
    foreach (pending[thread][i]) begin
      if (pending[thread][i].commit_cycle + WriteMax < cycle) continue;
      case (index)
        CntTrained: result += pending[thread][i].status == UpdWritten;
        CntAllocations: result += pending[thread][i].allocated;
        CntDropStale: result += pending[thread][i].status == UpdStale;
        CntRefusals: result += pending[thread][i].status == UpdRefused;
        CntDropSuppressed: result += pending[thread][i].status == UpdSuppressed;
        default: ;
      endcase
    end
    return result;
  endfunction

  // Counter value at the end of a test
  function void counter_range(int thread, int index, output longint lo, output longint hi);
    lo = cnt_lo[thread][index] - training_events_in_flight(thread, index);
    hi = cnt_hi[thread][index];
    if (training_counters_loose[thread] &&
        index inside {CntDropQueueFull, CntDropStale, CntAllocations, CntRefusals, CntTrained}) begin
      hi = 64'h7FFFFFFFFFFF;
      if (index != CntDropQueueFull) lo = 0;
    end
  endfunction

  // One clock cycle at the ports
  function void step(tb_inputs_t in, tb_outputs_t out);
    bit flush_valid[NumThreads];
    bit [RobIdBits-1:0] flush_id[NumThreads];
    bit free_now[VpqEntries];
    bit init_busy;
    bit expected_ready;
    bit checked_read;
    bit [31:0] expected_data;
    bit data_exact;
    sb.cycle = cycle;
    if (!in.rst_n) begin
      sb.check(!out.ready, "ready_o high while rst_ni is low");
      for (int p = 0; p < NumLookupPorts; p++)
      sb.check(!out.rsp[p].valid, $sformatf("port %0d: response valid during reset", p));
      for (int t = 0; t < NumThreads; t++)
      sb.check(!out.mispredict[t].valid, $sformatf("thread %0d: mispredict during reset", t));
      if (prev_rst_n) do_reset();
      prev_rst_n = 0;
      ready_now  = 0;
      cycle++;
      return;
    end
    expected_ready = prev_rst_n;
    prev_rst_n = 1;
    sb.check(out.ready == expected_ready, $sformatf(
             "ready_o %0d, expected %0d", out.ready, expected_ready));
    ready_now = out.ready;
    if (!out.ready) begin
      for (int p = 0; p < NumLookupPorts; p++)
      sb.check(!out.rsp[p].valid, $sformatf("port %0d: response valid while not ready", p));
      for (int t = 0; t < NumThreads; t++)
      sb.check(!out.mispredict[t].valid, $sformatf("thread %0d: mispredict while not ready", t));
      cycle++;
      return;
    end
    ready_cycles++;
    init_busy = ready_cycles <= InitCycles;
    for (int t = 0; t < NumThreads; t++)
    for (int i = 0; i < NumCounters; i++) begin
      cnt_prev2_lo[t][i] = cnt_prev_lo[t][i];
      cnt_prev_lo[t][i]  = cnt_lo[t][i];
      cnt_prev_hi[t][i]  = cnt_hi[t][i];
    end

    // Responses and reports due in this cycle
    retire_pending();
    check_groups(out);
    for (int p = 0; p < NumLookupPorts; p++) check_response(p, out.rsp[p]);
    for (int t = 0; t < NumThreads; t++) begin
      sb.check(
          out.mispredict[t].valid == mp_valid[t] &&
               (!mp_valid[t] || (out.mispredict[t].rob_id == mp_expected[t].rob_id &&
                                 out.mispredict[t].vpq_idx == mp_expected[t].vpq_idx)),
          $sformatf(
          "thread %0d: mispredict report valid %0d rob_id 0x%0h idx %0d, expected valid %0d rob_id 0x%0h idx %0d",
          t,
          out.mispredict[t].valid,
          out.mispredict[t].rob_id,
          out.mispredict[t].vpq_idx,
          mp_valid[t],
          mp_expected[t].rob_id,
          mp_expected[t].vpq_idx
          ));
    end

    // Transfers of this cycle
    for (int t = 0; t < NumThreads; t++) begin
      flush_valid[t] = in.flush[t].valid;
      flush_id[t] = in.flush[t].rob_id;
    end
    for (int i = 0; i < VpqEntries; i++) free_now[i] = 0;
    process_writebacks(in, flush_valid, flush_id);
    process_commits(in, flush_valid, flush_id, free_now);
    admit_lookups(in, flush_valid, flush_id, init_busy);
    admit_arrivals(init_busy);
    mark_possible_conflicts();
    if (in.psel && in.penable) begin
      sb.check(out.pready == out.ready, "PREADY differs from ready_o");
      apb_access(in, out, checked_read, expected_data, data_exact);
    end
    process_flushes(flush_valid, flush_id, free_now);
    for (int i = 0; i < VpqEntries; i++) begin
      if (free_now[i]) begin
        if (vpq[i].held) used[vpq[i].thread]--;
        vpq[i].held = 0;
        vpq[i].free_from = cycle + 1;
      end
    end
    apply_deferred_walks();
    cycle++;
  endfunction
endclass
