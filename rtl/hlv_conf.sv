// Confidence counters and value selection

module hlv_conf
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault
) (
  input  logic                                                                clk_i,
  input  logic                                                                rst_ni,
  input  hlv_conf_req_t      [NumLookupPorts-1:0]                             conf_req_i,
  input  hlv_values_t        [NumLookupPorts-1:0]                             conf_values_i,
  output logic               [NumLookupPorts-1:0]                             conf_predict_o,
  output logic               [NumLookupPorts-1:0][ValueBits-1:0]              conf_value_o,
  output logic               [    NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_en_o,
  output logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0][CounterRowBits-1:0] counter_rd_row_o,
  input  hlv_counter_row_t   [    NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_data_i,
  input  hlv_counter_write_t [    NumThreads-1:0][NumSlots-1:0]               counter_write_i
);

endmodule
