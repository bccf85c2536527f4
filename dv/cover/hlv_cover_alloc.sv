// Cover points of replacement

module hlv_cover_alloc
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumSets = 1 << Cfg.SetBits
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_nru_touch_t [NumThreads-1:0] nru_touch_i,
    input logic [NumSets-1:0][NumWays-1:0] nru_q
);

  // Touches that clear the NRU bits of a thread's two partitioned ways
  logic partitioned_reset;

  always_comb begin
    partitioned_reset = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      logic [NumWays-1:0] bits;
      bits = nru_q[nru_touch_i[thread].set[Cfg.SetBits-1:0]] |
          (NumWays'(1) << nru_touch_i[thread].way);
      if (nru_touch_i[thread].valid && nru_touch_i[thread].allowed != '1 &&
          (bits & nru_touch_i[thread].allowed) == nru_touch_i[thread].allowed) begin
        partitioned_reset = 1'b1;
      end
    end
  end

  c_nru_reset_partitioned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) partitioned_reset);

endmodule
