// Cover points of the mode registers

module hlv_cover_ctx
  import hlv_pkg::*;
#(
    parameter int unsigned ClearDelay = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sharing_pending,
    input logic [ClearDelay-1:0] clear_delay
);

  // A return to shared mode that waits for the partition clear
  c_sharing_deferred_by_partition_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sharing_pending && (|clear_delay));

endmodule
