// Half-bank read port arbiter

module hlv_lookup_arb
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned RowBits = hlv_row_bits(Cfg),
    localparam int unsigned SetBits = Cfg.SetBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumLookupPorts-1:0] lookup_valid_i,
    input logic [NumLookupPorts-1:0] lookup_thread_i,
    input logic [NumLookupPorts-1:0][DomainBits-1:0] lookup_domain_i,
    input logic [NumLookupPorts-1:0][SetBits-1:0] lookup_set_i,
    input logic [NumLookupPorts-1:0][TagBits-1:0] lookup_tag_i,
    input logic [NumLookupPorts-1:0][1:0] lookup_halves_i,
    input hlv_lane_req_t [NumLanes-1:0] lane_req_i,
    output logic [NumLookupPorts-1:0] lookup_grant_o,
    output logic [NumLookupPorts-1:0] lookup_read_o,
    output logic [NumLanes-1:0] lane_grant_o,
    output logic [NumLanes-1:0] lane_ride_o,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0] meta_rd_en_o,
    output logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row_o
);

  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned NumReadPorts = NumReadCopies * NumHalfBanks;

  typedef logic [NumReadPorts-1:0] read_mask_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;

  // Read ports of the given copies and halves of a bank
  function automatic read_mask_t read_mask(logic [NumReadCopies-1:0] copies, bank_t bank,
                                           logic [1:0] halves);
    read_mask_t mask;
    for (int unsigned c = 0; c < NumReadCopies; c++) begin
      for (int unsigned hb = 0; hb < NumHalfBanks; hb++) begin
        mask[c*NumHalfBanks+hb] = copies[c] && (bank_t'(hb >> 1) == bank) && halves[hb&1];
      end
    end
    return mask;
  endfunction

  // Decode the requests

  bank_t      [NumLookupPorts-1:0] lookup_bank;
  row_t       [NumLookupPorts-1:0] lookup_row;
  read_mask_t [NumLookupPorts-1:0] lookup_need;
  read_mask_t                      candidate_need;
  read_mask_t [      NumLanes-1:0] lane_need;
  row_t       [      NumLanes-1:0] lane_row;

  always_comb begin
    candidate_need = '0;
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      lookup_bank[p] = lookup_set_i[p][BankBits-1:0];
      lookup_row[p] = lookup_set_i[p][SetBits-1:BankBits];
      lookup_need[p] =
          read_mask(NumReadCopies'(1) << lookup_thread_i[p], lookup_bank[p], lookup_halves_i[p]);
      if (lookup_valid_i[p]) begin
        candidate_need |= lookup_need[p];
      end
    end

    // A thread lane reads its own copy unless it follows its previous update.
    // The walk reads both halves of its bank in both copies, whatever its copy
    // and halves fields hold.
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_row[lane]  = row_t'(lane_req_i[lane].row);
      lane_need[lane] = '0;
      if (lane == WalkLane) begin
        if (lane_req_i[lane].valid) begin
          lane_need[lane] = read_mask('1, bank_t'(lane_req_i[lane].bank), 2'b11);
        end
      end else if (lane_req_i[lane].valid && lane_req_i[lane].read) begin
        lane_need[lane] = read_mask(NumReadCopies'(1) << lane, bank_t'(lane_req_i[lane].bank),
                                    lane_req_i[lane].halves);
      end
    end
  end

  // Compare lookup pairs, and every thread lane with the lookups of its copy

  logic [NumLookupPorts-1:0][NumLookupPorts-1:0] identical;
  logic [NumLookupPorts-1:0][NumLookupPorts-1:0] overlap;
  logic [    NumThreads-1:0][NumLookupPorts-1:0] lane_matches;

  always_comb begin
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      for (int unsigned q = 0; q < NumLookupPorts; q++) begin
        identical[q][p] = lookup_thread_i[q] == lookup_thread_i[p] &&
            lookup_domain_i[q] == lookup_domain_i[p] && lookup_set_i[q] == lookup_set_i[p] &&
            lookup_tag_i[q] == lookup_tag_i[p];
        overlap[q][p] = |(lookup_need[q] & lookup_need[p]);
      end
    end

    // A shared read must cover every half the lane needs
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        lane_matches[lane][p] = lane_req_i[lane].valid && lane_req_i[lane].read &&
            lookup_thread_i[p] == 1'(lane) &&
            bank_t'(lane_req_i[lane].bank) == lookup_bank[p] && lane_row[lane] == lookup_row[p] &&
            (lane_req_i[lane].halves & ~lookup_halves_i[p]) == '0 &&
            lane_req_i[lane].tag == lookup_tag_i[p] &&
            lane_req_i[lane].domain == lookup_domain_i[p];
      end
    end
  end

  // Grant in priority order. Requests of one thread need the same halves, so
  // two of them overlap exactly when they need the same ports, and the winner
  // of a port is the lowest candidate that needs it. Every grant is a flat
  // function of the requests rather than a chain in port order.

  logic                            walk_urgent;
  read_mask_t                      walk_taken;
  logic       [NumLookupPorts-1:0] leader_trial;
  logic       [    NumThreads-1:0] lane_shares;
  logic       [    NumThreads-1:0] lane_urgent_grant;
  read_mask_t                      urgent_lane_taken;
  logic       [NumLookupPorts-1:0] leader_grant;
  logic       [NumLookupPorts-1:0] group_grant;
  logic       [    NumThreads-1:0] lane_low_grant;
  read_mask_t                      lane_taken;
  logic                            walk_low_grant;

  always_comb begin
    // Take the ports of an urgent walk operation
    walk_urgent = lane_req_i[WalkLane].valid && lane_req_i[WalkLane].urgent;
    walk_taken  = walk_urgent ? lane_need[WalkLane] : '0;

    // Try the lookup groups against the urgent walk alone, taking no port
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      leader_trial[p] = lookup_valid_i[p] && !(|(lookup_need[p] & walk_taken));
      for (int unsigned q = 0; q < p; q++) begin
        if (lookup_valid_i[q] && overlap[q][p]) begin
          leader_trial[p] = 1'b0;
        end
      end
    end

    // Let lanes share a winning group, and grant urgent lanes that do not
    urgent_lane_taken = '0;
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_shares[lane] = |(lane_matches[lane] & leader_trial);
      lane_urgent_grant[lane] = !lane_shares[lane] && lane_req_i[lane].valid &&
          lane_req_i[lane].urgent && !(|(lane_need[lane] & walk_taken));
      if (lane_urgent_grant[lane]) begin
        urgent_lane_taken |= lane_need[lane];
      end
    end

    // Grant the lookup groups against the urgent requesters
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      leader_grant[p] = leader_trial[p] && !(|(lookup_need[p] & urgent_lane_taken));
    end

    // Let a later member of a group join its leader. It needs the same ports,
    // so it never wins them itself.
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      group_grant[p] = leader_grant[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (lookup_valid_i[p] && leader_grant[q] && identical[q][p]) begin
          group_grant[p] = 1'b1;
        end
      end
    end

    // Grant the other thread lanes, which wait for every lookup candidate of
    // their ports
    lane_taken = urgent_lane_taken;
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_low_grant[lane] = !lane_shares[lane] && lane_req_i[lane].valid &&
          !lane_req_i[lane].urgent && !(|(lane_need[lane] & (walk_taken | candidate_need)));
      if (lane_low_grant[lane]) begin
        lane_taken |= lane_need[lane];
      end
    end

    // Grant a walk operation that is not urgent last
    walk_low_grant = lane_req_i[WalkLane].valid && !lane_req_i[WalkLane].urgent &&
        !(|(lane_need[WalkLane] & (candidate_need | lane_taken)));
  end

  // Merge the grants
  always_comb begin
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      lane_grant_o[lane] = lane_shares[lane] || lane_urgent_grant[lane] || lane_low_grant[lane];
      lane_ride_o[lane]  = lane_shares[lane];
    end
    lane_grant_o[WalkLane] = walk_urgent || walk_low_grant;
    lane_ride_o[WalkLane]  = 1'b0;
    lookup_grant_o         = group_grant;
    lookup_read_o          = leader_grant;
  end

  // Drive the meta read ports from their winners
  read_mask_t read_taken;

  always_comb begin
    read_taken = lane_taken | (lane_grant_o[WalkLane] ? lane_need[WalkLane] : '0);
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_grant[p]) begin
        read_taken |= lookup_need[p];
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumReadCopies; c++) begin
      for (int unsigned hb = 0; hb < NumHalfBanks; hb++) begin
        meta_rd_en_o[c][hb]  = read_taken[c*NumHalfBanks+hb];
        meta_rd_row_o[c][hb] = '0;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (lane_need[lane][c*NumHalfBanks+hb] && lane_grant_o[lane] && !lane_ride_o[lane]) begin
            meta_rd_row_o[c][hb] |= lane_row[lane];
          end
        end
        for (int unsigned p = 0; p < NumLookupPorts; p++) begin
          if (leader_grant[p] && lookup_need[p][c*NumHalfBanks+hb]) begin
            meta_rd_row_o[c][hb] |= lookup_row[p];
          end
        end
      end
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Count the claims on every read port
  logic       read_port_twice;
  read_mask_t read_claimed;

  always_comb begin
    read_port_twice = 1'b0;
    read_claimed = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_grant_o[lane] && !lane_ride_o[lane]) begin
        read_port_twice |= |(read_claimed & lane_need[lane]);
        read_claimed |= lane_need[lane];
      end
    end
    for (int unsigned p = 0; p < NumLookupPorts; p++) begin
      if (leader_grant[p]) begin
        read_port_twice |= |(read_claimed & lookup_need[p]);
        read_claimed |= lookup_need[p];
      end
    end
  end

  a_read_port_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_port_twice);

  a_read_enable_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_mask_t'(meta_rd_en_o) == read_claimed);

  a_urgent_walk_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_req_i[WalkLane].valid && lane_req_i[WalkLane].urgent |-> lane_grant_o[WalkLane]);

  a_walk_never_rides :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_ride_o[WalkLane]);

  // The flat leader choice holds only while overlapping requests need the
  // same ports
  for (genvar p = 0; p < NumLookupPorts; p++) begin : g_port_assert
    for (genvar q = 0; q < p; q++) begin : g_lower
      a_overlap_same_need :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          overlap[q][p] |-> lookup_need[q] == lookup_need[p]);
    end

    a_read_by_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_read_o[p] |-> lookup_grant_o[p] && lookup_valid_i[p]);
  end

  // Recheck every shared read against the final lookup grants
  logic [NumThreads-1:0] ride_on_winner;

  always_comb begin
    for (int unsigned lane = 0; lane < NumThreads; lane++) begin
      ride_on_winner[lane] = 1'b0;
      for (int unsigned p = 0; p < NumLookupPorts; p++) begin
        if (leader_grant[p] && (lane_need[lane] & ~lookup_need[p]) == '0 &&
            lane_row[lane] == lookup_row[p] && lane_req_i[lane].tag == lookup_tag_i[p] &&
            lane_req_i[lane].domain == lookup_domain_i[p]) begin
          ride_on_winner[lane] = 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < NumThreads; lane++) begin : g_thread_lane_assert
    // Lane T is the only writer and reader of copy T among the lanes
    a_thread_lane_own_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_req_i[lane].valid |-> lane_req_i[lane].copy == 1'(lane));

    a_ride_on_winning_lookup :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_ride_o[lane] |-> ride_on_winner[lane]);

    // An urgent lane loses only to an urgent walk operation
    a_urgent_lane_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_req_i[lane].valid && lane_req_i[lane].urgent && !walk_urgent |-> lane_grant_o[lane]);

    a_unread_lane_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_req_i[lane].valid && !lane_req_i[lane].read |->
        lane_grant_o[lane] && !lane_ride_o[lane]);
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_assert
    a_lane_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_grant_o[lane] |-> lane_req_i[lane].valid);

    a_ride_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_ride_o[lane] |-> lane_grant_o[lane] && lane_req_i[lane].read);
  end
`endif

endmodule
