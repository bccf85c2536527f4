// Cover points of a training lane

module hlv_cover_lane
  import hlv_pkg::*;
  import hlv_train_pkg::*;
#(
    parameter int unsigned Thread = 0,
    localparam int unsigned CounterSelBits = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic issue_i,
    input logic ride_i,
    input logic follow_o,
    input logic s1_valid,
    input logic s1_follow,
    input logic [MaxSetBits-1:0] s1_set,
    input logic [NumWays-1:0] s1_read,
    input logic [NumWays-1:0] s1_allowed,
    input logic [1:0] s1_named_way,
    input hlv_line_flags_t s1_flags,
    input logic stale_o,
    input logic cancel_o,
    input hlv_train_pending_t [NumLanes-1:0] pending_i,
    input hlv_train_meta_write_t landing_meta_o,
    input hlv_train_meta_write_t landed_meta_o,
    input logic [NumSlots-1:0] count_en,
    input logic [NumSlots-1:0] count_up,
    input logic [NumSlots-1:0][CounterRowBits-1:0] count_row,
    input logic [NumSlots-1:0][CounterSelBits-1:0] count_sel,
    input hlv_profile_e profile,
    input hlv_counter_row_t [NumSlots-1:0] row_data,
    input hlv_counter_write_t [NumSlots-1:0] s4_counter,
    input hlv_counter_write_t [NumSlots-1:0] s5_counter
);

  // Find lines supplied by an older update of this lane in flight
  logic forwarded_own;

  always_comb begin
    logic [NumWays-1:0] ways;
    ways = '0;
    if (landing_meta_o.set == s1_set) begin
      ways |= landing_meta_o.en;
    end
    if (landed_meta_o.set == s1_set) begin
      ways |= landed_meta_o.en;
    end
    if (pending_i[Thread].valid && pending_i[Thread].set == s1_set) begin
      ways |= pending_i[Thread].ways;
    end
    forwarded_own = s1_valid && !s1_follow && (|(ways & s1_allowed));
  end

  // Find line flops that an allocation of the other lane in S2 changes
  logic flags_forwarded_other;

  assign flags_forwarded_other = s1_valid && pending_i[1-Thread].valid &&
      pending_i[1-Thread].allocate && pending_i[1-Thread].set == s1_set &&
      (|(pending_i[1-Thread].ways & s1_read));

  // Take the counters before their step, clamped as training reads them
  logic [NumSlots-1:0][CounterBits-1:0] counter;
  logic [NumSlots-1:0] at_floor;
  logic [NumSlots-1:0] at_ceiling;
  logic [NumSlots-1:0] clamped;
  logic [NumSlots-1:0] row_forwarded;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      logic [CounterBits-1:0] raw;
      logic [CounterBits-1:0] ceiling;
      logic [CounterBits-1:0] penalty;
      raw = row_data[slot][count_sel[slot]*CounterBits+:CounterBits];
      ceiling = (profile == ProfileFourBit) ? CounterBits'(15) : CounterBits'(31);
      penalty = (profile == ProfileFourBit) ? CounterBits'(3) : CounterBits'(16);
      clamped[slot] = count_en[slot] && raw > ceiling;
      counter[slot] = (raw > ceiling) ? ceiling : raw;
      at_floor[slot] = count_en[slot] && !count_up[slot] && counter[slot] < penalty;
      at_ceiling[slot] = count_en[slot] && count_up[slot] && counter[slot] == ceiling;
      row_forwarded[slot] = count_en[slot] &&
          ((s4_counter[slot].en && s4_counter[slot].row == count_row[slot]) ||
           (s5_counter[slot].en && s5_counter[slot].row == count_row[slot]));
    end
  end

  // An update of a hit whose named way now holds a line of the other thread
  logic stale_other_thread;

  assign stale_other_thread = stale_o && s1_flags.valid[s1_named_way] &&
      s1_flags.owner[s1_named_way] != 1'(Thread);

  // Issue of an update that rides a lookup or follows its predecessor
  c_update_follows_predecessor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_i && follow_o);
  c_update_rides_lookup_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_i && ride_i);

  // Line forwarding from its own lane, flop forwarding from the other lane
  c_line_forwarded_own_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forwarded_own);
  c_flags_forwarded_other_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flags_forwarded_other);

  // Counter limits in both profiles
  c_counter_floor_four_bit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) profile == ProfileFourBit && (|at_floor));
  c_counter_ceiling_four_bit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      profile == ProfileFourBit && (|at_ceiling));
  c_counter_floor_five_bit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) profile == ProfileFiveBit && (|at_floor));
  c_counter_ceiling_five_bit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      profile == ProfileFiveBit && (|at_ceiling));
  c_counter_clamped_four_bit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |clamped);
  c_counter_row_forwarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |row_forwarded);

  // Stale update to a line that the other thread reallocated
  c_stale_line_of_other_thread :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_other_thread);

  // Update dropped at its write stage because its domain is under invalidation
  c_update_suppressed_at_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cancel_o);

endmodule
