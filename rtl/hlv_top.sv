// Houilles-LVP top level

module hlv_top
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    parameter type lookup_req_t = hlv_lookup_req_t,
    parameter type lookup_rsp_t = hlv_lookup_rsp_t,
    parameter type wb_req_t = hlv_wb_req_t,
    parameter type mispredict_t = hlv_mispredict_t,
    parameter type commit_req_t = hlv_commit_req_t,
    parameter type flush_req_t = hlv_flush_req_t
) (
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the asynchronous reset
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                             ready_o,
    input  lookup_req_t [NumLookupPorts-1:0] lookup_req_i,
    output lookup_rsp_t [NumLookupPorts-1:0] lookup_rsp_o,
    input  wb_req_t     [    NumWbPorts-1:0] wb_req_i,
    output mispredict_t [    NumThreads-1:0] mispredict_o,
    input  commit_req_t [NumCommitPorts-1:0] commit_req_i,
    input  flush_req_t  [    NumThreads-1:0] flush_req_i,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic        [   ApbAddrBits-1:0] paddr_i,
    input  logic        [   ApbDataBits-1:0] pwdata_i,
    input  logic        [ ApbDataBits/8-1:0] pstrb_i,
    input  logic        [               2:0] pprot_i,
    output logic                             pready_o,
    output logic        [   ApbDataBits-1:0] prdata_o,
    output logic                             pslverr_o
);

  localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg);
  localparam int unsigned RowBits = hlv_row_bits(Cfg);
  localparam int unsigned OccupancyBits = $clog2(NumWays * (1 << Cfg.SetBits) + 1);

  // Port gating while the block is not ready
  lookup_req_t [NumLookupPorts-1:0] lookup_req;
  wb_req_t     [    NumWbPorts-1:0] wb_req;
  commit_req_t [NumCommitPorts-1:0] commit_req;
  flush_req_t  [    NumThreads-1:0] flush_req;

  always_comb begin
    lookup_req = lookup_req_i;
    wb_req = wb_req_i;
    commit_req = commit_req_i;
    flush_req = flush_req_i;
    for (int port = 0; port < NumLookupPorts; port++) begin
      lookup_req[port].valid = lookup_req_i[port].valid && ready_o;
    end
    for (int port = 0; port < NumWbPorts; port++) begin
      wb_req[port].valid = wb_req_i[port].valid && ready_o;
    end
    for (int port = 0; port < NumCommitPorts; port++) begin
      commit_req[port].valid = commit_req_i[port].valid && ready_o;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      flush_req[thread].valid = flush_req_i[thread].valid && ready_o;
    end
  end

  // Modes and context
  hlv_mode_t mode;
  logic init_busy;
  logic [NumDomains-1:0] suppress;
  logic init_meta;
  logic init_counter;
  logic [CounterRowBits-1:0] init_row;
  logic partition_clear;
  hlv_walk_req_t walk_req;
  logic walk_issue;
  logic walk_busy;

  // Lookup to VPQ
  hlv_vpq_alloc_t [NumLookupPorts-1:0] vpq_alloc;
  logic [NumLookupPorts-1:0] vpq_grant;
  logic [NumLookupPorts-1:0][VpqIdxBits-1:0] vpq_idx;
  hlv_vpq_result_t [NumLookupPorts-1:0] vpq_result;

  // Validation to VPQ
  logic [NumWbPorts-1:0][VpqIdxBits-1:0] view_idx;
  hlv_vpq_view_t [NumWbPorts-1:0] view;
  hlv_vpq_wb_t [NumWbPorts-1:0] vpq_wb;

  // VPQ to training
  hlv_train_push_t [NumCommitPorts-1:0] train_push;

  // Training lanes and the arbiter
  hlv_lane_req_t [NumLanes-1:0] lane_req;
  logic [NumLanes-1:0] lane_grant;
  logic [NumLanes-1:0] lane_ride;
  hlv_lane_value_read_t [NumLanes-1:0] lane_value_read;

  // Table read ports
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] meta_rd_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row;
  hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits:0] value_rd_row;
  hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data;

  // Table writes, copy T from lane T only, and the lookups' copy of them
  hlv_hb_write_t [NumReadCopies-1:0][NumHalfBanks-1:0] table_write;
  hlv_line_write_t [NumReadCopies-1:0] lookup_write;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] lookup_meta_en;
  logic [NumReadCopies-1:0][NumHalfBanks-1:0] lookup_value_en;

  // Line flops
  logic [NumLookupPorts-1:0][MaxSetBits-1:0] lookup_flags_set;
  hlv_line_flags_t [NumLookupPorts-1:0] lookup_flags;
  logic [NumLanes-1:0][MaxSetBits-1:0] lane_flags_set;
  hlv_line_flags_t [NumLanes-1:0] lane_flags;
  hlv_line_change_t [NumLanes-1:0] line_change;

  // Counter arrays
  logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] lookup_counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0][CounterRowBits-1:0]
      lookup_counter_rd_row;
  hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] lookup_counter_rd_data;
  logic [NumThreads-1:0][NumSlots-1:0] train_counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][CounterRowBits-1:0] train_counter_rd_row;
  hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0] train_counter_rd_data;
  logic [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0] counter_rd_en;
  logic [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0][CounterRowBits-1:0] counter_rd_row;
  hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0] counter_rd_data;
  hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write;

  // Lookup to confidence
  hlv_conf_req_t [NumLookupPorts-1:0] conf_req;
  logic [NumLookupPorts-1:0] conf_predict;
  logic [NumLookupPorts-1:0][SlotBits-1:0] conf_slot;

  // Training to allocation
  hlv_victim_req_t [NumThreads-1:0] victim_req;
  hlv_victim_rsp_t [NumThreads-1:0] victim_rsp;
  hlv_nru_touch_t [NumThreads-1:0] nru_touch;
  logic [NumThreads-1:0][OccupancyBits-1:0] occupancy;

  // Events
  hlv_lookup_event_t [NumLookupPorts-1:0] lookup_event;
  hlv_commit_event_t [NumCommitPorts-1:0] commit_event;
  hlv_wb_error_event_t [NumWbPorts-1:0] wb_error_event;
  hlv_train_event_t [NumThreads-1:0] train_event;

  // Counter copies: lookup ports take copies 0 to 2, training takes copy 3
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        for (int port = 0; port < NumLookupPorts; port++) begin
          counter_rd_en[thread][slot][port] = lookup_counter_rd_en[thread][slot][port];
          counter_rd_row[thread][slot][port] = lookup_counter_rd_row[thread][slot][port];
          lookup_counter_rd_data[thread][slot][port] = counter_rd_data[thread][slot][port];
        end
        counter_rd_en[thread][slot][TrainCounterCopy] = train_counter_rd_en[thread][slot];
        counter_rd_row[thread][slot][TrainCounterCopy] = train_counter_rd_row[thread][slot];
        train_counter_rd_data[thread][slot] = counter_rd_data[thread][slot][TrainCounterCopy];
      end
    end
  end

  hlv_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .ready_o          (ready_o),
      .mode_o           (mode),
      .init_busy_o      (init_busy),
      .suppress_o       (suppress),
      .partition_clear_o(partition_clear),
      .init_meta_o      (init_meta),
      .init_counter_o   (init_counter),
      .init_row_o       (init_row),
      .walk_req_o       (walk_req),
      .walk_issue_i     (walk_issue),
      .walk_busy_i      (walk_busy),
      .lookup_event_i   (lookup_event),
      .commit_event_i   (commit_event),
      .wb_error_event_i (wb_error_event),
      .train_event_i    (train_event),
      .occupancy_i      (occupancy)
  );

  hlv_lookup #(
      .Cfg         (Cfg),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t),
      .flush_req_t (flush_req_t)
  ) u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_req_i     (lookup_req),
      .lookup_rsp_o     (lookup_rsp_o),
      .flush_req_i      (flush_req),
      .mode_i           (mode),
      .init_busy_i      (init_busy),
      .suppress_i       (suppress),
      .vpq_alloc_o      (vpq_alloc),
      .vpq_grant_i      (vpq_grant),
      .vpq_idx_i        (vpq_idx),
      .vpq_result_o     (vpq_result),
      .lane_req_i       (lane_req),
      .lane_grant_o     (lane_grant),
      .lane_ride_o      (lane_ride),
      .lane_value_read_i(lane_value_read),
      .meta_rd_en_o     (meta_rd_en),
      .meta_rd_row_o    (meta_rd_row),
      .meta_rd_data_i   (meta_rd_data),
      .value_rd_en_o    (value_rd_en),
      .value_rd_row_o   (value_rd_row),
      .value_rd_data_i  (value_rd_data),
      .line_write_i     (lookup_write),
      .line_meta_en_i   (lookup_meta_en),
      .line_value_en_i  (lookup_value_en),
      .flags_set_o      (lookup_flags_set),
      .flags_i          (lookup_flags),
      .conf_req_o       (conf_req),
      .conf_predict_i   (conf_predict),
      .conf_slot_i      (conf_slot),
      .lookup_event_o   (lookup_event)
  );

  hlv_conf #(
      .Cfg(Cfg)
  ) u_conf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .conf_req_i       (conf_req),
      .conf_predict_o   (conf_predict),
      .conf_slot_o      (conf_slot),
      .counter_rd_en_o  (lookup_counter_rd_en),
      .counter_rd_row_o (lookup_counter_rd_row),
      .counter_rd_data_i(lookup_counter_rd_data),
      .counter_write_i  (counter_write)
  );

  hlv_vpq #(
      .Cfg         (Cfg),
      .commit_req_t(commit_req_t),
      .flush_req_t (flush_req_t)
  ) u_vpq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (vpq_alloc),
      .grant_o       (vpq_grant),
      .idx_o         (vpq_idx),
      .result_i      (vpq_result),
      .flush_req_i   (flush_req),
      .view_idx_i    (view_idx),
      .view_o        (view),
      .wb_i          (vpq_wb),
      .commit_req_i  (commit_req),
      .train_push_o  (train_push),
      .commit_event_o(commit_event)
  );

  hlv_validate #(
      .Cfg         (Cfg),
      .wb_req_t    (wb_req_t),
      .mispredict_t(mispredict_t),
      .flush_req_t (flush_req_t)
  ) u_validate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wb_req_i        (wb_req),
      .flush_req_i     (flush_req),
      .view_idx_o      (view_idx),
      .view_i          (view),
      .wb_o            (vpq_wb),
      .mispredict_o    (mispredict_o),
      .wb_error_event_o(wb_error_event)
  );

  hlv_train #(
      .Cfg(Cfg)
  ) u_train (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mode_i           (mode),
      .init_busy_i      (init_busy),
      .suppress_i       (suppress),
      .push_i           (train_push),
      .lane_req_o       (lane_req),
      .lane_grant_i     (lane_grant),
      .lane_ride_i      (lane_ride),
      .lane_value_read_o(lane_value_read),
      .meta_rd_data_i   (meta_rd_data),
      .value_rd_data_i  (value_rd_data),
      .table_write_o    (table_write),
      .lookup_write_o   (lookup_write),
      .lookup_meta_en_o (lookup_meta_en),
      .lookup_value_en_o(lookup_value_en),
      .counter_rd_en_o  (train_counter_rd_en),
      .counter_rd_row_o (train_counter_rd_row),
      .counter_rd_data_i(train_counter_rd_data),
      .counter_write_o  (counter_write),
      .lane_flags_set_o (lane_flags_set),
      .lane_flags_i     (lane_flags),
      .line_change_o    (line_change),
      .victim_req_o     (victim_req),
      .victim_rsp_i     (victim_rsp),
      .nru_touch_o      (nru_touch),
      .walk_req_i       (walk_req),
      .walk_issue_o     (walk_issue),
      .walk_busy_o      (walk_busy),
      .train_event_o    (train_event)
  );

  hlv_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_flags_set_i(lookup_flags_set),
      .lookup_flags_o    (lookup_flags),
      .lane_flags_set_i  (lane_flags_set),
      .lane_flags_o      (lane_flags),
      .line_change_i     (line_change),
      .partition_clear_i (partition_clear),
      .victim_req_i      (victim_req),
      .victim_rsp_o      (victim_rsp),
      .nru_touch_i       (nru_touch),
      .occupancy_o       (occupancy)
  );

  hlv_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i            (clk_i),
      .meta_rd_en_i     (meta_rd_en),
      .meta_rd_row_i    (meta_rd_row),
      .meta_rd_data_o   (meta_rd_data),
      .value_rd_en_i    (value_rd_en),
      .value_rd_row_i   (value_rd_row),
      .value_rd_data_o  (value_rd_data),
      .table_write_i    (table_write),
      .counter_rd_en_i  (counter_rd_en),
      .counter_rd_row_i (counter_rd_row),
      .counter_rd_data_o(counter_rd_data),
      .counter_write_i  (counter_write),
      .init_meta_i      (init_meta),
      .init_counter_i   (init_counter),
      .init_row_i       (init_row)
  );

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_rsp_assert
    // A prediction always carries a VPQ entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_rsp_o[port].valid && lookup_rsp_o[port].predicted |->
        lookup_rsp_o[port].vpq_valid && lookup_rsp_o[port].reason == ReasonPredicted);
  end

  // No transfer is taken while not ready
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_o |-> !pready_o);

  // Shadow the valid and owner flops of every line from the flop changes
  localparam int unsigned NumSets = 1 << Cfg.SetBits;

  logic [NumSets-1:0][NumWays-1:0] shadow_valid_q;
  logic [NumSets-1:0][NumWays-1:0] shadow_owner_q;
  logic [NumThreads-1:0][OccupancyBits-1:0] shadow_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      shadow_owner_q <= '0;
    end else begin
      // Walk clears, lane allocations over them, then the partition clear
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          automatic logic valid = shadow_valid_q[set][way];
          automatic logic owner = shadow_owner_q[set][way];
          if ((32'(line_change[WalkLane].set) == set) && line_change[WalkLane].clear[way]) begin
            valid = 1'b0;
          end
          for (int thread = 0; thread < NumThreads; thread++) begin
            if (line_change[thread].allocate && (32'(line_change[thread].set) == set) &&
                (32'(line_change[thread].way) == way)) begin
              valid = 1'b1;
              owner = 1'(thread);
            end
          end
          if (partition_clear && (owner != 1'(way / WaysPerHalf))) begin
            valid = 1'b0;
          end
          shadow_valid_q[set][way] <= valid;
          shadow_owner_q[set][way] <= owner;
        end
      end
    end
  end

  // Count the valid lines of each owner
  always_comb begin
    shadow_count = '0;
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        if (shadow_valid_q[set][way]) begin
          shadow_count[shadow_owner_q[set][way]] += OccupancyBits'(1);
        end
      end
    end
  end

  // Occupancy counts equal the valid lines per owner
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_occupancy_assert
    a_occupancy_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        occupancy[thread] == shadow_count[thread]);
  end

  // Shadow the domain and tag of every line in each copy from the table writes
  typedef struct packed {
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
  } shadow_key_t;

  shadow_key_t [NumReadCopies-1:0][NumSets-1:0][NumWays-1:0] shadow_key_q;
  logic [NumSets-1:0] shadow_duplicate;

  always_ff @(posedge clk_i) begin
    for (int copy = 0; copy < NumReadCopies; copy++) begin
      for (int half_bank = 0; half_bank < NumHalfBanks; half_bank++) begin
        for (int way = 0; way < WaysPerHalf; way++) begin
          if (table_write[copy][half_bank].meta_en[way]) begin
            shadow_key_q[copy][{RowBits'(table_write[copy][half_bank].row), Cfg.BankBits'(half_bank / 2)}][
                (half_bank%2)*WaysPerHalf+way] <= '{
                domain: table_write[copy][half_bank].meta[way].domain,
                tag: table_write[copy][half_bank].meta[way].tag
            };
          end
        end
      end
    end
  end

  // Find two valid lines of one owner with one domain and tag in a set
  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      shadow_duplicate[set] = 1'b0;
      for (int first = 0; first < NumWays; first++) begin
        for (int second = first + 1; second < NumWays; second++) begin
          if (shadow_valid_q[set][first] && shadow_valid_q[set][second] &&
              (shadow_owner_q[set][first] == shadow_owner_q[set][second]) &&
              (shadow_key_q[shadow_owner_q[set][first]][set][first] ==
               shadow_key_q[shadow_owner_q[set][second]][set][second])) begin
            shadow_duplicate[set] = 1'b1;
          end
        end
      end
    end
  end

  // A thread holds at most one valid line of one domain and tag in a set
  a_one_line_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_duplicate == '0);
`endif

endmodule
