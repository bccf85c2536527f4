// Cover points of replacement

module hlv_cover_alloc
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumSets = 1 << Cfg.SetBits
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_victim_req_t [NumThreads-1:0] victim_req_i,
    input hlv_victim_rsp_t [NumThreads-1:0] victim_rsp_o,
    input hlv_line_change_t [NumLanes-1:0] line_change_i,
    input logic partition_clear_i,
    input hlv_nru_touch_t [NumThreads-1:0] nru_touch_i,
    input logic [NumSets-1:0][NumWays-1:0] nru_q
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned HeldStages = 2;

  typedef struct packed {
    logic valid;
    logic [SetBits-1:0] set;
    logic [1:0] way;
  } held_t;

  // Touches that clear the NRU bits of a thread's two partitioned ways
  logic partitioned_reset;

  always_comb begin
    partitioned_reset = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      logic [NumWays-1:0] bits;
      logic [1:0] way;
      logic valid;
      // Take the way of a new line's touch from the victim choice
      way = nru_touch_i[thread].victim ? victim_rsp_o[thread].way : nru_touch_i[thread].way;
      valid = nru_touch_i[thread].valid &&
          !(nru_touch_i[thread].victim && victim_rsp_o[thread].refuse);
      bits = nru_q[nru_touch_i[thread].set[SetBits-1:0]] | (NumWays'(1) << way);
      if (valid && nru_touch_i[thread].allowed != '1 &&
          (bits & nru_touch_i[thread].allowed) == nru_touch_i[thread].allowed) begin
        partitioned_reset = 1'b1;
      end
    end
  end

  // Track the victims chosen in the last two cycles, whose lines have not landed
  logic [NumThreads-1:0] chosen;
  held_t [NumThreads-1:0][HeldStages-1:0] held_q;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      chosen[thread] = victim_req_i[thread].valid && !victim_rsp_o[thread].refuse;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        held_q[thread][0].valid <= chosen[thread];
        held_q[thread][0].set <= victim_req_i[thread].set[SetBits-1:0];
        held_q[thread][0].way <= victim_rsp_o[thread].way;
        held_q[thread][1] <= held_q[thread][0];
      end
    end
  end

  // A request in a set where the other lane holds a victim that this thread
  // could otherwise take
  logic held_from_other_lane;

  always_comb begin
    held_from_other_lane = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      logic [NumWays-1:0] own;
      logic [NumWays-1:0] allowed;
      int unsigned own_count;
      own = victim_req_i[thread].way_valid &
          ~(victim_req_i[thread].way_owner ^ {NumWays{1'(thread)}});
      own_count = $countones(own);
      if (victim_req_i[thread].sharing == SharingPartitioned) begin
        allowed = (thread != 0) ? 4'b1100 : 4'b0011;
      end else if (own_count < int'(victim_req_i[thread].cap)) begin
        allowed = '1;
      end else begin
        allowed = own;
      end
      for (int unsigned stage = 0; stage < HeldStages; stage++) begin
        if (victim_req_i[thread].valid && held_q[1-thread][stage].valid &&
            held_q[1-thread][stage].set == victim_req_i[thread].set[SetBits-1:0] &&
            allowed[held_q[1-thread][stage].way]) begin
          held_from_other_lane = 1'b1;
        end
      end
    end
  end

  // Both lanes take a victim in one set in one cycle
  logic two_victims_one_set;

  assign two_victims_one_set = (&chosen) &&
      victim_req_i[0].set[SetBits-1:0] == victim_req_i[1].set[SetBits-1:0];

  // The partition clear while a chosen victim has not landed yet
  logic clear_with_allocation;

  always_comb begin
    clear_with_allocation = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (partition_clear_i && (chosen[thread] || held_q[thread][0].valid ||
                                held_q[thread][1].valid || line_change_i[thread].allocate)) begin
        clear_with_allocation = 1'b1;
      end
    end
  end

  c_nru_reset_partitioned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) partitioned_reset);

  // Victims of both threads in one set
  c_victim_held_from_other_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held_from_other_lane);
  c_two_victims_one_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) two_victims_one_set);

  // Shared to partitioned with allocations in flight
  c_partition_clear_with_allocation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_with_allocation);

endmodule
