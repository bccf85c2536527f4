// Lookup pipeline and half-bank read arbiter

module hlv_lookup
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault,
  parameter type lookup_req_t = hlv_lookup_req_t,
  parameter type lookup_rsp_t = hlv_lookup_rsp_t,
  parameter type flush_req_t = hlv_flush_req_t,
  localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
  localparam int unsigned RowBits = hlv_row_bits(Cfg)
) (
  input  logic                                                                  clk_i,
  input  logic                                                                  rst_ni,
  input  lookup_req_t          [NumLookupPorts-1:0]                             lookup_req_i,
  output lookup_rsp_t          [NumLookupPorts-1:0]                             lookup_rsp_o,
  input  flush_req_t           [    NumThreads-1:0]                             flush_req_i,
  input  hlv_mode_t                                                             mode_i,
  input  logic                                                                  init_busy_i,
  input  logic                 [    NumDomains-1:0]                             suppress_i,
  output hlv_vpq_alloc_t       [NumLookupPorts-1:0]                             vpq_alloc_o,
  input  logic                 [NumLookupPorts-1:0]                             vpq_grant_i,
  input  logic                 [NumLookupPorts-1:0][  VpqIdxBits-1:0]           vpq_idx_i,
  output hlv_vpq_result_t      [NumLookupPorts-1:0]                             vpq_result_o,
  input  hlv_lane_req_t        [      NumLanes-1:0]                             lane_req_i,
  output logic                 [      NumLanes-1:0]                             lane_grant_o,
  input  hlv_lane_value_read_t [      NumLanes-1:0]                             lane_value_read_i,
  output logic                 [ NumReadCopies-1:0][NumHalfBanks-1:0]           meta_rd_en_o,
  output logic                 [ NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row_o,
  input  hlv_meta_t            [ NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_i,
  output logic                 [ NumReadCopies-1:0][NumHalfBanks-1:0]           value_rd_en_o,
  output logic                 [ NumReadCopies-1:0][NumHalfBanks-1:0][RowBits:0] value_rd_row_o,
  input  hlv_values_t          [ NumReadCopies-1:0][NumHalfBanks-1:0]           value_rd_data_i,
  input  hlv_hb_write_t        [  NumHalfBanks-1:0]                             table_write_i,
  output hlv_conf_req_t        [NumLookupPorts-1:0]                             conf_req_o,
  output hlv_values_t          [NumLookupPorts-1:0]                             conf_values_o,
  input  logic                 [NumLookupPorts-1:0]                             conf_predict_i,
  input  logic                 [NumLookupPorts-1:0][   ValueBits-1:0]           conf_value_i,
  output hlv_lookup_event_t    [NumLookupPorts-1:0]                             lookup_event_o
);

endmodule
