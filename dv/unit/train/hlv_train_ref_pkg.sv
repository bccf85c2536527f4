// Training reference model

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package hlv_train_ref_pkg;
  import hlv_pkg::*;

  localparam int unsigned RefSets = 256;
  localparam int unsigned RefCounters = 1 << HistBits;
  localparam int unsigned HeldBatches = 2;

  // Outcome of one update
  typedef enum int unsigned {
    OutcomeNone,
    OutcomeWritten,
    OutcomeAllocated,
    OutcomeStale,
    OutcomeRefused,
    OutcomeSuppressed
  } ref_outcome_e;

  // Event totals of one thread
  typedef struct {
    int unsigned queue_full;
    int unsigned stale;
    int unsigned suppressed;
    int unsigned allocation;
    int unsigned refusal;
    int unsigned written;
  } ref_events_t;

  // Counter row written by one slot of an update
  typedef struct {
    bit valid;
    int unsigned row;
    hlv_counter_row_t data;
  } ref_counter_write_t;

  // Update issued by one thread lane
  typedef struct {
    bit valid;
    hlv_train_entry_t entry;
    hlv_mode_t mode;
  } ref_update_t;

  // Decision of one update
  typedef struct {
    ref_outcome_e outcome;
    int way;
    bit victim;
    bit write;
    bit allocate;
    ref_counter_write_t counters[NumSlots];
  } ref_result_t;

  // Victim chosen by a thread in one issue cycle
  typedef struct {
    bit valid;
    int unsigned set;
    int unsigned way;
  } ref_victim_t;

  class hlv_train_ref;
    // Per-thread copies of the meta and value words
    hlv_meta_t meta[NumThreads][RefSets][NumWays];
    hlv_values_t values[NumThreads][RefSets][NumWays];
    bit filled[NumThreads][RefSets][NumWays];
    // Line flops and NRU bits
    bit valid[RefSets][NumWays];
    bit owner[RefSets][NumWays];
    bit nru[RefSets][NumWays];
    bit [CounterBits-1:0] counter[NumThreads][NumSlots][RefCounters];
    ref_events_t events[NumThreads];
    bit favourite;
    ref_victim_t held[NumThreads][HeldBatches];
    int unsigned multiple_matches;
    int unsigned same_cycle_pairs;
    int unsigned held_exclusions;
    int unsigned partition_clears;

    function new();
      clear();
    endfunction

    // Clear everything, as after reset and the initialization sweep
    function void clear();
      for (int set = 0; set < RefSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          for (int thread = 0; thread < NumThreads; thread++) begin
            meta[thread][set][way]   = '0;
            values[thread][set][way] = '0;
            filled[thread][set][way] = 1'b0;
          end
          valid[set][way] = 1'b0;
          owner[set][way] = 1'b0;
          nru[set][way]   = 1'b0;
        end
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          for (int index = 0; index < RefCounters; index++) begin
            counter[thread][slot][index] = '0;
          end
        end
        events[thread] = '{default: 0};
        for (int batch = 0; batch < HeldBatches; batch++) held[thread][batch] = '{default: 0};
      end
      favourite = 1'b0;
      multiple_matches = 0;
      same_cycle_pairs = 0;
      held_exclusions = 0;
      partition_clears = 0;
    endfunction

    static function bit [NumWays-1:0] allowed_ways(bit thread, hlv_sharing_e sharing);
      if (sharing == SharingShared) return 4'b1111;
      return thread ? 4'b1100 : 4'b0011;
    endfunction

    static function int unsigned counter_max(hlv_profile_e profile);
      return (profile == ProfileFiveBit) ? 31 : 15;
    endfunction

    static function int unsigned counter_penalty(hlv_profile_e profile);
      return (profile == ProfileFiveBit) ? 16 : 3;
    endfunction

    function bit owns(bit thread, int unsigned set, int unsigned way);
      return valid[set][way] && owner[set][way] == thread;
    endfunction

    function int unsigned occupancy(bit thread);
      int unsigned count;
      count = 0;
      for (int set = 0; set < RefSets; set++) begin
        for (int way = 0; way < NumWays; way++) if (owns(thread, set, way)) count++;
      end
      return count;
    endfunction

    // Pack one counter row as the arrays hold it
    function hlv_counter_row_t counter_row(bit thread, int unsigned slot, int unsigned row);
      hlv_counter_row_t data;
      for (int k = 0; k < CountersPerRow; k++) begin
        data[k*CounterBits+:CounterBits] = counter[thread][slot][row*CountersPerRow+k];
      end
      return data;
    endfunction

    // Find the line of an update among the allowed ways
    function int find_line(bit thread, hlv_train_entry_t entry, bit [NumWays-1:0] allowed);
      int found;
      found = -1;
      for (int way = 0; way < NumWays; way++) begin
        hlv_meta_t line;
        line = meta[thread][entry.set][way];
        if (allowed[way] && owns(
                thread, entry.set, way
            ) && line.domain == entry.domain && line.tag == entry.tag) begin
          if (found < 0) found = way;
          else multiple_matches++;
        end
      end
      return found;
    endfunction

    // Mark a way trained and keep one allowed way clear
    function void touch(int unsigned set, int unsigned way, bit [NumWays-1:0] allowed);
      bit all_set;
      nru[set][way] = 1'b1;
      all_set = 1'b1;
      for (int other = 0; other < NumWays; other++) begin
        if (allowed[other] && !nru[set][other]) all_set = 1'b0;
      end
      if (all_set) begin
        for (int other = 0; other < NumWays; other++) begin
          if (allowed[other] && other != way) nru[set][other] = 1'b0;
        end
      end
    endfunction

    // Candidate ways before held victims are removed
    function bit [NumWays-1:0] candidates(bit thread, int unsigned set, hlv_mode_t mode);
      bit [NumWays-1:0] ways;
      int unsigned held_lines;
      held_lines = 0;
      for (int way = 0; way < NumWays; way++) if (owns(thread, set, way)) held_lines++;
      if (mode.sharing == SharingPartitioned) return allowed_ways(thread, SharingPartitioned);
      if (held_lines < mode.cap[thread]) return 4'b1111;
      ways = '0;
      for (int way = 0; way < NumWays; way++) ways[way] = owns(thread, set, way);
      return ways;
    endfunction

    // Victim among the candidates, or -1 when none is left
    function int pick_victim(int unsigned set, bit [NumWays-1:0] ways);
      for (int way = 0; way < NumWays; way++) if (ways[way] && !valid[set][way]) return way;
      for (int way = 0; way < NumWays; way++) if (ways[way] && !nru[set][way]) return way;
      for (int way = 0; way < NumWays; way++) if (ways[way]) return way;
      return -1;
    endfunction

    // Ways that the other thread chose in the two previous issue cycles
    function bit [NumWays-1:0] held_by_other(bit thread, int unsigned set);
      bit [NumWays-1:0] ways;
      ways = '0;
      for (int batch = 0; batch < HeldBatches; batch++) begin
        ref_victim_t victim;
        victim = held[!thread][batch];
        if (victim.valid && victim.set == set) ways[victim.way] = 1'b1;
      end
      return ways;
    endfunction

    // Train an existing line of the own copy
    function void train_line(bit thread, hlv_train_entry_t entry, hlv_mode_t mode, int way,
                             ref ref_counter_write_t writes[NumSlots]);
      hlv_meta_t line;
      hlv_values_t line_values;
      int unsigned count;
      int unsigned maximum;
      int unsigned penalty;
      bit [NumSlots-1:0] compared;
      bit [NumSlots-1:0] matched;
      bit [HistBits-1:0] shifted[NumSlots];

      line = meta[thread][entry.set][way];
      line_values = values[thread][entry.set][way];
      count = line.count_m1 + 1;
      maximum = counter_max(mode.profile);
      penalty = counter_penalty(mode.profile);
      for (int slot = 0; slot < NumSlots; slot++) begin
        compared[slot] = (slot < count) && (!mode.last_value || slot == 0);
        matched[slot]  = compared[slot] && (line_values[slot] == entry.value);
      end

      // Train compared slots
      for (int slot = 0; slot < NumSlots; slot++) begin
        int unsigned old_hist;
        int unsigned value;
        shifted[slot] = line.hist[slot];
        if (!compared[slot]) continue;
        old_hist = line.hist[slot];
        value = counter[thread][slot][old_hist];
        if (value > maximum) value = maximum;
        if (matched[slot]) value = (value + 1 > maximum) ? maximum : value + 1;
        else value = (value > penalty) ? value - penalty : 0;
        counter[thread][slot][old_hist] = value[CounterBits-1:0];
        shifted[slot] = {line.hist[slot][HistBits-2:0], matched[slot]};
        writes[slot].valid = 1'b1;
        writes[slot].row = old_hist / CountersPerRow;
      end

      // Insert the value
      if (mode.last_value) begin
        for (int slot = 0; slot < NumSlots; slot++) line.hist[slot] = shifted[slot];
        if (!matched[0]) begin
          line_values[0] = entry.value;
          line.hist[0]   = '0;
        end
      end else if (matched == '0) begin
        for (int slot = NumSlots - 1; slot > 0; slot--) begin
          line_values[slot] = line_values[slot-1];
          line.hist[slot]   = shifted[slot-1];
        end
        line_values[0] = entry.value;
        line.hist[0]   = '0;
        if (count < NumSlots) line.count_m1 = count;
      end else begin
        for (int slot = 0; slot < NumSlots; slot++) line.hist[slot] = shifted[slot];
      end
      meta[thread][entry.set][way]   = line;
      values[thread][entry.set][way] = line_values;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (writes[slot].valid) writes[slot].data = counter_row(thread, slot, writes[slot].row);
      end
    endfunction

    // Write a new line into the own copy
    function void write_new_line(bit thread, hlv_train_entry_t entry, int way);
      hlv_meta_t   line;
      hlv_values_t line_values;
      line = meta[thread][entry.set][way];
      line.domain = entry.domain;
      line.tag = entry.tag;
      line.gen = line.gen + 1'b1;
      line.count_m1 = '0;
      line.hist = '0;
      meta[thread][entry.set][way] = line;
      line_values = values[thread][entry.set][way];
      line_values[0] = entry.value;
      values[thread][entry.set][way] = line_values;
      filled[thread][entry.set][way] = 1'b1;
    endfunction

    // Apply the operations issued in one cycle. Every decision reads the state left by the
    // earlier cycles, then the writes, touches and flop changes of the cycle are applied
    // together. suppress is the mask in the cycle of the updates' stage 2.
    function void apply_cycle(
        ref_update_t updates[NumThreads], bit walk_valid, int unsigned walk_set,
        bit [NumDomains-1:0] walk_domains, bit [NumDomains-1:0] suppress,
        output ref_result_t results[NumThreads], output bit [NumWays-1:0] walk_clear);
      bit asks[NumThreads];
      bit [NumWays-1:0] ways[NumThreads];
      ref_victim_t chosen[NumThreads];
      bit pair;

      for (int thread = 0; thread < NumThreads; thread++) begin
        results[thread].outcome = OutcomeNone;
        results[thread].way = -1;
        results[thread].victim = 1'b0;
        results[thread].write = 1'b0;
        results[thread].allocate = 1'b0;
        for (int slot = 0; slot < NumSlots; slot++) results[thread].counters[slot] = '{default: 0};
        asks[thread]   = 1'b0;
        chosen[thread] = '{default: 0};
      end

      // Walk clears from the state before this cycle
      walk_clear = '0;
      if (walk_valid) begin
        for (int way = 0; way < NumWays; way++) begin
          if (valid[walk_set][way] && walk_domains[meta[owner[walk_set][way]][walk_set][way].domain])
            walk_clear[way] = 1'b1;
        end
      end

      // Resolve the target lines
      for (int thread = 0; thread < NumThreads; thread++) begin
        hlv_train_entry_t entry;
        bit [NumWays-1:0] allowed;
        if (!updates[thread].valid) continue;
        entry   = updates[thread].entry;
        allowed = allowed_ways(thread, updates[thread].mode.sharing);
        if (entry.hit) begin
          hlv_meta_t line;
          line = meta[thread][entry.set][entry.way];
          if (allowed[entry.way] && owns(
                  thread, entry.set, entry.way
              ) && line.gen == entry.gen && line.domain == entry.domain &&
                  line.tag == entry.tag) begin
            results[thread].way = entry.way;
          end else begin
            results[thread].outcome = OutcomeStale;
          end
        end else begin
          results[thread].way = find_line(thread, entry, allowed);
          asks[thread] = results[thread].way < 0;
        end
        if (asks[thread]) begin
          ways[thread] = candidates(thread, entry.set, updates[thread].mode);
          if ((ways[thread] & held_by_other(thread, entry.set)) != '0) held_exclusions++;
          ways[thread] &= ~held_by_other(thread, entry.set);
        end
      end

      // Victims, the favourite first when both ask in one set
      pair = asks[0] && asks[1] && updates[0].entry.set == updates[1].entry.set;
      for (int order = 0; order < NumThreads; order++) begin
        bit thread;
        int victim;
        thread = pair ? (order == 0 ? favourite : !favourite) : order[0];
        if (!asks[thread]) continue;
        if (pair && order == 1 && chosen[!thread].valid) ways[thread][chosen[!thread].way] = 1'b0;
        victim = pick_victim(updates[thread].entry.set, ways[thread]);
        if (victim < 0) begin
          results[thread].outcome = OutcomeRefused;
        end else begin
          results[thread].way = victim;
          results[thread].victim = 1'b1;
          chosen[thread] = '{valid: 1'b1, set: updates[thread].entry.set, way: victim};
        end
      end
      if (pair) begin
        favourite = !favourite;
        same_cycle_pairs++;
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        held[thread][1] = held[thread][0];
        held[thread][0] = chosen[thread];
      end

      // Touches, thread 0 first, also for updates that are then suppressed
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (!updates[thread].valid || results[thread].outcome != OutcomeNone) continue;
        touch(updates[thread].entry.set, results[thread].way, allowed_ways(
              thread, updates[thread].mode.sharing));
      end

      // Suppression at stage 2, then the writes into each thread's own copy
      for (int thread = 0; thread < NumThreads; thread++) begin
        hlv_train_entry_t entry;
        entry = updates[thread].entry;
        if (!updates[thread].valid) continue;
        if (results[thread].outcome == OutcomeStale) begin
          events[thread].stale++;
          continue;
        end
        if (results[thread].outcome == OutcomeRefused) begin
          events[thread].refusal++;
          continue;
        end
        if (suppress[entry.domain]) begin
          results[thread].outcome = OutcomeSuppressed;
          events[thread].suppressed++;
          continue;
        end
        results[thread].write = 1'b1;
        events[thread].written++;
        if (results[thread].victim) begin
          write_new_line(thread, entry, results[thread].way);
          results[thread].outcome  = OutcomeAllocated;
          results[thread].allocate = 1'b1;
          events[thread].allocation++;
        end else begin
          train_line(thread, entry, updates[thread].mode, results[thread].way,
                     results[thread].counters);
          results[thread].outcome = OutcomeWritten;
        end
      end

      // Flop changes: walk clears, then allocations
      if (walk_valid) begin
        for (int way = 0; way < NumWays; way++) if (walk_clear[way]) valid[walk_set][way] = 1'b0;
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (!results[thread].allocate) continue;
        valid[updates[thread].entry.set][results[thread].way] = 1'b1;
        owner[updates[thread].entry.set][results[thread].way] = thread;
      end
    endfunction

    // Clear every line outside its owner's half
    function void partition_clear();
      partition_clears++;
      for (int set = 0; set < RefSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          if (valid[set][way] && owner[set][way] != way / 2) valid[set][way] = 1'b0;
        end
      end
    endfunction

    // Lookup as the lookup pipeline would see the table now
    function bit lookup(bit thread, hlv_sharing_e sharing, bit [DomainBits-1:0] domain,
                        int unsigned set, bit [TagBits-1:0] tag, output int unsigned way,
                        output bit [GenBits-1:0] gen);
      bit [NumWays-1:0] allowed;
      allowed = allowed_ways(thread, sharing);
      way = 0;
      gen = '0;
      for (int candidate = 0; candidate < NumWays; candidate++) begin
        hlv_meta_t line;
        line = meta[thread][set][candidate];
        if (allowed[candidate] && owns(
                thread, set, candidate
            ) && line.domain == domain && line.tag == tag) begin
          way = candidate;
          gen = line.gen;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage
