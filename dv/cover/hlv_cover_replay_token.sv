// Cover points of the replay token tables

module hlv_cover_replay_token
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned Tokens = Cfg.Tokens,
    localparam int unsigned TagBits = Cfg.RobIndexBits + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_i,
    input hlv_replay_grant_t [NumDispatch-1:0] grant_o,
    input token_vector_t [NumThreads-1:0] clear_o,
    input logic [NumThreads-1:0][CreditBits-1:0] free_count_o,
    input logic [NumThreads-1:0][Tokens-1:0] live_q,
    input logic [NumThreads-1:0][Tokens-1:0][TagBits-1:0] tag_q
);

  localparam int unsigned IndexBits = Cfg.RobIndexBits;

  // Grants and overwrites of each thread in this cycle
  logic [NumThreads-1:0] granted;
  logic [NumThreads-1:0] granted_past;
  logic overwrite_live;

  always_comb begin
    granted = '0;
    overwrite_live = 1'b0;
    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      granted[dispatch_i[slot].thread] |= grant_o[slot].valid;
      for (int unsigned token = 0; token < Tokens; token++) begin
        overwrite_live |= dispatch_i[slot].valid && live_q[dispatch_i[slot].thread][token] &&
            tag_q[dispatch_i[slot].thread][token][IndexBits-1:0] ==
            dispatch_i[slot].rob_id[IndexBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_past <= '0;
    end else begin
      granted_past <= granted;
    end
  end

  // verilog_format: off
  // Every token of a thread live
  c_credit_zero_thread0 : cover property (@(posedge clk_i) disable iff (!rst_ni) free_count_o[0] == '0);
  c_credit_zero_thread1 : cover property (@(posedge clk_i) disable iff (!rst_ni) free_count_o[1] == '0);

  c_r7_grants_in_consecutive_cycles : cover property (@(posedge clk_i) disable iff (!rst_ni) |(granted & granted_past));
  c_meet_token_freed_and_granted : cover property (@(posedge clk_i) disable iff (!rst_ni) |(granted & {clear_o[1] != '0, clear_o[0] != '0}));
  c_meet_dispatch_over_live_token : cover property (@(posedge clk_i) disable iff (!rst_ni) overwrite_live);
  // verilog_format: on

endmodule
