// Line flops, replacement, NRU bits and occupancy

module hlv_alloc
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned OccupancyBits = $clog2(NumWays * (1 << Cfg.SetBits) + 1)
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic             [NumLookupPorts-1:0][   MaxSetBits-1:0] lookup_flags_set_i,
    output hlv_line_flags_t  [NumLookupPorts-1:0]                    lookup_flags_o,
    input  logic             [      NumLanes-1:0][   MaxSetBits-1:0] lane_flags_set_i,
    output hlv_line_flags_t  [      NumLanes-1:0]                    lane_flags_o,
    // The walk lane only clears, and the thread lanes only allocate
    /* verilator lint_off UNUSEDSIGNAL */
    input  hlv_line_change_t [      NumLanes-1:0]                    line_change_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                     partition_clear_i,
    input  hlv_victim_req_t  [    NumThreads-1:0]                    victim_req_i,
    output hlv_victim_rsp_t  [    NumThreads-1:0]                    victim_rsp_o,
    input  hlv_nru_touch_t   [    NumThreads-1:0]                    nru_touch_i,
    output logic             [    NumThreads-1:0][OccupancyBits-1:0] occupancy_o
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned NumSets = 1 << SetBits;
  localparam int unsigned OwnCountBits = $clog2(NumWays + 1);
  localparam int unsigned HeldStages = 2;
  localparam int unsigned DeltaBits = 3;
  // Half of each way: ways 0 and 1 belong to thread 0 in partitioned mode
  localparam logic [NumWays-1:0] WayHalf = 4'b1100;

  localparam int unsigned LowBits = SetBits / 2;
  localparam int unsigned HighBits = SetBits - LowBits;

  typedef logic [SetBits-1:0] set_t;
  typedef logic [NumSets-1:0] set_mask_t;
  typedef logic [1:0] way_t;

  // Victim held while its operation is in S2 and S3, with the flops of its
  // way as they will be when the new line lands
  typedef struct packed {
    logic valid;
    set_t set;
    logic [1:0] way;
    logic old_valid;
    logic old_owner;
  } held_t;

  // Line flops
  logic            [   NumSets-1:0][      NumWays-1:0] valid_q;
  logic            [   NumSets-1:0][      NumWays-1:0] owner_q;
  logic            [   NumSets-1:0][      NumWays-1:0] valid_d;
  logic            [   NumSets-1:0][      NumWays-1:0] owner_d;
  logic            [   NumSets-1:0][      NumWays-1:0] nru_q;
  logic            [   NumSets-1:0][      NumWays-1:0] nru_d;
  logic            [NumThreads-1:0][OccupancyBits-1:0] occupancy_q;
  logic            [NumThreads-1:0][OccupancyBits-1:0] occupancy_d;
  logic            [NumThreads-1:0][OccupancyBits-1:0] outside_q;
  logic            [NumThreads-1:0][OccupancyBits-1:0] outside_d;

  // Changes of this cycle
  set_t            [  NumLanes-1:0]                    change_set;
  set_mask_t       [  NumLanes-1:0]                    change_hit;
  logic            [  NumLanes-1:0][      NumWays-1:0] alloc_ways;
  logic            [   NumWays-1:0]                    walk_clear;
  logic            [   NumWays-1:0]                    walk_taken;
  hlv_line_flags_t                                     walk_old;
  logic            [NumThreads-1:0]                    alloc_old_valid;
  logic            [NumThreads-1:0]                    alloc_old_owner;
  logic            [NumThreads-1:0][    DeltaBits-1:0] occupancy_add;
  logic            [NumThreads-1:0][    DeltaBits-1:0] occupancy_sub;
  logic            [NumThreads-1:0][    DeltaBits-1:0] outside_add;
  logic            [NumThreads-1:0][    DeltaBits-1:0] outside_sub;

  // Victim choice
  held_t           [NumThreads-1:0][   HeldStages-1:0] held_q;
  logic                                                favourite_q;
  logic                                                contest;
  logic            [NumThreads-1:0]                    chooses_second;
  logic            [NumThreads-1:0][      NumWays-1:0] own;
  logic            [NumThreads-1:0][ OwnCountBits-1:0] own_count;
  logic            [NumThreads-1:0][      NumWays-1:0] allowed;
  logic            [NumThreads-1:0][      NumWays-1:0] held_ways;
  logic            [NumThreads-1:0][      NumWays-1:0] candidates;
  way_t            [NumThreads-1:0]                    first_way_choice;
  logic            [NumThreads-1:0][      NumWays-1:0] victim_nru;
  logic            [NumThreads-1:0]                    first_refuse;

  // Choice of each lane when the other has taken a given way
  way_t            [NumThreads-1:0][      NumWays-1:0] second_way_choice;
  logic            [NumThreads-1:0][      NumWays-1:0] second_refuse;

  // NRU touches, applied one cycle after they are asked
  hlv_nru_touch_t  [NumThreads-1:0]                    touch_q;
  logic            [NumThreads-1:0]                    touch_valid;
  way_t            [NumThreads-1:0]                    touch_way;
  set_t            [NumThreads-1:0]                    touch_set;
  set_mask_t       [NumThreads-1:0]                    touch_hit;
  logic                                                same_set;
  logic            [NumThreads-1:0][      NumWays-1:0] touched;

  // One-hot set, decoded from two halves of the index so that every set
  // needs one gate rather than its own compare
  function automatic set_mask_t decode_set(set_t set);
    logic [(1<<LowBits)-1:0] low;
    logic [(1<<HighBits)-1:0] high;
    set_mask_t result;
    for (int index = 0; index < (1 << LowBits); index++) begin
      low[index] = set[LowBits-1:0] == LowBits'(index);
    end
    for (int index = 0; index < (1 << HighBits); index++) begin
      high[index] = set[SetBits-1:LowBits] == HighBits'(index);
    end
    for (int index = 0; index < NumSets; index++) begin
      result[index] = high[index>>LowBits] && low[index%(1<<LowBits)];
    end
    return result;
  endfunction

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

  // Victim among candidates: invalid first, then not recently trained, then the lowest
  function automatic logic [1:0] pick_way(logic [NumWays-1:0] candidate,
                                          logic [NumWays-1:0] way_valid, logic [NumWays-1:0] nru);
    if ((candidate & ~way_valid) != '0) begin
      return first_way(candidate & ~way_valid);
    end
    if ((candidate & ~nru) != '0) begin
      return first_way(candidate & ~nru);
    end
    return first_way(candidate);
  endfunction

  // NRU bits of a set after one touch
  function automatic logic [NumWays-1:0] touch(logic [NumWays-1:0] bits, logic [1:0] way,
                                               logic [NumWays-1:0] allowed_ways);
    logic [NumWays-1:0] next;
    next = bits | (NumWays'(1) << way);
    if ((next & allowed_ways) == allowed_ways) begin
      next = (next & ~allowed_ways) | (NumWays'(1) << way);
    end
    return next;
  endfunction

  // Decode the changes of this cycle
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      change_set[lane] = line_change_i[lane].set[SetBits-1:0];
    end
    alloc_ways = '0;
    for (int lane = 0; lane < NumThreads; lane++) begin
      if (line_change_i[lane].allocate) begin
        alloc_ways[lane] = NumWays'(1) << line_change_i[lane].way;
      end
    end
    walk_clear = line_change_i[WalkLane].clear;
  end

  // Read ports
  // A read sees the flops of its set with the changes of this cycle, so it
  // takes the next state, and its set input passes through the set mux alone.
  always_comb begin
    for (int port = 0; port < NumLookupPorts; port++) begin
      lookup_flags_o[port].valid = valid_d[lookup_flags_set_i[port][SetBits-1:0]];
      lookup_flags_o[port].owner = owner_d[lookup_flags_set_i[port][SetBits-1:0]];
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_flags_o[lane].valid = valid_d[lane_flags_set_i[lane][SetBits-1:0]];
      lane_flags_o[lane].owner = owner_d[lane_flags_set_i[lane][SetBits-1:0]];
    end
  end

  // Apply the changes of this cycle: walk clears, then lane allocations, then
  // the partition clear
  logic [NumLanes-1:0][NumSets-1:0][NumWays-1:0] change_ways;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      change_hit[lane] = decode_set(change_set[lane]);
    end
    for (int set = 0; set < NumSets; set++) begin
      for (int lane = 0; lane < NumThreads; lane++) begin
        change_ways[lane][set] = alloc_ways[lane] & {NumWays{change_hit[lane][set]}};
      end
      change_ways[WalkLane][set] = walk_clear & {NumWays{change_hit[WalkLane][set]}};
      valid_d[set] = (valid_q[set] & ~change_ways[WalkLane][set]) | change_ways[0][set] |
          change_ways[1][set];
      owner_d[set] = (owner_q[set] & ~change_ways[0][set]) | change_ways[1][set];
      if (partition_clear_i) begin
        valid_d[set] &= ~(owner_d[set] ^ WayHalf);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      owner_q <= '0;
    end else begin
      valid_q <= valid_d;
      owner_q <= owner_d;
    end
  end

  // Count the transitions of the changed ways. A lane allocation over a way
  // that the walk clears in the same cycle counts once, as the allocation.
  always_comb begin
    walk_old.valid = valid_q[change_set[WalkLane]];
    walk_old.owner = owner_q[change_set[WalkLane]];
    walk_taken = walk_clear;
    for (int lane = 0; lane < NumThreads; lane++) begin
      alloc_old_valid[lane] = held_q[lane][HeldStages-1].old_valid;
      alloc_old_owner[lane] = held_q[lane][HeldStages-1].old_owner;
      if (change_set[lane] == change_set[WalkLane]) begin
        walk_taken &= ~alloc_ways[lane];
      end
    end

    occupancy_add = '0;
    occupancy_sub = '0;
    outside_add   = '0;
    outside_sub   = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (walk_taken[way] && walk_old.valid[way]) begin
        occupancy_sub[walk_old.owner[way]] += DeltaBits'(1);
        if (walk_old.owner[way] != WayHalf[way]) begin
          outside_sub[walk_old.owner[way]] += DeltaBits'(1);
        end
      end
    end
    for (int lane = 0; lane < NumThreads; lane++) begin
      if (line_change_i[lane].allocate) begin
        occupancy_add[lane] += DeltaBits'(1);
        if (line_change_i[lane].way[1] != 1'(lane)) begin
          outside_add[lane] += DeltaBits'(1);
        end
        if (alloc_old_valid[lane]) begin
          occupancy_sub[alloc_old_owner[lane]] += DeltaBits'(1);
          if (alloc_old_owner[lane] != line_change_i[lane].way[1]) begin
            outside_sub[alloc_old_owner[lane]] += DeltaBits'(1);
          end
        end
      end
    end

    // The partition clear removes every line outside its owner's half last
    for (int thread = 0; thread < NumThreads; thread++) begin
      outside_d[thread] = outside_q[thread] + OccupancyBits'(outside_add[thread]) -
          OccupancyBits'(outside_sub[thread]);
      occupancy_d[thread] = occupancy_q[thread] + OccupancyBits'(occupancy_add[thread]) -
          OccupancyBits'(occupancy_sub[thread]);
      if (partition_clear_i) begin
        occupancy_d[thread] = occupancy_d[thread] - outside_d[thread];
        outside_d[thread]   = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
      outside_q   <= '0;
    end else begin
      occupancy_q <= occupancy_d;
      outside_q   <= outside_d;
    end
  end

  assign occupancy_o = occupancy_q;

  // Find the candidates of each thread
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      own[thread] = victim_req_i[thread].way_valid &
          ~(victim_req_i[thread].way_owner ^ {NumWays{victim_req_i[thread].thread}});
      own_count[thread] = '0;
      for (int way = 0; way < NumWays; way++) begin
        own_count[thread] = own_count[thread] + OwnCountBits'(own[thread][way]);
      end

      // Ways under the sharing mode and the cap
      if (victim_req_i[thread].sharing == SharingPartitioned) begin
        allowed[thread] = victim_req_i[thread].thread ? 4'b1100 : 4'b0011;
      end else if (own_count[thread] < victim_req_i[thread].cap) begin
        allowed[thread] = '1;
      end else begin
        allowed[thread] = own[thread];
      end

      // Remove the victims the other lane holds in this set
      held_ways[thread] = '0;
      for (int stage = 0; stage < HeldStages; stage++) begin
        if (held_q[1-thread][stage].valid &&
            (held_q[1-thread][stage].set == victim_req_i[thread].set[SetBits-1:0])) begin
          held_ways[thread][held_q[1-thread][stage].way] = 1'b1;
        end
      end
      candidates[thread] = allowed[thread] & ~held_ways[thread];
      first_refuse[thread] = candidates[thread] == '0;
      first_way_choice[thread] =
          pick_way(candidates[thread], victim_req_i[thread].way_valid, victim_nru[thread]);

      // Choose for every way that the other lane may take first
      for (int taken = 0; taken < NumWays; taken++) begin
        second_refuse[thread][taken] = (candidates[thread] & ~(NumWays'(1) << taken)) == '0;
        second_way_choice[thread][taken] = pick_way(
          candidates[thread] & ~(NumWays'(1) << taken),
          victim_req_i[thread].way_valid,
          victim_nru[thread]
        );
      end
    end
  end

  // Let the favourite choose first when both lanes ask in one set
  assign contest = victim_req_i[0].valid && victim_req_i[1].valid &&
      (victim_req_i[0].set[SetBits-1:0] == victim_req_i[1].set[SetBits-1:0]);

  // Select late with the other lane's request, so that the choices of the two
  // lanes are made side by side
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      chooses_second[thread] = contest && (favourite_q != 1'(thread)) && !first_refuse[1-thread];
      if (chooses_second[thread]) begin
        victim_rsp_o[thread].refuse = victim_req_i[thread].valid &&
            second_refuse[thread][first_way_choice[1-thread]];
        victim_rsp_o[thread].way = second_way_choice[thread][first_way_choice[1-thread]];
      end else begin
        victim_rsp_o[thread].refuse = victim_req_i[thread].valid && first_refuse[thread];
        victim_rsp_o[thread].way = first_way_choice[thread];
      end
    end
  end

  // Hold the chosen victims and pass the favourite after a contest. The lane's
  // view of the victim's flops already holds every change that lands before
  // its write, except a partition clear in the cycle between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      favourite_q <= 1'b0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        held_q[thread][0].valid <= victim_req_i[thread].valid && !victim_rsp_o[thread].refuse;
        held_q[thread][0].set <= victim_req_i[thread].set[SetBits-1:0];
        held_q[thread][0].way <= victim_rsp_o[thread].way;
        held_q[thread][0].old_valid <= victim_req_i[thread].way_valid[victim_rsp_o[thread].way];
        held_q[thread][0].old_owner <= victim_req_i[thread].way_owner[victim_rsp_o[thread].way];
        held_q[thread][1] <= held_q[thread][0];
        if (partition_clear_i &&
            (held_q[thread][0].old_owner != WayHalf[held_q[thread][0].way])) begin
          held_q[thread][1].old_valid <= 1'b0;
        end
      end
      if (contest) begin
        favourite_q <= !favourite_q;
      end
    end
  end

  // Register the touches. The NRU bits take them one cycle later, and the
  // victim choice applies the registered touches to the bits it reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q <= '0;
    end else begin
      touch_q <= nru_touch_i;
    end
  end

  // Take the way of a new line from its held victim
  // The lane sends the touch of a miss before the victim choice, so the way
  // and the refusal are taken from the response registered in held_q, and the
  // choice stays off the lane's touch path.
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      touch_valid[thread] = touch_q[thread].valid &&
          (!touch_q[thread].victim || held_q[thread][0].valid);
      touch_way[thread] = touch_q[thread].victim ? held_q[thread][0].way : touch_q[thread].way;
    end
  end

  // Apply the touches of both lanes, thread 0 first
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      touch_set[thread] = touch_q[thread].set[SetBits-1:0];
    end
    same_set = touch_valid[0] && (touch_set[0] == touch_set[1]);
    touched[0] = touch(nru_q[touch_set[0]], touch_way[0], touch_q[0].allowed);
    touched[1] =
        touch(same_set ? touched[0] : nru_q[touch_set[1]], touch_way[1], touch_q[1].allowed);
    for (int thread = 0; thread < NumThreads; thread++) begin
      touch_hit[thread] = touch_valid[thread] ? decode_set(touch_set[thread]) : '0;
    end

    // Read the bits of the victim's set as they are after the registered touches
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (touch_valid[1] && (touch_set[1] == victim_req_i[thread].set[SetBits-1:0])) begin
        victim_nru[thread] = touched[1];
      end else if (touch_valid[0] && (touch_set[0] == victim_req_i[thread].set[SetBits-1:0])) begin
        victim_nru[thread] = touched[0];
      end else begin
        victim_nru[thread] = nru_q[victim_req_i[thread].set[SetBits-1:0]];
      end
    end
    for (int set = 0; set < NumSets; set++) begin
      nru_d[set] = nru_q[set];
      if (touch_hit[1][set]) begin
        nru_d[set] = touched[1];
      end else if (touch_hit[0][set]) begin
        nru_d[set] = touched[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nru_q <= '0;
    end else begin
      nru_q <= nru_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NumThreads-1:0][OccupancyBits-1:0] flop_count;
  logic [NumThreads-1:0][OccupancyBits-1:0] outside_count;

  // Count the valid lines of each owner, and those outside their owner's half
  always_comb begin
    flop_count = '0;
    outside_count = '0;
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        if (valid_q[set][way]) begin
          flop_count[owner_q[set][way]] += OccupancyBits'(1);
          if (owner_q[set][way] != WayHalf[way]) begin
            outside_count[owner_q[set][way]] += OccupancyBits'(1);
          end
        end
      end
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert
    a_occupancy_flop_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        occupancy_q[thread] == flop_count[thread]);

    a_outside_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        outside_q[thread] == outside_count[thread]);

    a_victim_is_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        victim_req_i[thread].valid && !victim_rsp_o[thread].refuse |->
        candidates[thread][victim_rsp_o[thread].way]);

    // An allocation never picks a way that the other lane holds
    a_victim_not_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        victim_req_i[thread].valid && !victim_rsp_o[thread].refuse |->
        !held_ways[thread][victim_rsp_o[thread].way]);

    // The held flops of a victim are those that its allocation replaces
    a_allocation_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        line_change_i[thread].allocate |-> held_q[thread][HeldStages-1].valid &&
        held_q[thread][HeldStages-1].set == change_set[thread] &&
        held_q[thread][HeldStages-1].way == line_change_i[thread].way);

    a_allocation_old_flops :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        line_change_i[thread].allocate |->
        alloc_old_valid[thread] == valid_q[change_set[thread]][line_change_i[thread].way] &&
        (!alloc_old_valid[thread] ||
         alloc_old_owner[thread] == owner_q[change_set[thread]][line_change_i[thread].way]));

    // A new line's touch comes with its victim request, and a touch names an allowed way
    a_touch_with_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        nru_touch_i[thread].valid && nru_touch_i[thread].victim |-> victim_req_i[thread].valid);

    a_touch_allowed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        touch_valid[thread] |-> touch_q[thread].allowed[touch_way[thread]]);

    a_thread_lane_only_allocates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        line_change_i[thread].allocate |-> line_change_i[thread].clear == '0);
  end

  // Two lanes never take the same way of one set in one cycle
  a_victims_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      contest && !victim_rsp_o[0].refuse && !victim_rsp_o[1].refuse |->
      victim_rsp_o[0].way != victim_rsp_o[1].way);

  a_allocations_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_change_i[0].allocate && line_change_i[1].allocate &&
      (change_set[0] == change_set[1]) |-> line_change_i[0].way != line_change_i[1].way);

  a_walk_only_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_change_i[WalkLane].allocate);
`endif

endmodule
