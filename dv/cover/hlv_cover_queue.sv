// Cover points of a training queue

module hlv_cover_queue
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    parameter int unsigned Thread = 0,
    localparam int unsigned FillBits = $clog2(Cfg.TrainQueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_train_push_t [NumCommitPorts-1:0] push_i,
    input logic [FillBits-1:0] count_q
);

  // Count the pushes of this queue's thread
  logic [NumCommitPorts-1:0] own_push;

  always_comb begin
    for (int unsigned port = 0; port < NumCommitPorts; port++) begin
      own_push[port] = push_i[port].valid && push_i[port].thread == 1'(Thread);
    end
  end

  // Two updates arrive while the queue is at the urgent level or above
  c_burst_into_filling_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (&own_push) && 32'(count_q) >= Cfg.UrgentLevel);

endmodule
