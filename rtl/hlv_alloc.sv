// Replacement, NRU bits and occupancy

module hlv_alloc
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault,
  localparam int unsigned OccupancyBits = $clog2(NumWays * (1 << Cfg.SetBits) + 1)
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  hlv_victim_req_t [NumThreads-1:0]                 victim_req_i,
  output hlv_victim_rsp_t [NumThreads-1:0]                 victim_rsp_o,
  input  hlv_nru_touch_t  [NumThreads-1:0]                 nru_touch_i,
  input  logic            [NumThreads-1:0]                 occupancy_add_i,
  input  logic            [NumThreads-1:0][           2:0] occupancy_sub_i,
  output logic            [NumThreads-1:0][OccupancyBits-1:0] occupancy_o
);

endmodule
