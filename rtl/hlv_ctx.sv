// Registers, modes, event counters, initialization and walk

module hlv_ctx
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault,
  localparam int unsigned OccupancyBits = $clog2(NumWays * (1 << Cfg.SetBits) + 1)
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  logic                                                 psel_i,
  input  logic                                                 penable_i,
  input  logic                                                 pwrite_i,
  input  logic                [   ApbAddrBits-1:0]             paddr_i,
  input  logic                [   ApbDataBits-1:0]             pwdata_i,
  input  logic                [ ApbDataBits/8-1:0]             pstrb_i,
  input  logic                [               2:0]             pprot_i,
  output logic                                                 pready_o,
  output logic                [   ApbDataBits-1:0]             prdata_o,
  output logic                                                 pslverr_o,
  output logic                                                 ready_o,
  output hlv_mode_t                                            mode_o,
  output logic                                                 init_busy_o,
  output logic                [    NumDomains-1:0]             suppress_o,
  output logic                                                 init_meta_o,
  output logic                                                 init_counter_o,
  output logic                [CounterRowBits-1:0]             init_row_o,
  output hlv_walk_req_t                                        walk_req_o,
  input  logic                                                 walk_issue_i,
  input  logic                                                 walk_busy_i,
  input  hlv_lookup_event_t   [NumLookupPorts-1:0]             lookup_event_i,
  input  hlv_commit_event_t   [NumCommitPorts-1:0]             commit_event_i,
  input  hlv_wb_error_event_t [    NumWbPorts-1:0]             wb_error_event_i,
  input  hlv_train_event_t    [    NumThreads-1:0]             train_event_i,
  input  logic                [    NumThreads-1:0][OccupancyBits-1:0] occupancy_i
);

endmodule
