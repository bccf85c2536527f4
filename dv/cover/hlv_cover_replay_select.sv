// Cover points of the replay request select

module hlv_cover_replay_select
  import hlv_replay_pkg::*;
#(
    localparam int unsigned KindBits = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumThreads-1:0][KindBits-1:0] first_kind,
    input logic [NumThreads-1:0][KindBits-1:0] second_kind
);

  // Range kinds as the select encodes them
  localparam logic [KindBits-1:0] KindNone = 2'd0;
  localparam logic [KindBits-1:0] KindLower = 2'd3;

  // A thread whose second range is the lower part of the barrier's group
  logic lower_second;

  always_comb begin
    lower_second = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      lower_second |= first_kind[thread] != KindNone && second_kind[thread] == KindLower;
    end
  end

  // verilog_format: off
  c_select_lower_part_second_range : cover property (@(posedge clk_i) disable iff (!rst_ni) lower_second);
  // verilog_format: on

endmodule
