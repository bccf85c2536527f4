// Training pipeline definitions

package hlv_train_pkg;

  import hlv_pkg::*;

  // Update captured at issue with the mode fields it runs under
  typedef struct packed {
    hlv_train_entry_t entry;
    logic last_value;
    hlv_profile_e profile;
    hlv_sharing_e sharing;
    logic [2:0] cap;
  } hlv_train_op_t;

  // Line identity held in the owner's copy
  typedef struct packed {
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
    logic [GenBits-1:0] gen;
  } hlv_line_id_t;

  // Decision of an operation in S2, seen by younger operations in S1. A thread
  // lane publishes the line it writes, the walk lane the ways it clears.
  typedef struct packed {
    logic valid;
    logic [MaxSetBits-1:0] set;
    logic [NumWays-1:0] ways;
    logic allocate;
    logic clear;
    hlv_line_id_t id;
  } hlv_train_pending_t;

  // Meta part of the table write of one lane
  typedef struct packed {
    logic [MaxSetBits-1:0] set;
    logic [NumWays-1:0] en;
    hlv_meta_t [NumWays-1:0] meta;
  } hlv_train_meta_write_t;

  // Value part of the table write of one lane
  typedef struct packed {
    logic en;
    logic [MaxSetBits-1:0] set;
    logic [1:0] way;
    hlv_values_t values;
  } hlv_train_value_write_t;

  // Line write of a lane as the lookups see it, without the enables and values
  typedef struct packed {
    logic [MaxRowBits-1:0] row;
    logic way;
    hlv_meta_t meta;
  } hlv_train_lookup_line_t;

  // Halves an update reads: its own in partitioned mode, the named way's half for a
  // hit in shared mode, both for a miss in shared mode
  function automatic logic [1:0] hlv_train_halves(hlv_sharing_e sharing, logic hit, logic way_half,
                                                  logic thread);
    if (sharing != SharingShared) begin
      return thread ? 2'b10 : 2'b01;
    end
    if (hit) begin
      return way_half ? 2'b10 : 2'b01;
    end
    return 2'b11;
  endfunction

  // Lowest way of a mask, way 0 when the mask is empty
  function automatic logic [1:0] hlv_first_way(logic [NumWays-1:0] mask);
    logic [1:0] way;
    way = 2'd0;
    for (int index = NumWays - 1; index >= 0; index--) begin
      if (mask[index]) begin
        way = 2'(index);
      end
    end
    return way;
  endfunction

  // Identity fields of a meta word. The value count and histories are not part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hlv_line_id_t hlv_line_id(hlv_meta_t meta);
    hlv_line_id_t id;
    id.domain = meta.domain;
    id.tag = meta.tag;
    id.gen = meta.gen;
    return id;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Meta word of one way after one lane write
  function automatic hlv_meta_t hlv_meta_forward(hlv_meta_t word, logic [MaxSetBits-1:0] set,
                                                 logic [MaxSetBits-1:0] set_mask, logic [1:0] way,
                                                 hlv_train_meta_write_t write);
    if (write.en[way] && (((write.set ^ set) & set_mask) == '0)) begin
      return write.meta[way];
    end
    return word;
  endfunction

  // Values of one row after one lane write
  function automatic hlv_values_t hlv_values_forward(
      hlv_values_t values, logic [MaxSetBits-1:0] set, logic [MaxSetBits-1:0] set_mask,
      logic [1:0] way, hlv_train_value_write_t write);
    if (write.en && (write.way == way) && (((write.set ^ set) & set_mask) == '0)) begin
      return write.values;
    end
    return values;
  endfunction

  // Line flops of one set after the S2 decisions of every lane: walk clears
  // first, then allocations, as they will land together
  function automatic hlv_line_flags_t hlv_flags_forward(
      hlv_line_flags_t flags, logic [MaxSetBits-1:0] set, logic [MaxSetBits-1:0] set_mask,
      hlv_train_pending_t [NumLanes-1:0] pending);
    hlv_line_flags_t result;
    result = flags;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (pending[lane].valid && pending[lane].clear &&
          (((pending[lane].set ^ set) & set_mask) == '0)) begin
        result.valid &= ~pending[lane].ways;
      end
    end
    for (int lane = 0; lane < NumThreads; lane++) begin
      if (pending[lane].valid && pending[lane].allocate &&
          (((pending[lane].set ^ set) & set_mask) == '0)) begin
        result.valid |= pending[lane].ways;
        result.owner = (result.owner & ~pending[lane].ways) |
            (pending[lane].ways & {NumWays{1'(lane)}});
      end
    end
    return result;
  endfunction

  // Saturating counter step of one counter row
  function automatic hlv_counter_row_t hlv_counter_step(hlv_counter_row_t row,
                                                        logic [HistBits-CounterRowBits-1:0] index,
                                                        logic up, hlv_profile_e profile);
    localparam logic [CounterBits-1:0] MaxFourBit = CounterBits'(15);
    localparam logic [CounterBits-1:0] MaxFiveBit = CounterBits'(31);
    localparam logic [CounterBits-1:0] PenaltyFourBit = CounterBits'(3);
    localparam logic [CounterBits-1:0] PenaltyFiveBit = CounterBits'(16);
    logic [CounterBits-1:0] counter;
    logic [CounterBits-1:0] limit;
    logic [CounterBits-1:0] penalty;
    hlv_counter_row_t next;

    // Clamp to the profile first
    limit   = (profile == ProfileFiveBit) ? MaxFiveBit : MaxFourBit;
    penalty = (profile == ProfileFiveBit) ? PenaltyFiveBit : PenaltyFourBit;
    counter = row[index*CounterBits+:CounterBits];
    if (counter > limit) begin
      counter = limit;
    end

    // Reward or penalize
    if (up) begin
      if (counter != limit) begin
        counter = counter + 1'b1;
      end
    end else if (counter > penalty) begin
      counter = counter - penalty;
    end else begin
      counter = '0;
    end

    next = row;
    next[index*CounterBits+:CounterBits] = counter;
    return next;
  endfunction

endpackage
