// Training queues and read-modify-write pipeline

module hlv_train
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault,
  localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg)
) (
  input  logic                                                                    clk_i,
  input  logic                                                                    rst_ni,
  input  hlv_mode_t                                                               mode_i,
  input  logic                                                                    init_busy_i,
  input  logic                 [    NumDomains-1:0]                               suppress_i,
  input  hlv_train_push_t      [NumCommitPorts-1:0]                               push_i,
  output hlv_lane_req_t        [      NumLanes-1:0]                               lane_req_o,
  input  logic                 [      NumLanes-1:0]                               lane_grant_i,
  output hlv_lane_value_read_t [      NumLanes-1:0]                               lane_value_read_o,
  input  hlv_meta_t            [ NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_i,
  input  hlv_values_t          [ NumReadCopies-1:0][NumHalfBanks-1:0]             value_rd_data_i,
  output hlv_hb_write_t        [  NumHalfBanks-1:0]                               table_write_o,
  output logic                 [    NumThreads-1:0][    NumSlots-1:0]             counter_rd_en_o,
  output logic          [NumThreads-1:0][NumSlots-1:0][CounterRowBits-1:0]        counter_rd_row_o,
  input  hlv_counter_row_t     [    NumThreads-1:0][    NumSlots-1:0]             counter_rd_data_i,
  output hlv_counter_write_t   [    NumThreads-1:0][    NumSlots-1:0]             counter_write_o,
  output hlv_victim_req_t      [    NumThreads-1:0]                               victim_req_o,
  input  hlv_victim_rsp_t      [    NumThreads-1:0]                               victim_rsp_i,
  output hlv_nru_touch_t       [    NumThreads-1:0]                               nru_touch_o,
  output logic                 [    NumThreads-1:0]                               occupancy_add_o,
  output logic                 [    NumThreads-1:0][             2:0]             occupancy_sub_o,
  input  hlv_walk_req_t                                                           walk_req_i,
  output logic                                                                    walk_issue_o,
  output logic                                                                    walk_busy_o,
  output hlv_train_event_t     [    NumThreads-1:0]                               train_event_o
);

endmodule
