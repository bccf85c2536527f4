// Layout configuration of hlv_top

module hlv_top_layout
  import hlv_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    output logic                                 ready_o,
    input  hlv_lookup_req_t [NumLookupPorts-1:0] lookup_req_i,
    output hlv_lookup_rsp_t [NumLookupPorts-1:0] lookup_rsp_o,
    input  hlv_wb_req_t     [    NumWbPorts-1:0] wb_req_i,
    output hlv_mispredict_t [    NumThreads-1:0] mispredict_o,
    input  hlv_commit_req_t [NumCommitPorts-1:0] commit_req_i,
    input  hlv_flush_req_t  [    NumThreads-1:0] flush_req_i,
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic            [   ApbAddrBits-1:0] paddr_i,
    input  logic            [   ApbDataBits-1:0] pwdata_i,
    input  logic            [ ApbDataBits/8-1:0] pstrb_i,
    input  logic            [               2:0] pprot_i,
    output logic                                 pready_o,
    output logic            [   ApbDataBits-1:0] prdata_o,
    output logic                                 pslverr_o
);

  hlv_top #(
      .Cfg(HlvCfgLayout)
  ) u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ready_o     (ready_o),
      .lookup_req_i(lookup_req_i),
      .lookup_rsp_o(lookup_rsp_o),
      .wb_req_i    (wb_req_i),
      .mispredict_o(mispredict_o),
      .commit_req_i(commit_req_i),
      .flush_req_i (flush_req_i),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .pready_o    (pready_o),
      .prdata_o    (prdata_o),
      .pslverr_o   (pslverr_o)
  );

endmodule
