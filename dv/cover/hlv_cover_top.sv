// Cover points at the ports of hlv_top

module hlv_cover_top
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_o,
    input hlv_mode_t mode,
    input hlv_lookup_req_t [NumLookupPorts-1:0] lookup_req,
    input hlv_wb_req_t [NumWbPorts-1:0] wb_req_i,
    input hlv_wb_req_t [NumWbPorts-1:0] wb_req,
    input hlv_flush_req_t [NumThreads-1:0] flush_req,
    input hlv_vpq_alloc_t [NumLookupPorts-1:0] vpq_alloc,
    input logic [NumLookupPorts-1:0] vpq_grant,
    input hlv_vpq_view_t [NumWbPorts-1:0] view,
    input hlv_lookup_event_t [NumLookupPorts-1:0] lookup_event,
    input hlv_train_event_t [NumThreads-1:0] train_event,
    input hlv_lane_req_t [NumLanes-1:0] lane_req,
    input logic [NumLanes-1:0] lane_grant,
    input logic [NumLanes-1:0] lane_ride,
    input logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] lookup_counter_rd_en,
    input logic [NumThreads-1:0][NumSlots-1:0] train_counter_rd_en,
    input hlv_victim_req_t [NumThreads-1:0] victim_req,
    input hlv_victim_rsp_t [NumThreads-1:0] victim_rsp,
    input logic [NumDomains-1:0] suppress,
    input logic walk_busy
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam int unsigned BankBits = Cfg.BankBits;
  localparam int unsigned RspLatency = 3;

  typedef enum logic [2:0] {
    WbMispredict,
    WbNotPredicted,
    WbStored,
    WbFailConsumed,
    WbFailNotConsumed,
    WbFlushed
  } wb_outcome_e;

  typedef enum logic [2:0] {
    TrainHit,
    TrainStale,
    TrainAllocation,
    TrainRefusal,
    TrainSuppressed,
    TrainQueueFull
  } train_outcome_e;

  // Response reasons per port and thread
  covergroup cg_response with function sample (
      int unsigned port, logic thread, hlv_reason_e reason
  );
    cp_port: coverpoint port {bins port[] = {[0 : NumLookupPorts - 1]};}
    cp_thread: coverpoint thread {bins thread[] = {[0 : NumThreads - 1]};}
    cp_reason: coverpoint reason {
      bins predicted = {ReasonPredicted};
      bins off = {ReasonOff};
      bins init = {ReasonInit};
      bins suppressed = {ReasonSuppressed};
      bins no_vpq = {ReasonNoVpq};
      bins bank_conflict = {ReasonBankConflict};
      bins tag_miss = {ReasonTagMiss};
      bins low_conf = {ReasonLowConf};
    }
    x_port_thread_reason: cross cp_port, cp_thread, cp_reason;
  endgroup

  // Writeback outcomes
  covergroup cg_writeback with function sample (wb_outcome_e outcome);
    cp_outcome: coverpoint outcome {
      bins mispredict = {WbMispredict};
      bins not_predicted = {WbNotPredicted};
      bins stored = {WbStored};
      bins fail_consumed = {WbFailConsumed};
      bins fail_not_consumed = {WbFailNotConsumed};
      bins flushed = {WbFlushed};
    }
  endgroup

  // Training outcomes per thread
  covergroup cg_train with function sample (logic thread, train_outcome_e outcome);
    cp_thread: coverpoint thread {bins thread[] = {[0 : NumThreads - 1]};}
    cp_outcome: coverpoint outcome {
      bins hit = {TrainHit};
      bins stale = {TrainStale};
      bins allocation = {TrainAllocation};
      bins refusal = {TrainRefusal};
      bins suppressed = {TrainSuppressed};
      bins queue_full = {TrainQueueFull};
    }
    x_thread_outcome: cross cp_thread, cp_outcome;
  endgroup

  cg_response                   response_cg = new();
  cg_writeback                  writeback_cg = new();
  cg_train                      train_cg = new();

  // Classify the writebacks as the outcome table does
  wb_outcome_e [NumWbPorts-1:0] wb_outcome;
  logic        [NumWbPorts-1:0] wb_seen;

  always_comb begin
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      logic thread;
      logic squashed;
      logic pass;
      thread = wb_req[port].thread;
      squashed = flush_req[thread].valid &&
          hlv_rob_squashed(wb_req[port].rob_id, flush_req[thread].rob_id);
      pass = view[port].valid && view[port].thread == thread &&
          view[port].rob_id == wb_req[port].rob_id;
      wb_seen[port] = wb_req[port].valid;
      if (squashed) begin
        wb_outcome[port] = WbFlushed;
      end else if (!pass) begin
        wb_outcome[port] = wb_req[port].consumed ? WbFailConsumed : WbFailNotConsumed;
      end else if (wb_req[port].consumed && !view[port].predicted) begin
        wb_outcome[port] = WbNotPredicted;
      end else if (wb_req[port].consumed && view[port].value != wb_req[port].value) begin
        wb_outcome[port] = WbMispredict;
      end else begin
        wb_outcome[port] = WbStored;
      end
    end
  end

  // Sample the covergroups
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (lookup_event[port].valid) begin
          response_cg.sample(port, lookup_event[port].thread, lookup_event[port].reason);
        end
      end
      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        if (wb_seen[port]) begin
          writeback_cg.sample(wb_outcome[port]);
        end
      end
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        if (train_event[thread].written && !train_event[thread].allocation) begin
          train_cg.sample(1'(thread), TrainHit);
        end
        if (train_event[thread].stale) begin
          train_cg.sample(1'(thread), TrainStale);
        end
        if (train_event[thread].allocation) begin
          train_cg.sample(1'(thread), TrainAllocation);
        end
        if (train_event[thread].refusal) begin
          train_cg.sample(1'(thread), TrainRefusal);
        end
        if (train_event[thread].suppressed != '0) begin
          train_cg.sample(1'(thread), TrainSuppressed);
        end
        if (train_event[thread].queue_full != '0) begin
          train_cg.sample(1'(thread), TrainQueueFull);
        end
      end
    end
  end

  // Decode the lookups of this cycle
  logic [NumLookupPorts-1:0][BankBits-1:0] lookup_bank;
  logic [NumLookupPorts-1:0][ SetBits-1:0] lookup_set;
  logic [NumLookupPorts-1:0][ TagBits-1:0] lookup_tag;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      lookup_set[port]  = lookup_req[port].pc[SetBits:1];
      lookup_bank[port] = lookup_set[port][BankBits-1:0];
      lookup_tag[port]  = hlv_tag_fold(lookup_req[port].pc, SetBits);
    end
  end

  // Pairs of lookups of both threads in one cycle
  logic same_pc_both_threads;
  logic same_bank_both_threads;

  always_comb begin
    same_pc_both_threads   = 1'b0;
    same_bank_both_threads = 1'b0;
    for (int unsigned first = 0; first < NumLookupPorts; first++) begin
      for (int unsigned second = first + 1; second < NumLookupPorts; second++) begin
        if (lookup_req[first].valid && lookup_req[second].valid &&
            lookup_req[first].thread != lookup_req[second].thread) begin
          same_pc_both_threads |= lookup_req[first].pc == lookup_req[second].pc;
          same_bank_both_threads |= lookup_bank[first] == lookup_bank[second];
        end
      end
    end
  end

  // Three lookups of one thread reading counters beside its training
  logic [NumThreads-1:0] three_lookups_training;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      logic [NumLookupPorts-1:0] port_reads;
      port_reads = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        port_reads |= lookup_counter_rd_en[thread][slot];
      end
      three_lookups_training[thread] = (&port_reads) && (|train_counter_rd_en[thread]);
    end
  end

  // Urgent training beside a lookup of the other thread on the same bank
  logic urgent_update_beside_other_thread;

  always_comb begin
    urgent_update_beside_other_thread = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (lane_grant[thread] && !lane_ride[thread] && lane_req[thread].urgent &&
            lane_req[thread].read && lookup_req[port].valid &&
            lookup_req[port].thread != 1'(thread) &&
            lookup_bank[port] == BankBits'(lane_req[thread].bank)) begin
          urgent_update_beside_other_thread = 1'b1;
        end
      end
    end
  end

  // VPQ refusal of one thread beside an admission of the other
  logic refused_beside_other_thread;

  always_comb begin
    refused_beside_other_thread = 1'b0;
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      for (int unsigned other = 0; other < NumLookupPorts; other++) begin
        if (vpq_alloc[port].valid && !vpq_grant[port] && vpq_alloc[other].valid &&
            vpq_grant[other] && vpq_alloc[port].thread != vpq_alloc[other].thread) begin
          refused_beside_other_thread = 1'b1;
        end
      end
    end
  end

  // Allocation of a thread at its cap in the set
  logic allocation_at_cap;

  always_comb begin
    allocation_at_cap = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      int unsigned own;
      own = 0;
      for (int unsigned way = 0; way < NumWays; way++) begin
        own += int'(victim_req[thread].way_valid[way] &&
                    victim_req[thread].way_owner[way] == 1'(thread));
      end
      if (victim_req[thread].valid && victim_req[thread].sharing == SharingShared &&
          victim_req[thread].cap != '0 && own >= int'(victim_req[thread].cap) &&
          !victim_rsp[thread].refuse) begin
        allocation_at_cap = 1'b1;
      end
    end
  end

  // Lookups of a domain whose walk still runs
  logic domain_reuse_during_walk;

  always_comb begin
    domain_reuse_during_walk = 1'b0;
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      if (lookup_req[port].valid && mode.enable && walk_busy &&
          suppress[lookup_req[port].domain]) begin
        domain_reuse_during_walk = 1'b1;
      end
    end
  end

  // Writebacks squashed by a flush in their own cycle
  logic writeback_flushed;

  always_comb begin
    writeback_flushed = 1'b0;
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      if (wb_seen[port] && wb_outcome[port] == WbFlushed) begin
        writeback_flushed = 1'b1;
      end
    end
  end

  // Consumed writebacks presented while the block is in reset
  logic writeback_in_reset;

  always_comb begin
    writeback_in_reset = 1'b0;
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      if (wb_req_i[port].valid && wb_req_i[port].consumed && !ready_o) begin
        writeback_in_reset = 1'b1;
      end
    end
  end

  // Count the resets, so that loads in flight across a reset can be told apart.
  // This is testbench state, so it starts from its initial value.
  int unsigned resets_released = 0;

  always @(posedge rst_ni) begin
    resets_released <= resets_released + 1;
  end

  logic stale_writeback_after_reset;

  always_comb begin
    stale_writeback_after_reset = 1'b0;
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      if (wb_seen[port] && wb_outcome[port] == WbFailConsumed && resets_released > 1) begin
        stale_writeback_after_reset = 1'b1;
      end
    end
  end

  // Remember the last PC looked up per thread and set, to find aliases
  localparam int unsigned NumSets = 1 << SetBits;

  logic [NumThreads-1:0][NumSets-1:0][PcBits-1:0] last_pc_q;
  logic [NumThreads-1:0][NumSets-1:0][DomainBits-1:0] last_domain_q;
  logic [NumLookupPorts-1:0] alias_c0;
  logic [RspLatency-1:0][NumLookupPorts-1:0] alias_q;
  logic [NumLookupPorts-1:0] alias_hit;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      logic [PcBits-1:0] last_pc;
      last_pc = last_pc_q[lookup_req[port].thread][lookup_set[port]];
      alias_c0[port] = lookup_req[port].valid && last_pc != lookup_req[port].pc &&
          hlv_tag_fold(last_pc, SetBits) == lookup_tag[port] &&
          last_domain_q[lookup_req[port].thread][lookup_set[port]] == lookup_req[port].domain;
    end
  end

  always @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      if (lookup_req[port].valid) begin
        last_pc_q[lookup_req[port].thread][lookup_set[port]] <= lookup_req[port].pc;
        last_domain_q[lookup_req[port].thread][lookup_set[port]] <= lookup_req[port].domain;
      end
    end
    alias_q <= {alias_q[RspLatency-2:0], alias_c0};
  end

  // An alias whose response shows that it matched a line
  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      alias_hit[port] = alias_q[RspLatency-1][port] && lookup_event[port].valid &&
          (lookup_event[port].reason == ReasonPredicted ||
           lookup_event[port].reason == ReasonLowConf);
    end
  end

  // Corner cases of the requirements
  c_alias_hits_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |alias_hit);
  c_flush_with_squashed_writeback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) writeback_flushed);
  c_domain_reuse_during_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) domain_reuse_during_walk);

  // Cases of the design review
  c_update_rides_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lane_ride);
  c_three_lookups_one_thread_training :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |three_lookups_training);
  c_same_pc_both_threads_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mode.sharing == SharingShared && same_pc_both_threads);
  c_vpq_refused_beside_other_thread_partitioned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mode.sharing == SharingPartitioned && refused_beside_other_thread);
  c_vpq_refused_beside_other_thread_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mode.sharing == SharingShared && refused_beside_other_thread);
  c_stale_writeback_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_writeback_after_reset);
  c_urgent_update_beside_other_thread_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mode.sharing == SharingShared && urgent_update_beside_other_thread);
  c_writeback_in_reset :
  cover property (@(posedge clk_i) writeback_in_reset);
  c_allocation_at_cap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) allocation_at_cap);
  c_same_bank_both_threads_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mode.sharing == SharingShared && same_bank_both_threads);

endmodule
