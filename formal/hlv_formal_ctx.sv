// Mode sequencing proof

module hlv_formal_ctx
  import hlv_pkg::*;
#(
    localparam hlv_cfg_t Cfg = HlvCfgFormal,
    localparam int unsigned OccupancyBits = $clog2(NumWays * (1 << Cfg.SetBits) + 1)
) (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input logic                                                        psel_i,
    input logic                                                        penable_i,
    input logic                                                        pwrite_i,
    input logic                [   ApbAddrBits-1:0]                    paddr_i,
    input logic                [   ApbDataBits-1:0]                    pwdata_i,
    input logic                [ ApbDataBits/8-1:0]                    pstrb_i,
    input logic                [               2:0]                    pprot_i,
    input logic                                                        walk_issue_i,
    input logic                                                        walk_busy_i,
    input hlv_lookup_event_t   [NumLookupPorts-1:0]                    lookup_event_i,
    input hlv_commit_event_t   [NumCommitPorts-1:0]                    commit_event_i,
    input hlv_wb_error_event_t [    NumWbPorts-1:0]                    wb_error_event_i,
    input hlv_train_event_t    [    NumThreads-1:0]                    train_event_i,
    input logic                [    NumThreads-1:0][OccupancyBits-1:0] occupancy_i
);

  localparam int unsigned NumSets = 1 << Cfg.SetBits;

  // Unit under proof
  logic pready;
  logic [ApbDataBits-1:0] prdata;
  logic pslverr;
  logic ready;
  hlv_mode_t mode;
  logic init_busy;
  logic [NumDomains-1:0] suppress;
  logic partition_clear;
  logic init_meta;
  logic init_counter;
  logic [CounterRowBits-1:0] init_row;
  hlv_walk_req_t walk_req;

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
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .ready_o          (ready),
      .mode_o           (mode),
      .init_busy_o      (init_busy),
      .suppress_o       (suppress),
      .partition_clear_o(partition_clear),
      .init_meta_o      (init_meta),
      .init_counter_o   (init_counter),
      .init_row_o       (init_row),
      .walk_req_o       (walk_req),
      .walk_issue_i     (walk_issue_i),
      .walk_busy_i      (walk_busy_i),
      .lookup_event_i   (lookup_event_i),
      .commit_event_i   (commit_event_i),
      .wb_error_event_i (wb_error_event_i),
      .train_event_i    (train_event_i),
      .occupancy_i      (occupancy_i)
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

  // Follow the effective sharing mode as the line uniqueness proof models it:
  // the clear lands two cycles after the first partitioned cycle
  logic shared;
  logic shared_q;
  logic [1:0] fell_q;

  assign shared = (mode.sharing == SharingShared);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_q <= 1'b0;
      fell_q   <= '0;
    end else begin
      shared_q <= shared;
      fell_q   <= {fell_q[0], shared_q && !shared};
    end
  end

  a_clear_after_fall :
  assert property (@(posedge clk_i) !rst_ni || partition_clear == fell_q[1]);

  a_shared_after_clear :
  assert property (@(posedge clk_i) !rst_ni || !shared || fell_q == '0);

  // Run the initialization sweep only from the second cycle after reset, with
  // ready low in the first, and walk only valid sets
  logic first_q;
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      init_done_q <= 1'b0;
    end else begin
      first_q <= 1'b0;
      if (!init_busy && !first_q) begin
        init_done_q <= 1'b1;
      end
    end
  end

  a_sweep_after_reset_only :
  assert property (@(posedge clk_i) !rst_ni || !(init_done_q && init_busy));

  a_not_ready_first :
  assert property (@(posedge clk_i) !rst_ni || !first_q || !ready);

  a_walk_set_in_range :
  assert property (@(posedge clk_i) !rst_ni || !walk_req.valid || 32'(walk_req.set) < NumSets);

  // Reach a clear, and a return to shared mode right after it
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= partition_clear;
    end
  end

  c_clear :
  cover property (@(posedge clk_i) rst_ni && partition_clear);

  c_shared_after_clear :
  cover property (@(posedge clk_i) rst_ni && shared && clear_q);

endmodule
