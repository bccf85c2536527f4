// Cover points of a training queue

module hlv_cover_queue
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned FillBits = $clog2(Cfg.TrainQueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_train_push_t [NumCommitPorts-1:0] push_i,
    input logic [FillBits-1:0] count_q
);

  // Two updates arrive while the queue is at the urgent level or above
  c_burst_into_filling_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (&{push_i[1].valid, push_i[0].valid}) && 32'(count_q) >= Cfg.UrgentLevel);

endmodule
