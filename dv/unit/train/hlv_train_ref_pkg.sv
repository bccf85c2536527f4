// Training reference model

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package hlv_train_ref_pkg;
  import hlv_pkg::*;

  localparam int unsigned RefSets = 256;
  localparam int unsigned RefCounters = 1 << HistBits;

  // Outcome of one update
  typedef enum int unsigned {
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

  class hlv_train_ref;
    hlv_meta_t meta[RefSets][NumWays];
    hlv_values_t values[RefSets][NumWays];
    bit [CounterBits-1:0] counter[NumThreads][NumSlots][RefCounters];
    bit nru[RefSets][NumWays];
    ref_events_t events[NumThreads];
    int unsigned occupancy[NumThreads];
    int unsigned multiple_matches;
    // Stale or refused updates that were also suppressed, counted either way
    int unsigned ambiguous_stale[NumThreads];
    int unsigned ambiguous_refusal[NumThreads];

    function new();
      clear();
    endfunction

    // Clear everything, as after reset and the initialization sweep
    function void clear();
      for (int set = 0; set < RefSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          meta[set][way] = '0;
          values[set][way] = '0;
          nru[set][way] = 1'b0;
        end
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          for (int index = 0; index < RefCounters; index++) begin
            counter[thread][slot][index] = '0;
          end
        end
        events[thread] = '{default: 0};
        occupancy[thread] = 0;
        ambiguous_stale[thread] = 0;
        ambiguous_refusal[thread] = 0;
      end
      multiple_matches = 0;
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
        line = meta[entry.set][way];
        if (allowed[way] && line.valid && line.owner == thread && line.domain == entry.domain &&
            line.tag == entry.tag) begin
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

    // Choose a victim, or -1 when the allocation is refused
    function int choose_victim(bit thread, int unsigned set, hlv_mode_t mode);
      bit [NumWays-1:0] candidates;
      int unsigned held;
      held = 0;
      for (int way = 0; way < NumWays; way++) begin
        if (meta[set][way].valid && meta[set][way].owner == thread) held++;
      end
      if (mode.sharing == SharingPartitioned) begin
        candidates = allowed_ways(thread, SharingPartitioned);
      end else if (held < mode.cap[thread]) begin
        candidates = 4'b1111;
      end else begin
        candidates = '0;
        for (int way = 0; way < NumWays; way++) begin
          candidates[way] = meta[set][way].valid && meta[set][way].owner == thread;
        end
      end
      if (candidates == '0) return -1;
      for (int way = 0; way < NumWays; way++) begin
        if (candidates[way] && !meta[set][way].valid) return way;
      end
      for (int way = 0; way < NumWays; way++) begin
        if (candidates[way] && !nru[set][way]) return way;
      end
      for (int way = 0; way < NumWays; way++) begin
        if (candidates[way]) return way;
      end
      return -1;
    endfunction

    // Apply one update in issue order
    function ref_outcome_e apply_update(bit thread, hlv_train_entry_t entry, hlv_mode_t mode,
                                        bit suppressed,
                                        output ref_counter_write_t writes[NumSlots]);
      bit [NumWays-1:0] allowed;
      int way;
      hlv_meta_t line;
      hlv_values_t line_values;
      int unsigned count;
      int unsigned maximum;
      int unsigned penalty;
      bit [NumSlots-1:0] compared;
      bit [NumSlots-1:0] matched;
      bit [HistBits-1:0] shifted[NumSlots];

      for (int slot = 0; slot < NumSlots; slot++) writes[slot] = '{default: 0};
      allowed = allowed_ways(thread, mode.sharing);

      // Resolve the target line
      if (entry.hit) begin
        way  = entry.way;
        line = meta[entry.set][way];
        if (!(allowed[way] && line.valid && line.gen == entry.gen && line.owner == thread &&
              line.domain == entry.domain && line.tag == entry.tag)) begin
          events[thread].stale++;
          if (suppressed) ambiguous_stale[thread]++;
          return OutcomeStale;
        end
      end else begin
        way = find_line(thread, entry, allowed);
      end

      // Allocate a new line
      if (way < 0) begin
        way = choose_victim(thread, entry.set, mode);
        if (way < 0) begin
          events[thread].refusal++;
          if (suppressed) ambiguous_refusal[thread]++;
          return OutcomeRefused;
        end
        touch(entry.set, way, allowed);
        if (suppressed) begin
          events[thread].suppressed++;
          return OutcomeSuppressed;
        end
        line = meta[entry.set][way];
        if (line.valid) occupancy[line.owner]--;
        occupancy[thread]++;
        line.valid = 1'b1;
        line.owner = thread;
        line.domain = entry.domain;
        line.tag = entry.tag;
        line.gen = line.gen + 1'b1;
        line.count_m1 = '0;
        line.hist = '0;
        meta[entry.set][way] = line;
        line_values = values[entry.set][way];
        line_values[0] = entry.value;
        values[entry.set][way] = line_values;
        events[thread].allocation++;
        events[thread].written++;
        return OutcomeAllocated;
      end

      // Update an existing line
      touch(entry.set, way, allowed);
      if (suppressed) begin
        events[thread].suppressed++;
        return OutcomeSuppressed;
      end
      line = meta[entry.set][way];
      line_values = values[entry.set][way];
      count = line.count_m1 + 1;
      maximum = counter_max(mode.profile);
      penalty = counter_penalty(mode.profile);
      compared = '0;
      matched = '0;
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
        line.hist[0] = shifted[0];
        for (int slot = 1; slot < NumSlots; slot++) line.hist[slot] = shifted[slot];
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
      meta[entry.set][way]   = line;
      values[entry.set][way] = line_values;

      for (int slot = 0; slot < NumSlots; slot++) begin
        if (writes[slot].valid) writes[slot].data = counter_row(thread, slot, writes[slot].row);
      end
      events[thread].written++;
      return OutcomeWritten;
    endfunction

    // Apply one walk operation
    function void apply_walk(int unsigned set, bit partition, bit [NumDomains-1:0] domains);
      for (int way = 0; way < NumWays; way++) begin
        hlv_meta_t line;
        line = meta[set][way];
        if (line.valid && (domains[line.domain] || (partition && (way / 2) != line.owner))) begin
          line.valid = 1'b0;
          occupancy[line.owner]--;
          meta[set][way] = line;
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
        line = meta[set][candidate];
        if (allowed[candidate] && line.valid && line.owner == thread && line.domain == domain &&
            line.tag == tag) begin
          way = candidate;
          gen = line.gen;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage
