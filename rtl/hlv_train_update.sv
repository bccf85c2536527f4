// Line update of one training operation

module hlv_train_update
  import hlv_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  hlv_meta_t                    old_meta_i,
    input  hlv_values_t                  old_values_i,
    input  logic        [ ValueBits-1:0] value_i,
    input  logic                         last_value_i,
    input  logic                         allocate_i,
    input  logic        [DomainBits-1:0] domain_i,
    input  logic        [   TagBits-1:0] tag_i,
    output hlv_meta_t                    meta_o,
    output hlv_values_t                  values_o,
    output logic        [  NumSlots-1:0] compared_o,
    output logic        [  NumSlots-1:0] matched_o
);

  localparam logic [CountBits-1:0] FullCount = CountBits'(NumSlots - 1);

  logic [NumSlots-1:0][HistBits-1:0] shifted;

  // Compare the valid slots
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      compared_o[slot] = (CountBits'(slot) <= old_meta_i.count_m1) && (!last_value_i || slot == 0);
      matched_o[slot] = compared_o[slot] && (old_values_i[slot] == value_i);
      shifted[slot] = compared_o[slot] ? {old_meta_i.hist[slot][HistBits-2:0], matched_o[slot]} :
                                         old_meta_i.hist[slot];
    end
  end

  always_comb begin
    meta_o   = old_meta_i;
    values_o = old_values_i;
    if (allocate_i) begin
      // Start a new line
      meta_o.domain = domain_i;
      meta_o.tag = tag_i;
      meta_o.gen = old_meta_i.gen + 1'b1;
      meta_o.count_m1 = '0;
      meta_o.hist = '0;
      values_o = '0;
      values_o[0] = value_i;
    end else if (|matched_o) begin
      // Shift the histories in place
      meta_o.hist = shifted;
    end else if (last_value_i) begin
      // Replace slot 0 only
      meta_o.hist[0] = '0;
      values_o[0] = value_i;
    end else begin
      // Insert the value and move the older slots down
      for (int slot = 1; slot < NumSlots; slot++) begin
        meta_o.hist[slot] = shifted[slot-1];
        values_o[slot] = old_values_i[slot-1];
      end
      meta_o.hist[0] = '0;
      values_o[0] = value_i;
      if (old_meta_i.count_m1 != FullCount) begin
        meta_o.count_m1 = old_meta_i.count_m1 + 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NumSlots-1:0] held;

  // Find the actual value among the valid slots after the update
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      held[slot] = (CountBits'(slot) <= meta_o.count_m1) && (values_o[slot] == value_i);
    end
  end

  a_actual_value_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held != '0);

  a_matched_compared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (matched_o & ~compared_o) == '0);

  a_new_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      allocate_i |-> meta_o.count_m1 == '0 && meta_o.hist == '0 && meta_o.domain == domain_i &&
      meta_o.tag == tag_i && meta_o.gen == old_meta_i.gen + 1'b1);

  // An update keeps the identity of its line and adds at most one value
  a_update_keeps_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !allocate_i |-> meta_o.domain == old_meta_i.domain && meta_o.tag == old_meta_i.tag &&
      meta_o.gen == old_meta_i.gen && (meta_o.count_m1 == old_meta_i.count_m1 ||
      meta_o.count_m1 == old_meta_i.count_m1 + 1'b1));

  // Last-value mode changes slot 0 of an existing line only
  a_last_value_slot_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_value_i && !allocate_i |-> compared_o[NumSlots-1:1] == '0 && values_o[NumSlots-1:1] ==
      old_values_i[NumSlots-1:1]);
`endif

endmodule
