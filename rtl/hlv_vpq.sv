// Value prediction queue

module hlv_vpq
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault,
  parameter type commit_req_t = hlv_commit_req_t,
  parameter type flush_req_t = hlv_flush_req_t
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  hlv_vpq_alloc_t    [NumLookupPorts-1:0]                alloc_i,
  output logic              [NumLookupPorts-1:0]                grant_o,
  output logic              [NumLookupPorts-1:0][VpqIdxBits-1:0] idx_o,
  input  hlv_vpq_result_t   [NumLookupPorts-1:0]                result_i,
  input  flush_req_t        [    NumThreads-1:0]                flush_req_i,
  input  logic              [    NumWbPorts-1:0][VpqIdxBits-1:0] view_idx_i,
  output hlv_vpq_view_t     [    NumWbPorts-1:0]                view_o,
  input  hlv_vpq_wb_t       [    NumWbPorts-1:0]                wb_i,
  input  commit_req_t       [NumCommitPorts-1:0]                commit_req_i,
  output hlv_train_push_t   [NumCommitPorts-1:0]                train_push_o,
  output hlv_commit_event_t [NumCommitPorts-1:0]                commit_event_o
);

endmodule
