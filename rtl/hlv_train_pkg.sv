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

  // Line identity used for training decisions
  typedef struct packed {
    logic valid;
    logic owner;
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
    logic [GenBits-1:0] gen;
  } hlv_line_id_t;

  // Decision of an operation in S2, seen by younger operations in S1
  typedef struct packed {
    logic valid;
    logic [MaxSetBits-1:0] set;
    logic [NumWays-1:0] ways;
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

  // Identity fields of a meta word
  /* verilator lint_off UNUSEDSIGNAL */  // the value count and histories are not part of the identity
  function automatic hlv_line_id_t hlv_line_id(hlv_meta_t meta);
    hlv_line_id_t id;
    id.valid = meta.valid;
    id.owner = meta.owner;
    id.domain = meta.domain;
    id.tag = meta.tag;
    id.gen = meta.gen;
    return id;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Meta word of one way after the lane writes of one cycle
  function automatic hlv_meta_t hlv_meta_forward(hlv_meta_t word, logic [MaxSetBits-1:0] set,
                                                 logic [MaxSetBits-1:0] set_mask, logic [1:0] way,
                                                 hlv_train_meta_write_t [NumLanes-1:0] writes);
    hlv_meta_t result;
    result = word;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (writes[lane].en[way] && (((writes[lane].set ^ set) & set_mask) == '0)) begin
        result = writes[lane].meta[way];
      end
    end
    return result;
  endfunction

  // Values of one row after the lane writes of one cycle
  function automatic hlv_values_t hlv_values_forward(
      hlv_values_t values, logic [MaxSetBits-1:0] set, logic [MaxSetBits-1:0] set_mask,
      logic [1:0] way, hlv_train_value_write_t [NumLanes-1:0] writes);
    hlv_values_t result;
    result = values;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (writes[lane].en && (writes[lane].way == way) &&
          (((writes[lane].set ^ set) & set_mask) == '0)) begin
        result = writes[lane].values;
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
