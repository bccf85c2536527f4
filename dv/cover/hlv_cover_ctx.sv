// Cover points of the mode registers

module hlv_cover_ctx
  import hlv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sharing_pending,
    input logic partition_active
);

  // A return to shared mode that waits for the partition walk
  c_sharing_deferred_by_partition_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sharing_pending && partition_active);

endmodule
