// VPQ retirement proof

module hlv_formal_vpq
  import hlv_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input hlv_vpq_alloc_t  [NumLookupPorts-1:0] alloc_i,
    input hlv_vpq_result_t [NumLookupPorts-1:0] result_i,
    input hlv_wb_req_t     [    NumWbPorts-1:0] wb_req_i,
    input hlv_commit_req_t [NumCommitPorts-1:0] commit_req_i,
    input hlv_flush_req_t  [    NumThreads-1:0] flush_req_i
);

  localparam hlv_cfg_t Cfg = HlvCfgFormal;
  localparam int unsigned ThreadEntries = Cfg.VpqPerThread;
  localparam int unsigned NumEntries = hlv_vpq_entries(Cfg);
  localparam int unsigned RequestBits = 1 + RobIdBits + DomainBits + MaxSetBits + TagBits;

  typedef logic [RequestBits-1:0] request_t;

  // Units under proof
  logic                [NumLookupPorts-1:0]                 grant;
  logic                [NumLookupPorts-1:0][VpqIdxBits-1:0] grant_idx;
  logic                [    NumWbPorts-1:0][VpqIdxBits-1:0] view_idx;
  hlv_vpq_view_t       [    NumWbPorts-1:0]                 view;
  hlv_vpq_wb_t         [    NumWbPorts-1:0]                 vpq_wb;
  hlv_train_push_t     [NumCommitPorts-1:0]                 train_push;
  hlv_commit_event_t   [NumCommitPorts-1:0]                 commit_event;
  hlv_mispredict_t     [    NumThreads-1:0]                 mispredict;
  hlv_wb_error_event_t [    NumWbPorts-1:0]                 wb_error_event;

  hlv_vpq #(
      .Cfg(Cfg)
  ) u_vpq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i),
      .grant_o       (grant),
      .idx_o         (grant_idx),
      .result_i      (result_i),
      .flush_req_i   (flush_req_i),
      .view_idx_i    (view_idx),
      .view_o        (view),
      .wb_i          (vpq_wb),
      .commit_req_i  (commit_req_i),
      .train_push_o  (train_push),
      .commit_event_o(commit_event)
  );

  hlv_validate #(
      .Cfg(Cfg)
  ) u_validate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wb_req_i        (wb_req_i),
      .flush_req_i     (flush_req_i),
      .view_idx_o      (view_idx),
      .view_i          (view),
      .wb_o            (vpq_wb),
      .mispredict_o    (mispredict),
      .wb_error_event_o(wb_error_event)
  );

  // Start from reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Shadow of every entry, kept from the ports alone
  logic               [NumEntries-1:0]                held_q;
  logic               [NumEntries-1:0]                resolved_q;
  logic               [NumEntries-1:0]                written_q;
  logic               [NumEntries-1:0][          1:0] retired_q;
  request_t           [NumEntries-1:0]                request_q;
  hlv_lookup_result_t [NumEntries-1:0]                result_q;
  logic               [NumEntries-1:0][ValueBits-1:0] value_q;

  function automatic logic shadow_thread(request_t request);
    return request[RequestBits-1];
  endfunction

  function automatic logic [RobIdBits-1:0] shadow_rob_id(request_t request);
    return request[RequestBits-2-:RobIdBits];
  endfunction

  // The unit keeps no thread, because the index range gives it
  function automatic logic [RequestBits-2:0] shadow_fields(request_t request);
    return request[RequestBits-2:0];
  endfunction

  // Decode the events of the cycle by the specification's rules
  logic [NumEntries-1:0] granted;
  logic [NumEntries-1:0] admitted;
  logic [NumEntries-1:0] grant_twice;
  logic [NumEntries-1:0] resolving;
  logic [NumEntries-1:0] writing;
  logic [NumEntries-1:0] commit_retire;
  logic [NumEntries-1:0] flush_retire;
  request_t [NumEntries-1:0] admit_request;
  hlv_lookup_result_t [NumEntries-1:0] resolve_result;
  logic [NumEntries-1:0][NumWbPorts-1:0] write_ports;
  logic [NumWbPorts-1:0][ValueBits-1:0] write_value;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      granted[entry] = 1'b0;
      admitted[entry] = 1'b0;
      grant_twice[entry] = 1'b0;
      resolving[entry] = 1'b0;
      writing[entry] = 1'b0;
      commit_retire[entry] = 1'b0;
      admit_request[entry] = '0;
      resolve_result[entry] = '0;
      write_ports[entry] = '0;

      // Admissions, less those a same-cycle flush kills
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (grant[port] && 32'(grant_idx[port]) == entry) begin
          grant_twice[entry] = granted[entry];
          granted[entry] = 1'b1;
          if (!(flush_req_i[alloc_i[port].thread].valid && hlv_rob_squashed(
                  alloc_i[port].rob_id, flush_req_i[alloc_i[port].thread].rob_id
              ))) begin
            admitted[entry] = 1'b1;
            admit_request[entry] = {
              alloc_i[port].thread,
              alloc_i[port].rob_id,
              alloc_i[port].domain,
              alloc_i[port].set,
              alloc_i[port].tag
            };
          end
        end
      end

      // Lookup results of held entries
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        if (result_i[port].valid && 32'(result_i[port].idx) == entry && held_q[entry]) begin
          resolving[entry] = 1'b1;
          resolve_result[entry] = result_i[port].result;
        end
      end

      // Writebacks that pass their check
      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        logic thread;
        logic squashed;
        logic same_load;
        thread = wb_req_i[port].thread;
        squashed = flush_req_i[thread].valid &&
            hlv_rob_squashed(wb_req_i[port].rob_id, flush_req_i[thread].rob_id);
        same_load = held_q[entry] && resolved_q[entry] && shadow_thread(request_q[entry]) ==
            thread && shadow_rob_id(request_q[entry]) == wb_req_i[port].rob_id;
        if (wb_req_i[port].valid && 32'(wb_req_i[port].vpq_idx) == entry && same_load &&
            !squashed) begin
          writing[entry] = 1'b1;
          write_ports[entry][port] = 1'b1;
        end
      end

      // Squash by the flush of the entry's own thread
      flush_retire[entry] = held_q[entry] && flush_req_i[shadow_thread(request_q[entry])].valid &&
          hlv_rob_squashed(shadow_rob_id(request_q[entry]),
                           flush_req_i[shadow_thread(request_q[entry])].rob_id);
    end

    // Commits that pass their check, in port order
    for (int unsigned port = 0; port < NumCommitPorts; port++) begin
      logic thread;
      logic squashed;
      thread = commit_req_i[port].thread;
      squashed = flush_req_i[thread].valid &&
          hlv_rob_squashed(commit_req_i[port].rob_id, flush_req_i[thread].rob_id);
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        logic same_load;
        same_load = held_q[entry] && resolved_q[entry] && shadow_thread(request_q[entry]) ==
            thread && shadow_rob_id(request_q[entry]) == commit_req_i[port].rob_id;
        if (commit_req_i[port].valid && 32'(commit_req_i[port].vpq_idx) == entry && same_load &&
            !squashed && !commit_retire[entry]) begin
          commit_retire[entry] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      write_value[port] = wb_req_i[port].value;
    end
  end

  // Count the frees that the VPQ performs on each entry this cycle
  logic [NumEntries-1:0][1:0] frees;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      frees[entry] = 2'(u_vpq.flush_free[entry]);
      for (int unsigned port = 0; port < NumCommitPorts; port++) begin
        frees[entry] += 2'(u_vpq.commit_free_port[port][entry]);
      end
    end
  end

  // Update the shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      resolved_q <= '0;
      written_q <= '0;
      retired_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        if (admitted[entry]) begin
          held_q[entry] <= 1'b1;
          resolved_q[entry] <= 1'b0;
          written_q[entry] <= 1'b0;
          retired_q[entry] <= '0;
        end else begin
          held_q[entry] <= held_q[entry] && !commit_retire[entry] && !flush_retire[entry];
          resolved_q[entry] <= resolved_q[entry] || resolving[entry];
          written_q[entry] <= written_q[entry] || writing[entry];
          retired_q[entry] <= (retired_q[entry] == 2'd3) ? 2'd3 : retired_q[entry] + frees[entry];
        end
      end
    end
  end

  // Keep the fields of every entry as the ports wrote them
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (admitted[entry]) begin
        request_q[entry] <= admit_request[entry];
      end
      if (resolving[entry]) begin
        result_q[entry] <= resolve_result[entry];
      end
      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        if (write_ports[entry][port]) begin
          value_q[entry] <= write_value[port];
        end
      end
    end
  end

  // Compare the shadow with the unit
  logic [NumEntries-1:0] request_equal;
  logic [NumEntries-1:0] result_equal;
  logic [NumEntries-1:0] value_equal;
  logic [NumEntries-1:0] own_range;
  logic [NumEntries-1:0] two_writes;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      request_equal[entry] = u_vpq.request_q[entry] == shadow_fields(request_q[entry]);
      result_equal[entry] = u_vpq.result_q[entry] == result_q[entry];
      value_equal[entry] = u_vpq.outcome_q[entry].value == value_q[entry];
      own_range[entry] = shadow_thread(request_q[entry]) == (entry >= ThreadEntries);
      two_writes[entry] = (write_ports[entry] & (write_ports[entry] - 1'b1)) != 0;
    end
  end

  // Remember an entry whose stored value came from two writebacks of one cycle
  logic [NumEntries-1:0] two_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      two_writes_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        if (admitted[entry]) begin
          two_writes_q[entry] <= 1'b0;
        end else if (writing[entry]) begin
          two_writes_q[entry] <= two_writes[entry];
        end
      end
    end
  end

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry

    // Every entry retires exactly once
    a_free_once :
    assert property (@(posedge clk_i) !rst_ni || frees[entry] <= 2'd1);

    a_retire_count :
    assert property (@(posedge clk_i) !rst_ni ||
        (held_q[entry] ? retired_q[entry] == 2'd0 && frees[entry] <= 2'd1 :
                         frees[entry] == 2'd0 && retired_q[entry] <= 2'd1));

    a_held :
    assert property (@(posedge clk_i) !rst_ni || u_vpq.valid_q[entry] == held_q[entry]);

    a_no_grant_held :
    assert property (@(posedge clk_i) !rst_ni || !(granted[entry] && held_q[entry]));

    a_grant_once :
    assert property (@(posedge clk_i) !rst_ni || !grant_twice[entry]);

    a_commit_retire :
    assert property (@(posedge clk_i) !rst_ni || u_vpq.commit_free[entry] == commit_retire[entry]);

    a_squash_retire :
    assert property (@(posedge clk_i) !rst_ni || u_vpq.flush_free[entry] == flush_retire[entry]);

    // A flush of the other thread changes no field of the entry
    a_own_range :
    assert property (@(posedge clk_i) !rst_ni || !held_q[entry] || own_range[entry]);

    a_request_kept :
    assert property (@(posedge clk_i) !rst_ni || !held_q[entry] || request_equal[entry]);

    a_resolved_kept :
    assert property (@(posedge clk_i) !rst_ni || !held_q[entry] ||
        u_vpq.resolved_q[entry] == resolved_q[entry]);

    a_result_kept :
    assert property (@(posedge clk_i) !rst_ni || !(held_q[entry] && resolved_q[entry]) ||
        result_equal[entry]);

    a_written_kept :
    assert property (@(posedge clk_i) !rst_ni || !held_q[entry] ||
        u_vpq.written_q[entry] == written_q[entry]);

    // Two writebacks of one load in a cycle may store either value
    a_value_kept :
    assert property (@(posedge clk_i) !rst_ni || !(held_q[entry] && written_q[entry]) ||
        value_equal[entry] || two_writes_q[entry]);
  end

  // Reach a commit after writeback and a squash beside a kept entry of the other thread
  c_commit_written :
  cover property (@(posedge clk_i) rst_ni && u_vpq.commit_free[1] && written_q[1]);

  c_flush_beside_other :
  cover property (@(posedge clk_i) rst_ni && flush_retire[ThreadEntries] && held_q[1] &&
      !flush_retire[1] && !commit_retire[1]);

  // Grants go to requests only and stay in the requester's range
  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_port
    a_grant_requested :
    assert property (@(posedge clk_i) !rst_ni || !grant[port] || alloc_i[port].valid);

    a_grant_range :
    assert property (@(posedge clk_i) !rst_ni || !grant[port] ||
        ((32'(grant_idx[port]) >= ThreadEntries) == alloc_i[port].thread &&
         32'(grant_idx[port]) < NumEntries));
  end

endmodule
