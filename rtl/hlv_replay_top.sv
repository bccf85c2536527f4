// Selective-replay engine top level

module hlv_replay_top
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    parameter type dispatch_t = hlv_replay_dispatch_t,
    parameter type issue_t = hlv_replay_issue_t,
    parameter type verdict_t = hlv_replay_verdict_t,
    parameter type request_t = hlv_replay_request_t,
    parameter type rob_t = hlv_replay_rob_t
) (
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                                  ready_o,
    input  dispatch_t [NumDispatch-1:0]           dispatch_i,
    output logic      [ NumThreads-1:0][CreditBits-1:0] credit_o,
    input  issue_t    [   NumIssue-1:0]           issue_i,
    input  verdict_t  [ NumVerdict-1:0]           verdict_i,
    output request_t  [   NumSlots-1:0]           request_o,
    input  logic      [   NumSlots-1:0]           request_ready_i,
    output rob_t      [ NumThreads-1:0]           barrier_o,
    output rob_t      [ NumThreads-1:0]           refetch_o,
    input  rob_t      [ NumThreads-1:0]           flush_i,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic      [ApbAddrBits-1:0]           paddr_i,
    input  logic      [ApbDataBits-1:0]           pwdata_i,
    input  logic      [ApbDataBits/8-1:0]         pstrb_i,
    input  logic      [            2:0]           pprot_i,
    output logic                                  pready_o,
    output logic      [ApbDataBits-1:0]           prdata_o,
    output logic                                  pslverr_o
);

  localparam int unsigned Entries = hlv_replay_entries(Cfg);

  // Port gating while the engine is not ready
  hlv_replay_dispatch_t [NumDispatch-1:0] dispatch;
  hlv_replay_issue_t [NumIssue-1:0] issue;
  hlv_replay_verdict_t [NumVerdict-1:0] verdict;
  hlv_replay_rob_t [NumThreads-1:0] flush;
  logic [NumSlots-1:0] request_ready;

  always_comb begin
    for (int slot = 0; slot < NumDispatch; slot++) begin
      dispatch[slot].valid = dispatch_i[slot].valid && ready_o;
      dispatch[slot].thread = dispatch_i[slot].thread;
      dispatch[slot].rob_id = dispatch_i[slot].rob_id;
      dispatch[slot].dst_valid = dispatch_i[slot].dst_valid;
      dispatch[slot].dst = dispatch_i[slot].dst;
      dispatch[slot].src_valid = dispatch_i[slot].src_valid;
      dispatch[slot].src = dispatch_i[slot].src;
      dispatch[slot].predicted = dispatch_i[slot].predicted;
    end
    for (int port = 0; port < NumIssue; port++) begin
      issue[port].valid = issue_i[port].valid && ready_o;
      issue[port].thread = issue_i[port].thread;
      issue[port].rob_id = issue_i[port].rob_id;
      issue[port].dst_valid = issue_i[port].dst_valid;
      issue[port].dst = issue_i[port].dst;
      issue[port].src_valid = issue_i[port].src_valid;
      issue[port].src = issue_i[port].src;
    end
    for (int port = 0; port < NumVerdict; port++) begin
      verdict[port].valid = verdict_i[port].valid && ready_o;
      verdict[port].thread = verdict_i[port].thread;
      verdict[port].rob_id = verdict_i[port].rob_id;
      verdict[port].mispredict = verdict_i[port].mispredict;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      flush[thread].valid = flush_i[thread].valid && ready_o;
      flush[thread].rob_id = flush_i[thread].rob_id;
    end
    request_ready = request_ready_i & {NumSlots{ready_o}};
  end

  // Modes and events
  hlv_replay_mode_t mode;
  hlv_replay_events_t [NumThreads-1:0] token_events;
  hlv_replay_events_t [NumThreads-1:0] window_events;
  hlv_replay_events_t [NumThreads-1:0] select_events;
  hlv_replay_events_t [NumThreads-1:0] events;
  hlv_replay_errors_t [NumThreads-1:0] token_errors;
  hlv_replay_errors_t [NumThreads-1:0] window_errors;
  hlv_replay_errors_t [NumThreads-1:0] errors;

  // Tokens
  hlv_replay_grant_t [NumDispatch-1:0] grant;
  hlv_replay_lookup_t [NumVerdict-1:0] lookup;
  hlv_replay_free_t [NumVerdict-1:0] verdict_free;
  token_vector_t [NumThreads-1:0] live;
  token_vector_t [NumThreads-1:0] clear;
  logic [NumThreads-1:0][CreditBits-1:0] free_count;
  logic [NumThreads-1:0][CreditBits-1:0] credit;

  // Registers and window
  token_vector_t [NumDispatch-1:0] vector;
  logic [NumIssue-1:0] issue_take;
  logic [NumIssue-1:0] issue_stale;
  token_vector_t [NumThreads-1:0] match;
  hlv_replay_reg_t [NumSlots-1:0] accept_dst;
  logic [NumThreads-1:0][Entries-1:0] pending;
  hlv_replay_rob_t [NumThreads-1:0] barrier;
  hlv_replay_rob_t [NumThreads-1:0] refetch;

  // Requests
  hlv_replay_request_t [NumSlots-1:0] request;
  hlv_replay_accept_t [NumSlots-1:0] accept;

  hlv_replay_token #(
      .Cfg(Cfg)
  ) u_token (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mode_i      (mode),
      .dispatch_i  (dispatch),
      .grant_o     (grant),
      .verdict_i   (verdict),
      .lookup_o    (lookup),
      .free_i      (verdict_free),
      .flush_i     (flush),
      .live_o      (live),
      .clear_o     (clear),
      .free_count_o(free_count),
      .credit_o    (credit),
      .events_o    (token_events),
      .errors_o    (token_errors)
  );

  hlv_replay_rename #(
      .Cfg(Cfg)
  ) u_rename (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dispatch_i   (dispatch),
      .grant_i      (grant),
      .clear_i      (clear),
      .vector_o     (vector),
      .issue_i      (issue),
      .issue_take_i (issue_take),
      .issue_stale_o(issue_stale),
      .match_i      (match),
      .accept_i     (accept_dst)
  );

  hlv_replay_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dispatch_i   (dispatch),
      .grant_i      (grant),
      .vector_i     (vector),
      .issue_i      (issue),
      .issue_stale_i(issue_stale),
      .issue_take_o (issue_take),
      .verdict_i    (verdict),
      .lookup_i     (lookup),
      .live_i       (live),
      .free_o       (verdict_free),
      .clear_i      (clear),
      .match_o      (match),
      .flush_i      (flush),
      .accept_i     (accept),
      .accept_dst_o (accept_dst),
      .pending_o    (pending),
      .barrier_o    (barrier),
      .refetch_o    (refetch),
      .events_o     (window_events),
      .errors_o     (window_errors)
  );

  hlv_replay_select #(
      .Cfg(Cfg)
  ) u_select (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pending_i(pending),
      .barrier_i(barrier),
      .request_o(request),
      .ready_i  (request_ready),
      .accept_o (accept),
      .events_o (select_events)
  );

  // Merge the units' event and error fields, each driven by one unit
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      events[thread] = token_events[thread] | window_events[thread] | select_events[thread];
      errors[thread] = token_errors[thread] | window_errors[thread];
    end
  end

  logic [NumThreads-1:0] barrier_valid;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      barrier_valid[thread] = barrier[thread].valid;
    end
  end

  hlv_replay_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .ready_o        (ready_o),
      .mode_o         (mode),
      .events_i       (events),
      .errors_i       (errors),
      .barrier_valid_i(barrier_valid),
      .free_count_i   (free_count)
  );

  // Outputs, all zero while not ready
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      request_o[slot] = '0;
      request_o[slot].valid = request[slot].valid && ready_o;
      request_o[slot].thread = request[slot].thread;
      request_o[slot].rob_id = request[slot].rob_id;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      credit_o[thread] = ready_o ? credit[thread] : '0;
      barrier_o[thread] = '0;
      barrier_o[thread].valid = barrier[thread].valid && ready_o;
      barrier_o[thread].rob_id = barrier[thread].rob_id;
      refetch_o[thread] = '0;
      refetch_o[thread].valid = refetch[thread].valid && ready_o;
      refetch_o[thread].rob_id = refetch[thread].rob_id;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  /* verilator lint_off SYNCASYNCNET */

  // No transfer is taken while not ready
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_o |-> !pready_o);

  // No request, barrier or refetch report is shown while not ready
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_request_assert
    assert property (@(posedge clk_i) !ready_o |-> !request_o[slot].valid);
  end
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    assert property (@(posedge clk_i) !ready_o |-> !barrier_o[thread].valid);
    assert property (@(posedge clk_i) !ready_o |-> !refetch_o[thread].valid);
    assert property (@(posedge clk_i) !ready_o |-> (credit_o[thread] == '0));
  end

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
