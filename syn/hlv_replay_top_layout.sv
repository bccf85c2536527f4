// Layout configuration of hlv_replay_top

module hlv_replay_top_layout
  import hlv_replay_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    output logic                                                  ready_o,
    input  hlv_replay_dispatch_t [NumDispatch-1:0]                dispatch_i,
    output logic                 [ NumThreads-1:0][CreditBits-1:0] credit_o,
    input  hlv_replay_issue_t    [   NumIssue-1:0]                issue_i,
    input  hlv_replay_verdict_t  [ NumVerdict-1:0]                verdict_i,
    output hlv_replay_request_t  [   NumSlots-1:0]                request_o,
    input  logic                 [   NumSlots-1:0]                request_ready_i,
    output hlv_replay_rob_t      [ NumThreads-1:0]                barrier_o,
    output hlv_replay_rob_t      [ NumThreads-1:0]                refetch_o,
    input  hlv_replay_rob_t      [ NumThreads-1:0]                flush_i,
    input  logic                                                  psel_i,
    input  logic                                                  penable_i,
    input  logic                                                  pwrite_i,
    input  logic                 [ApbAddrBits-1:0]                paddr_i,
    input  logic                 [ApbDataBits-1:0]                pwdata_i,
    input  logic                 [ApbDataBits/8-1:0]              pstrb_i,
    input  logic                 [            2:0]                pprot_i,
    output logic                                                  pready_o,
    output logic                 [ApbDataBits-1:0]                prdata_o,
    output logic                                                  pslverr_o
);

  hlv_replay_top #(
      .Cfg(HlvReplayCfgLayout)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (ready_o),
      .dispatch_i     (dispatch_i),
      .credit_o       (credit_o),
      .issue_i        (issue_i),
      .verdict_i      (verdict_i),
      .request_o      (request_o),
      .request_ready_i(request_ready_i),
      .barrier_o      (barrier_o),
      .refetch_o      (refetch_o),
      .flush_i        (flush_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o)
  );

endmodule
