// Replacement, NRU bits and occupancy

module hlv_alloc
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned OccupancyBits = $clog2(NumWays * (1 << Cfg.SetBits) + 1)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  hlv_victim_req_t [NumThreads-1:0]                    victim_req_i,
    output hlv_victim_rsp_t [NumThreads-1:0]                    victim_rsp_o,
    input  hlv_nru_touch_t  [NumThreads-1:0]                    nru_touch_i,
    input  logic            [NumThreads-1:0]                    occupancy_add_i,
    input  logic            [NumThreads-1:0][              2:0] occupancy_sub_i,
    output logic            [NumThreads-1:0][OccupancyBits-1:0] occupancy_o
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned NumSets = 1 << SetBits;
  localparam int unsigned OwnCountBits = $clog2(NumWays + 1);
  localparam logic [OccupancyBits-1:0] MaxOccupancy = OccupancyBits'(NumWays * NumSets);

  logic [   NumSets-1:0][      NumWays-1:0] nru_q;
  logic [   NumSets-1:0][      NumWays-1:0] nru_d;
  logic [NumThreads-1:0][OccupancyBits-1:0] occupancy_q;

  logic [NumThreads-1:0][      NumWays-1:0] own;
  logic [NumThreads-1:0][ OwnCountBits-1:0] own_count;
  logic [NumThreads-1:0][      NumWays-1:0] candidates;
  logic [NumThreads-1:0][      NumWays-1:0] invalid;
  logic [NumThreads-1:0][      NumWays-1:0] fresh;

  logic [NumThreads-1:0][      SetBits-1:0] touch_set;
  logic                                     same_set;
  logic [NumThreads-1:0][      NumWays-1:0] touched;

  // Lowest way of a mask
  function automatic logic [1:0] first_way(logic [NumWays-1:0] mask);
    logic [1:0] way;
    way = 2'd0;
    for (int index = NumWays - 1; index >= 0; index--) begin
      if (mask[index]) begin
        way = 2'(index);
      end
    end
    return way;
  endfunction

  // NRU bits of a set after one touch
  function automatic logic [NumWays-1:0] touch(logic [NumWays-1:0] bits, logic [1:0] way,
                                               logic [NumWays-1:0] allowed);
    logic [NumWays-1:0] next;
    next = bits | (NumWays'(1) << way);
    if ((next & allowed) == allowed) begin
      next = (next & ~allowed) | (NumWays'(1) << way);
    end
    return next;
  endfunction

  // Choose the victims
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      own[thread] = victim_req_i[thread].way_valid &
          ~(victim_req_i[thread].way_owner ^ {NumWays{victim_req_i[thread].thread}});
      own_count[thread] = '0;
      for (int way = 0; way < NumWays; way++) begin
        own_count[thread] = own_count[thread] + OwnCountBits'(own[thread][way]);
      end

      // Candidate ways under the sharing mode and the cap
      if (victim_req_i[thread].sharing == SharingPartitioned) begin
        candidates[thread] = victim_req_i[thread].thread ? 4'b1100 : 4'b0011;
      end else if (own_count[thread] < victim_req_i[thread].cap) begin
        candidates[thread] = '1;
      end else begin
        candidates[thread] = own[thread];
      end
      invalid[thread] = candidates[thread] & ~victim_req_i[thread].way_valid;
      fresh[thread] = candidates[thread] & ~nru_q[victim_req_i[thread].set[SetBits-1:0]];

      // Invalid first, then not recently trained, then the lowest
      victim_rsp_o[thread].refuse = victim_req_i[thread].valid && (candidates[thread] == '0);
      if (invalid[thread] != '0) begin
        victim_rsp_o[thread].way = first_way(invalid[thread]);
      end else if (fresh[thread] != '0) begin
        victim_rsp_o[thread].way = first_way(fresh[thread]);
      end else begin
        victim_rsp_o[thread].way = first_way(candidates[thread]);
      end
    end
  end

  // Apply the touches of both lanes, thread 0 first
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      touch_set[thread] = nru_touch_i[thread].set[SetBits-1:0];
    end
    same_set = nru_touch_i[0].valid && (touch_set[0] == touch_set[1]);
    touched[0] = touch(nru_q[touch_set[0]], nru_touch_i[0].way, nru_touch_i[0].allowed);
    touched[1] = touch(same_set ? touched[0] : nru_q[touch_set[1]], nru_touch_i[1].way,
                       nru_touch_i[1].allowed);
    nru_d = nru_q;
    if (nru_touch_i[0].valid) begin
      nru_d[touch_set[0]] = touched[0];
    end
    if (nru_touch_i[1].valid) begin
      nru_d[touch_set[1]] = touched[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nru_q <= '0;
    end else begin
      nru_q <= nru_d;
    end
  end

  // Count the valid lines of each owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        occupancy_q[thread] <= occupancy_q[thread] + OccupancyBits'(occupancy_add_i[thread]) -
            OccupancyBits'(occupancy_sub_i[thread]);
      end
    end
  end

  assign occupancy_o = occupancy_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert
    a_occupancy_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        {1'b0, occupancy_q[thread]} + (OccupancyBits + 1)'(occupancy_add_i[thread]) >=
        (OccupancyBits + 1)'(occupancy_sub_i[thread]));

    a_occupancy_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        {1'b0, occupancy_q[thread]} + (OccupancyBits + 1)'(occupancy_add_i[thread]) <=
        {1'b0, MaxOccupancy} + (OccupancyBits + 1)'(occupancy_sub_i[thread]));

    a_victim_is_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        victim_req_i[thread].valid && !victim_rsp_o[thread].refuse |->
        candidates[thread][victim_rsp_o[thread].way]);
  end

  // Two updates of one set in one cycle are shared-mode hits in different halves
  a_touches_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      nru_touch_i[0].valid && nru_touch_i[1].valid && same_set |->
      ((nru_touch_i[0].allowed & nru_touch_i[1].allowed) == '0) ||
      (nru_touch_i[0].way[1] != nru_touch_i[1].way[1]));
`endif

endmodule
