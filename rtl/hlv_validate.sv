// Writeback validation

module hlv_validate
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault,
  parameter type wb_req_t = hlv_wb_req_t,
  parameter type mispredict_t = hlv_mispredict_t,
  parameter type flush_req_t = hlv_flush_req_t
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  wb_req_t             [NumWbPorts-1:0]                   wb_req_i,
  input  flush_req_t          [NumThreads-1:0]                   flush_req_i,
  output logic                [NumWbPorts-1:0][VpqIdxBits-1:0]   view_idx_o,
  input  hlv_vpq_view_t       [NumWbPorts-1:0]                   view_i,
  output hlv_vpq_wb_t         [NumWbPorts-1:0]                   wb_o,
  output mispredict_t         [NumThreads-1:0]                   mispredict_o,
  output hlv_wb_error_event_t [NumWbPorts-1:0]                   wb_error_event_o
);

endmodule
