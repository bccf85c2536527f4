// Line word forwarding for one set of one copy

module hlv_train_snoop
  import hlv_pkg::*;
  import hlv_train_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                  [MaxSetBits-1:0] set_i,
    input  hlv_meta_t             [   NumWays-1:0] array_i,
    input  hlv_train_meta_write_t                  landed_i,
    input  hlv_train_meta_write_t                  landing_i,
    // A decision that clears ways carries no line, and an allocation writes like an update
    /* verilator lint_off UNUSEDSIGNAL */
    input  hlv_train_pending_t                     pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hlv_meta_t             [   NumWays-1:0] word_o,
    output hlv_line_id_t          [   NumWays-1:0] id_o
);

  localparam logic [MaxSetBits-1:0] SetMask = MaxSetBits'((1 << Cfg.SetBits) - 1);

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      // Apply the write of the read cycle, then the one of this cycle
      word_o[way] = hlv_meta_forward(array_i[way], set_i, SetMask, 2'(way), landed_i);
      word_o[way] = hlv_meta_forward(word_o[way], set_i, SetMask, 2'(way), landing_i);

      // Apply the line of the older operation in S2
      id_o[way]   = hlv_line_id(word_o[way]);
      if (pending_i.valid && !pending_i.clear && pending_i.ways[way] &&
          (((pending_i.set ^ set_i) & SetMask) == '0)) begin
        id_o[way] = pending_i.id;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // A lane decision names exactly the one way it writes
  a_pending_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_i.valid && !pending_i.clear |-> $onehot(
      pending_i.ways
  ));

  a_write_one_set_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      landing_i.en
  ) && $onehot0(
      landed_i.en
  ));
`endif

endmodule
