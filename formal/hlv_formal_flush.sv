// Flush isolation proof

module hlv_formal_flush
  import hlv_pkg::*;
#(
    parameter int unsigned Observed = 0
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input hlv_vpq_alloc_t  [NumLookupPorts-1:0] alloc_i,
    input hlv_vpq_result_t [NumLookupPorts-1:0] result_i,
    input hlv_wb_req_t     [    NumWbPorts-1:0] wb_req_i,
    input hlv_commit_req_t [NumCommitPorts-1:0] commit_req_i,
    input hlv_flush_req_t  [    NumThreads-1:0] flush_req_i,
    input hlv_flush_req_t                       other_flush_i
);

  localparam hlv_cfg_t Cfg = HlvCfgFormal;
  localparam int unsigned ThreadEntries = Cfg.VpqPerThread;
  localparam int unsigned NumCopies = 2;
  localparam logic ObservedThread = 1'(Observed);
  localparam int unsigned FirstEntry = Observed * ThreadEntries;

  // Give the two copies different flushes of the other thread and the same inputs
  // otherwise, so every difference in the observed thread is a leak.
  hlv_flush_req_t [NumCopies-1:0][NumThreads-1:0] flush;

  always_comb begin
    flush[0] = flush_req_i;
    flush[1] = flush_req_i;
    flush[1][!ObservedThread] = other_flush_i;
  end

  // Units under proof
  logic                [NumCopies-1:0][NumLookupPorts-1:0]                 grant;
  logic                [NumCopies-1:0][NumLookupPorts-1:0][VpqIdxBits-1:0] grant_idx;
  logic                [NumCopies-1:0][    NumWbPorts-1:0][VpqIdxBits-1:0] view_idx;
  hlv_vpq_view_t       [NumCopies-1:0][    NumWbPorts-1:0]                 view;
  hlv_vpq_wb_t         [NumCopies-1:0][    NumWbPorts-1:0]                 vpq_wb;
  hlv_train_push_t     [NumCopies-1:0][NumCommitPorts-1:0]                 train_push;
  hlv_commit_event_t   [NumCopies-1:0][NumCommitPorts-1:0]                 commit_event;
  hlv_mispredict_t     [NumCopies-1:0][    NumThreads-1:0]                 mispredict;
  hlv_wb_error_event_t [NumCopies-1:0][    NumWbPorts-1:0]                 wb_error_event;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
    hlv_vpq #(
        .Cfg(Cfg)
    ) u_vpq (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .alloc_i       (alloc_i),
        .grant_o       (grant[copy]),
        .idx_o         (grant_idx[copy]),
        .result_i      (result_i),
        .flush_req_i   (flush[copy]),
        .view_idx_i    (view_idx[copy]),
        .view_o        (view[copy]),
        .wb_i          (vpq_wb[copy]),
        .commit_req_i  (commit_req_i),
        .train_push_o  (train_push[copy]),
        .commit_event_o(commit_event[copy])
    );

    hlv_validate #(
        .Cfg(Cfg)
    ) u_validate (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .wb_req_i        (wb_req_i),
        .flush_req_i     (flush[copy]),
        .view_idx_o      (view_idx[copy]),
        .view_i          (view[copy]),
        .wb_o            (vpq_wb[copy]),
        .mispredict_o    (mispredict[copy]),
        .wb_error_event_o(wb_error_event[copy])
    );
  end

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

  // Compare the observed thread's entries
  for (genvar offset = 0; offset < ThreadEntries; offset++) begin : g_entry
    localparam int unsigned Entry = FirstEntry + offset;

    logic valid;
    logic resolved;
    logic written;

    assign valid = g_copy[0].u_vpq.valid_q[Entry];
    assign resolved = g_copy[0].u_vpq.resolved_q[Entry];
    assign written = g_copy[0].u_vpq.written_q[Entry];

    a_valid_equal :
    assert property (@(posedge clk_i) !rst_ni || valid == g_copy[1].u_vpq.valid_q[Entry]);

    a_request_equal :
    assert property (@(posedge clk_i) !rst_ni || !valid ||
        g_copy[0].u_vpq.request_q[Entry] == g_copy[1].u_vpq.request_q[Entry]);

    a_status_equal :
    assert property (@(posedge clk_i) !rst_ni || !valid ||
        (resolved == g_copy[1].u_vpq.resolved_q[Entry] &&
         written == g_copy[1].u_vpq.written_q[Entry]));

    a_result_equal :
    assert property (@(posedge clk_i) !rst_ni || !(valid && resolved) ||
        g_copy[0].u_vpq.result_q[Entry] == g_copy[1].u_vpq.result_q[Entry]);

    a_outcome_equal :
    assert property (@(posedge clk_i) !rst_ni || !(valid && written) ||
        g_copy[0].u_vpq.outcome_q[Entry] == g_copy[1].u_vpq.outcome_q[Entry]);
  end

  // Compare what the observed thread sees at the ports
  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_lookup
    a_grant_equal :
    assert property (@(posedge clk_i) !rst_ni || alloc_i[port].thread != ObservedThread ||
        (grant[0][port] == grant[1][port] && grant_idx[0][port] == grant_idx[1][port]));
  end

  for (genvar port = 0; port < NumWbPorts; port++) begin : g_wb
    a_wb_equal :
    assert property (@(posedge clk_i) !rst_ni || wb_req_i[port].thread != ObservedThread ||
        (vpq_wb[0][port].valid == vpq_wb[1][port].valid &&
         (!vpq_wb[0][port].valid || vpq_wb[0][port] == vpq_wb[1][port]) &&
         wb_error_event[0][port] == wb_error_event[1][port]));
  end

  for (genvar port = 0; port < NumCommitPorts; port++) begin : g_commit
    a_commit_equal :
    assert property (@(posedge clk_i) !rst_ni || commit_req_i[port].thread != ObservedThread ||
        (train_push[0][port].valid == train_push[1][port].valid &&
         (!train_push[0][port].valid || train_push[0][port] == train_push[1][port]) &&
         commit_event[0][port] == commit_event[1][port]));
  end

  // Reach a cycle in which the copies differ in the other thread only
  c_other_differs :
  cover property (@(posedge clk_i) rst_ni && g_entry[0].valid &&
      g_copy[0].u_vpq.valid_q[(1 - Observed) * ThreadEntries] !=
      g_copy[1].u_vpq.valid_q[(1 - Observed) * ThreadEntries]);

  a_mispredict_equal :
  assert property (@(posedge clk_i) !rst_ni ||
      mispredict[0][ObservedThread] == mispredict[1][ObservedThread]);

endmodule
