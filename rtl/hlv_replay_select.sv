// Replay request select

module hlv_replay_select
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned Entries = hlv_replay_entries(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumThreads-1:0][Entries-1:0] pending_i,
    // Bits above the wrap bit are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input hlv_replay_rob_t [NumThreads-1:0] barrier_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hlv_replay_request_t [NumSlots-1:0] request_o,
    input logic [NumSlots-1:0] ready_i,
    output hlv_replay_accept_t [NumSlots-1:0] accept_o,
    output hlv_replay_events_t [NumThreads-1:0] events_o
);

  localparam int unsigned IndexBits = Cfg.RobIndexBits;
  localparam int unsigned GroupBits = Cfg.GroupBits;
  localparam int unsigned GroupSize = 1 << GroupBits;
  localparam int unsigned GroupIndexBits = IndexBits - GroupBits;
  localparam int unsigned NumGroups = 1 << GroupIndexBits;
  localparam int unsigned CountBits = $clog2(NumSlots + 1);
  localparam int unsigned PrioritySlots = NumSlots - 1;
  localparam int unsigned NumRanges = 2;

  // One pick per outcome of the late flags: first range, second range, lower part
  localparam int unsigned LateBits = NumRanges + 1;
  localparam int unsigned NumLateCases = 1 << LateBits;

  typedef logic [GroupSize-1:0] group_mask_t;
  typedef logic [GroupBits-1:0] offset_t;
  typedef logic [GroupIndexBits-1:0] group_index_t;
  typedef logic [IndexBits-1:0] index_t;
  typedef logic [NumGroups-1:0] group_flags_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [LateBits-1:0] late_t;

  // Saturating count of set bits as a thermometer code: bit k means at least
  // k + 1, so one more than the slots tells whether anything is left over
  typedef logic [NumSlots:0] tally_t;

  // A range is one group, held one-hot, and the part of it that is taken.
  // The upper and lower parts split the group at the barrier's offset of the
  // cycle in which the range was picked.
  typedef enum logic [1:0] {
    RangeNone,
    RangeFull,
    RangeUpper,
    RangeLower
  } range_kind_t;

  typedef struct packed {
    group_flags_t select;
    range_kind_t  kind;
    logic         wrap;
  } range_t;

  typedef range_t [NumRanges-1:0] ranges_t;
  typedef group_flags_t [1:0] flag_pair_t;

  // Saturating count of set flags: bit 0 at least one, bit 1 at least two
  typedef logic [1:0] pair_count_t;

  if (GroupBits < 1 || GroupBits >= IndexBits) begin : g_group_bits_check
    $error("hlv_replay_select needs 1 <= GroupBits < RobIndexBits");
  end

  // Add two tallies
  function automatic tally_t tally_add(tally_t a, tally_t b);
    tally_t sum;
    sum = a | b;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      for (int unsigned j = 0; i + j < NumSlots; j++) begin
        sum[i+j+1] |= a[i] && b[j];
      end
    end
    return sum;
  endfunction

  // Decode a tally into exactly k set bits
  function automatic tally_t tally_exact(tally_t tally);
    tally_t exact;
    exact[0] = !tally[0];
    for (int unsigned k = 1; k <= NumSlots; k++) begin
      exact[k] = tally[k-1] && !tally[k];
    end
    return exact;
  endfunction

  function automatic pair_count_t pair_add(pair_count_t a, pair_count_t b);
    return {a[1] || b[1] || (a[0] && b[0]), a[0] || b[0]};
  endfunction

  // Keep the lowest two set flags. A prefix tree counts the flags below each
  // group.
  function automatic flag_pair_t lowest_two(group_flags_t flags);
    pair_count_t [NumGroups-1:0] count;
    flag_pair_t lowest;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      count[g] = {1'b0, flags[g]};
    end
    for (int unsigned level = 0; level < GroupIndexBits; level++) begin
      for (int g = NumGroups - 1; g >= (1 << level); g--) begin
        count[g] = pair_add(count[g], count[g-(1<<level)]);
      end
    end
    lowest[0][0] = flags[0];
    lowest[1][0] = 1'b0;
    for (int unsigned g = 1; g < NumGroups; g++) begin
      lowest[0][g] = flags[g] && !count[g-1][0];
      lowest[1][g] = flags[g] && count[g-1][0] && !count[g-1][1];
    end
    return lowest;
  endfunction

  function automatic rob_id_t entry_rob_id(logic wrap, group_index_t group, offset_t offset);
    return rob_id_t'({wrap, group, offset});
  endfunction

  // Pick the first two ranges in age order from the barrier: the upper part
  // of the barrier's group, the groups above it, those below it, and last the
  // lower part. A flag of the barrier's group stands for its upper part.
  function automatic ranges_t first_ranges(group_flags_t flags, logic lower, logic wrap,
                                           group_flags_t barrier_group_select,
                                           group_flags_t at_or_above);
    flag_pair_t ahead;
    flag_pair_t behind;
    range_t ahead_first;
    range_t ahead_second;
    range_t behind_first;
    range_t behind_second;
    range_t lower_part;
    ranges_t ranges;
    ahead = lowest_two(flags & at_or_above);
    behind = lowest_two(flags & ~at_or_above);

    // List the ranges that can come first or second
    ahead_first = '{
        select: ahead[0],
        kind: (ahead[0] & barrier_group_select) != '0 ? RangeUpper : RangeFull,
        wrap: wrap
    };
    ahead_second = '{select: ahead[1], kind: RangeFull, wrap: wrap};
    behind_first = '{select: behind[0], kind: RangeFull, wrap: !wrap};
    behind_second = '{select: behind[1], kind: RangeFull, wrap: !wrap};
    lower_part = '{select: barrier_group_select, kind: RangeLower, wrap: !wrap};

    // Take the first two that hold entries
    ranges = '0;
    if (ahead[0] != '0) begin
      ranges[0] = ahead_first;
      if (ahead[1] != '0) begin
        ranges[1] = ahead_second;
      end else if (behind[0] != '0) begin
        ranges[1] = behind_first;
      end else if (lower) begin
        ranges[1] = lower_part;
      end
    end else if (behind[0] != '0) begin
      ranges[0] = behind_first;
      if (behind[1] != '0) begin
        ranges[1] = behind_second;
      end else if (lower) begin
        ranges[1] = lower_part;
      end
    end else if (lower) begin
      ranges[0] = lower_part;
    end
    return ranges;
  endfunction

  // Range registers, written by stage 1
  ranges_t     [NumThreads-1:0]                range_q;
  offset_t     [NumThreads-1:0]                split_q;
  logic                                        priority_q;

  // Expand the parts of the registered ranges
  group_mask_t [NumThreads-1:0][NumRanges-1:0] range_mask;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned r = 0; r < NumRanges; r++) begin
        unique case (range_q[t][r].kind)
          RangeFull: range_mask[t][r] = '1;
          RangeUpper: range_mask[t][r] = group_mask_t'('1) << split_q[t];
          RangeLower: range_mask[t][r] = ~(group_mask_t'('1) << split_q[t]);
          default: range_mask[t][r] = '0;
        endcase
      end
    end
  end

  // Stage 2

  // Read the pending bits of each range
  group_mask_t  [NumThreads-1:0][NumRanges-1:0] range_pending;
  group_index_t [NumThreads-1:0][NumRanges-1:0] range_group;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned r = 0; r < NumRanges; r++) begin
        range_pending[t][r] = '0;
        range_group[t][r]   = '0;
        for (int unsigned g = 0; g < NumGroups; g++) begin
          if (range_q[t][r].select[g]) begin
            range_pending[t][r] |= pending_i[t][g*GroupSize+:GroupSize];
            range_group[t][r] |= group_index_t'(g);
          end
        end
        range_pending[t][r] &= range_mask[t][r];
      end
    end
  end

  // Rank the candidates of each range, lowest index first. A prefix tree
  // counts the pending entries at and below each one.
  tally_t      [NumThreads-1:0][NumRanges-1:0][GroupSize-1:0] tally;
  tally_t      [NumThreads-1:0][NumRanges-1:0]                range_total;
  group_mask_t [NumThreads-1:0][NumRanges-1:0][ NumSlots-1:0] candidate;
  offset_t     [NumThreads-1:0][NumRanges-1:0][ NumSlots-1:0] candidate_offset;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned r = 0; r < NumRanges; r++) begin
        for (int unsigned o = 0; o < GroupSize; o++) begin
          tally[t][r][o] = tally_t'(range_pending[t][r][o]);
        end
        for (int unsigned level = 0; level < GroupBits; level++) begin
          for (int o = GroupSize - 1; o >= (1 << level); o--) begin
            tally[t][r][o] = tally_add(tally[t][r][o], tally[t][r][o-(1<<level)]);
          end
        end
        range_total[t][r] = tally[t][r][GroupSize-1];

        // Candidate n is a pending entry with n entries pending below it
        for (int unsigned n = 0; n < NumSlots; n++) begin
          candidate[t][r][n][0] = range_pending[t][r][0] && n == 0;
          for (int unsigned o = 1; o < GroupSize; o++) begin
            candidate[t][r][n][o] = range_pending[t][r][o] &&
                (n == 0 ? !tally[t][r][o-1][0] : tally[t][r][o-1][n-1] && !tally[t][r][o-1][n]);
          end
          candidate_offset[t][r][n] = '0;
          for (int unsigned o = 0; o < GroupSize; o++) begin
            if (candidate[t][r][n][o]) begin
              candidate_offset[t][r][n] |= offset_t'(o);
            end
          end
        end
      end
    end
  end

  // Queue the second range's candidates behind the first range's
  tally_t  [NumThreads-1:0]               total;
  tally_t  [NumThreads-1:0]               first_exact;
  logic    [NumThreads-1:0][NumSlots-1:0] in_second;
  offset_t [NumThreads-1:0][NumSlots-1:0] merged_offset;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      total[t] = tally_add(range_total[t][0], range_total[t][1]);
      first_exact[t] = tally_exact(range_total[t][0]);
      for (int unsigned n = 0; n < NumSlots; n++) begin
        in_second[t][n] = !range_total[t][0][n];
        merged_offset[t][n] = '0;
        if (in_second[t][n]) begin
          for (int unsigned k = 0; k <= n; k++) begin
            if (first_exact[t][k]) begin
              merged_offset[t][n] |= candidate_offset[t][1][n-k];
            end
          end
        end else begin
          merged_offset[t][n] = candidate_offset[t][0][n];
        end
      end
    end
  end

  // Share the slots between the threads. The priority thread shows at most
  // three when both have candidates, and the other thread fills the rest.
  logic                                   both_threads;
  logic   [NumThreads-1:0][ NumSlots-1:0] show;
  logic   [NumThreads-1:0][ NumSlots-1:0] show_second;
  tally_t [NumThreads-1:0][NumRanges-1:0] taken;
  count_t [NumThreads-1:0]                shown_count;

  always_comb begin
    both_threads = total[0][0] && total[1][0];
    for (int unsigned t = 0; t < NumThreads; t++) begin
      shown_count[t] = '0;
      for (int unsigned n = 0; n < NumSlots; n++) begin
        if (priority_q == 1'(t)) begin
          show[t][n] = total[t][n] && (!both_threads || n < PrioritySlots);
        end else begin
          show[t][n] = total[t][n] && (!both_threads || n + PrioritySlots < NumSlots ||
                                       !total[1-t][NumSlots-1-n]);
        end
        if (show[t][n]) begin
          shown_count[t] += count_t'(1);
        end
      end

      // Candidate m of the second range takes the slot after the first range's
      for (int unsigned m = 0; m < NumSlots; m++) begin
        show_second[t][m] = 1'b0;
        for (int unsigned k = 0; k + m < NumSlots; k++) begin
          show_second[t][m] |= first_exact[t][k] && show[t][k+m];
        end
      end

      // Count the entries shown from each range
      taken[t][0] = {1'b0, show[t] & range_total[t][0][NumSlots-1:0]};
      taken[t][1] = {1'b0, show_second[t]};
    end
  end

  // Fill the slots with thread 0 from the bottom and thread 1 from the top
  function automatic rob_id_t candidate_rob_id(
      ranges_t ranges, group_index_t [NumRanges-1:0] groups, logic second, offset_t offset);
    return second ? entry_rob_id(ranges[1].wrap, groups[1], offset) :
        entry_rob_id(ranges[0].wrap, groups[0], offset);
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      request_o[s] = '0;
      if (show[0][s]) begin
        request_o[s].valid = 1'b1;
        request_o[s].thread = 1'b0;
        request_o[s].rob_id =
            candidate_rob_id(range_q[0], range_group[0], in_second[0][s], merged_offset[0][s]);
      end else if (show[1][NumSlots-1-s]) begin
        request_o[s].valid = 1'b1;
        request_o[s].thread = 1'b1;
        request_o[s].rob_id = candidate_rob_id(
            range_q[1], range_group[1], in_second[1][NumSlots-1-s], merged_offset[1][NumSlots-1-s]);
      end
    end
  end

  // Return the handshakes
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      events_o[t] = '0;
      events_o[t].requested = 3'(shown_count[t]);
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      accept_o[s].valid  = request_o[s].valid && ready_i[s];
      accept_o[s].thread = request_o[s].thread;
      accept_o[s].rob_id = request_o[s].rob_id;
      if (accept_o[s].valid) begin
        events_o[request_o[s].thread].accepted += 3'd1;
      end
    end
  end

  // Stage 1

  // Split the barrier's group at the barrier. Without a barrier the order
  // starts at entry 0, and entry 0 is taken as wrap bit 0.
  index_t       [NumThreads-1:0] barrier_index;
  logic         [NumThreads-1:0] barrier_wrap;
  group_index_t [NumThreads-1:0] barrier_group;
  group_flags_t [NumThreads-1:0] barrier_select;
  group_flags_t [NumThreads-1:0] from_barrier_group;
  group_mask_t  [NumThreads-1:0] upper_mask;
  group_mask_t  [NumThreads-1:0] lower_mask;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      barrier_index[t] = barrier_i[t].valid ? barrier_i[t].rob_id[IndexBits-1:0] : '0;
      barrier_wrap[t] = barrier_i[t].valid && barrier_i[t].rob_id[IndexBits];
      barrier_group[t] = barrier_index[t][IndexBits-1:GroupBits];
      barrier_select[t] = group_flags_t'(1) << barrier_group[t];
      from_barrier_group[t] = group_flags_t'('1) << barrier_group[t];
      upper_mask[t] = group_mask_t'('1) << barrier_index[t][GroupBits-1:0];
      lower_mask[t] = ~upper_mask[t];
    end
  end

  // Flag the ranges holding pending entries outside the registered ranges.
  // Entries of the registered ranges not shown in this cycle only become
  // known late, so the pick is made for every outcome and chosen last.
  group_mask_t  [NumThreads-1:0][NumGroups-1:0] registered_mask;
  group_flags_t [NumThreads-1:0]                outside_flags;
  group_mask_t  [NumThreads-1:0]                barrier_outside;
  group_flags_t [NumThreads-1:0]                early_flags;
  logic         [NumThreads-1:0]                early_lower;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      barrier_outside[t] = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        registered_mask[t][g] = '0;
        for (int unsigned r = 0; r < NumRanges; r++) begin
          if (range_q[t][r].select[g]) begin
            registered_mask[t][g] |= range_mask[t][r];
          end
        end
        outside_flags[t][g] = |(pending_i[t][g*GroupSize+:GroupSize] & ~registered_mask[t][g]);
        if (barrier_select[t][g]) begin
          barrier_outside[t] |= pending_i[t][g*GroupSize+:GroupSize] & ~registered_mask[t][g];
        end
      end
      early_lower[t] = |(barrier_outside[t] & lower_mask[t]);
      early_flags[t] = (outside_flags[t] & ~barrier_select[t]) |
          (|(barrier_outside[t] & upper_mask[t]) ? barrier_select[t] : '0);
    end
  end

  // Pick both ranges for every outcome of the late flags
  ranges_t [NumThreads-1:0][NumLateCases-1:0] ranges_case;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned c = 0; c < NumLateCases; c++) begin
        group_flags_t flags;
        late_t late;
        late  = late_t'(c);
        flags = early_flags[t];
        for (int unsigned r = 0; r < NumRanges; r++) begin
          if (late[r]) begin
            flags |= range_q[t][r].select;
          end
        end
        ranges_case[t][c] = first_ranges(
          flags,
          early_lower[t] || late[NumRanges],
          barrier_wrap[t],
          barrier_select[t],
          from_barrier_group[t]
        );
      end
    end
  end

  // Count the entries of each range below the barrier's offset, for a range
  // in the barrier's group
  tally_t [NumThreads-1:0][NumRanges-1:0] below_count;
  logic   [NumThreads-1:0][NumRanges-1:0] upper_any;
  logic   [NumThreads-1:0][NumRanges-1:0] same_group;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned r = 0; r < NumRanges; r++) begin
        below_count[t][r] = '0;
        for (int unsigned o = 1; o < GroupSize; o++) begin
          if (barrier_index[t][GroupBits-1:0] == offset_t'(o)) begin
            below_count[t][r] = tally[t][r][o-1];
          end
        end
        upper_any[t][r]  = |(range_pending[t][r] & upper_mask[t]);
        same_group[t][r] = (range_q[t][r].select & barrier_select[t]) != '0;
      end
    end
  end

  // Resolve with the entries of the ranges not shown in this cycle. Shown
  // entries are the lowest of their range, so counts tell which parts of a
  // range are left.
  logic    [NumThreads-1:0][NumRanges-1:0] left_any;
  logic    [NumThreads-1:0][NumRanges-1:0] left_below;
  late_t   [NumThreads-1:0]                late_flags;
  ranges_t [NumThreads-1:0]                range_d;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      late_flags[t] = '0;
      for (int unsigned r = 0; r < NumRanges; r++) begin
        left_any[t][r]   = |(range_total[t][r] & ~taken[t][r]);
        left_below[t][r] = |(below_count[t][r] & ~taken[t][r]);
        if (same_group[t][r]) begin
          late_flags[t][r] = upper_any[t][r] && left_any[t][r];
          late_flags[t][NumRanges] |= left_below[t][r];
        end else begin
          late_flags[t][r] = left_any[t][r];
        end
      end
      range_d[t] = ranges_case[t][late_flags[t]];
    end
  end

  // Register the ranges and alternate the priority. Priority resets to thread
  // 1, so the first edge out of reset hands it to thread 0 for the first
  // cycle in which ready is high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q    <= '0;
      split_q    <= '0;
      priority_q <= 1'b1;
    end else begin
      range_q <= range_d;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        split_q[t] <= barrier_index[t][GroupBits-1:0];
      end
      priority_q <= ~priority_q;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  localparam rob_id_t UsedIdBits = rob_id_t'((2 << IndexBits) - 1);

  // Scan the candidates of each thread in order: first range, then second,
  // lowest index first
  int unsigned                  candidate_count[NumThreads];
  rob_id_t     [NumThreads-1:0] oldest_id;
  logic        [NumThreads-1:0] oldest_shown;
  int unsigned                  thread_shown   [NumThreads];
  logic        [  NumSlots-1:0] in_range;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      candidate_count[t] = 0;
      oldest_id[t] = '0;
      for (int r = NumRanges - 1; r >= 0; r--) begin
        for (int g = NumGroups - 1; g >= 0; g--) begin
          for (int o = GroupSize - 1; o >= 0; o--) begin
            if (range_q[t][r].select[g] && range_mask[t][r][o] && pending_i[t][g*GroupSize+o]) begin
              candidate_count[t]++;
              oldest_id[t] = rob_id_t'({range_q[t][r].wrap, index_t'(g * GroupSize + o)});
            end
          end
        end
      end
      oldest_shown[t] = 1'b0;
      thread_shown[t] = 0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (request_o[s].valid && request_o[s].thread == 1'(t)) begin
          thread_shown[t]++;
          if (request_o[s].rob_id == oldest_id[t]) begin
            oldest_shown[t] = 1'b1;
          end
        end
      end
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      in_range[s] = 1'b0;
      for (int unsigned r = 0; r < NumRanges; r++) begin
        if (range_q[request_o[s].thread][r].wrap == request_o[s].rob_id[IndexBits] &&
            range_q[request_o[s].thread][r].select[request_o[s].rob_id[IndexBits-1:GroupBits]] &&
            range_mask[request_o[s].thread][r][request_o[s].rob_id[GroupBits-1:0]]) begin
          in_range[s] = 1'b1;
        end
      end
    end
  end

  // A range lies in one group, the second only behind a first, and two
  // ranges of one group do not overlap
  for (genvar t = 0; t < NumThreads; t++) begin : g_range_assert
    for (genvar r = 0; r < NumRanges; r++) begin : g_range
      a_range_one_group :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
          range_q[t][r].select
      ) && (range_q[t][r].kind == RangeNone) == (range_q[t][r].select == '0));
    end

    a_second_behind_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        range_q[t][1].select != '0 |-> range_q[t][0].select != '0);

    a_ranges_disjoint :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        range_q[t][0].select == range_q[t][1].select |->
        (range_mask[t][0] & range_mask[t][1]) == '0);
  end

  a_both_threads_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate_count[0] != 0 && candidate_count[1] != 0 |->
      thread_shown[0] != 0 && thread_shown[1] != 0);

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_assert
    a_oldest_shown :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        thread_shown[t] != 0 |-> oldest_shown[t]);

    a_shown_has_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) thread_shown[t] <= candidate_count[t]);

    a_full_rate_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        candidate_count[t] >= NumSlots && candidate_count[1-t] == 0 |->
        thread_shown[t] == NumSlots);
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_assert
    a_request_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_o[s].valid |->
        pending_i[request_o[s].thread][request_o[s].rob_id[IndexBits-1:0]] &&
        (request_o[s].rob_id & ~UsedIdBits) == '0);

    a_request_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) request_o[s].valid |-> in_range[s]);

    a_accept_handshake :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept_o[s].valid == (request_o[s].valid && ready_i[s]) &&
        accept_o[s].thread == request_o[s].thread && accept_o[s].rob_id == request_o[s].rob_id);

    for (genvar r = 0; r < s; r++) begin : g_lower_slot
      a_request_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          request_o[s].valid && request_o[r].valid |->
          request_o[s].thread != request_o[r].thread ||
          request_o[s].rob_id != request_o[r].rob_id);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
