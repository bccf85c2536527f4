// Line identity forwarding for one set

module hlv_train_snoop
  import hlv_pkg::*;
  import hlv_train_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault
) (
    input  logic                  [MaxSetBits-1:0] set_i,
    input  logic                  [           1:0] halves_i,
    input  hlv_meta_t             [   NumWays-1:0] array_i,
    input  hlv_train_meta_write_t [  NumLanes-1:0] landed_i,
    input  hlv_train_meta_write_t [  NumLanes-1:0] landing_i,
    input  hlv_train_pending_t    [  NumLanes-1:0] pending_i,
    output hlv_meta_t             [   NumWays-1:0] word_o,
    output hlv_line_id_t          [   NumWays-1:0] id_o
);

  localparam logic [MaxSetBits-1:0] SetMask = MaxSetBits'((1 << Cfg.SetBits) - 1);

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      // Apply the writes of the read cycle, then those of this cycle
      word_o[way] = hlv_meta_forward(array_i[way], set_i, SetMask, 2'(way), landed_i);
      word_o[way] = hlv_meta_forward(word_o[way], set_i, SetMask, 2'(way), landing_i);

      // Apply the decisions of older operations in S2
      id_o[way]   = hlv_line_id(word_o[way]);
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (pending_i[lane].valid && pending_i[lane].ways[way] &&
            (((pending_i[lane].set ^ set_i) & SetMask) == '0)) begin
          if (pending_i[lane].clear) begin
            id_o[way].valid = 1'b0;
          end else begin
            id_o[way] = pending_i[lane].id;
          end
        end
      end

      // Ignore the halves that were not read
      if (!halves_i[way/WaysPerHalf]) begin
        id_o[way].valid = 1'b0;
      end
    end
  end

endmodule
