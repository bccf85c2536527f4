// Cover points of the replay verdict pipeline

module hlv_cover_replay_verdict
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned Entries = hlv_replay_entries(Cfg),
    localparam int unsigned TokenBits = hlv_replay_token_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_replay_verdict_t [NumVerdict-1:0] verdict_i,
    input token_vector_t [NumThreads-1:0] live_i,
    input hlv_replay_rob_t [NumThreads-1:0] flush_i,
    input logic [NumThreads-1:0][Entries-1:0] pending_i,
    input hlv_replay_rob_t [NumThreads-1:0] barrier_o,
    input hlv_replay_events_t [NumThreads-1:0] events_o,
    input logic [NumVerdict-1:0] stage_valid,
    input logic [NumVerdict-1:0] stage_thread,
    input rob_id_t [NumVerdict-1:0] stage_rob_id,
    input logic [NumVerdict-1:0] stage_mispredict,
    input logic [NumVerdict-1:0] stage_hit,
    input logic [NumVerdict-1:0][TokenBits-1:0] stage_token,
    input logic [NumVerdict-1:0] stage_pending,
    input logic [NumVerdict-1:0] stage_freed
);

  localparam int unsigned IndexBits = Cfg.RobIndexBits;

  typedef logic [IndexBits-1:0] index_t;

  function automatic logic squashed_by(hlv_replay_rob_t flush, rob_id_t rob_id);
    return flush.valid && hlv_replay_squashed(rob_id, flush.rob_id, IndexBits);
  endfunction

  // Outcome of each verdict in its match cycle
  logic [NumVerdict-1:0] alive;
  logic [NumVerdict-1:0] counted;
  logic [NumVerdict-1:0] pending;

  always_comb begin
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      logic thread;
      thread = stage_thread[port];
      alive[port] = stage_valid[port] && !squashed_by(flush_i[thread], stage_rob_id[port]);
      pending[port] = stage_pending[port] ||
          pending_i[thread][index_t'(stage_rob_id[port])];
      counted[port] = alive[port] && stage_hit[port] && !pending[port] &&
          live_i[thread][stage_token[port]];
    end
  end

  logic outcome_correct;
  logic outcome_mispredict;
  logic outcome_dropped_pending;
  logic outcome_dropped_freed;
  logic outcome_no_token;
  logic correct_dropped_pending;
  logic counted_under_barrier;
  logic two_counted;
  logic flush_first;
  logic flush_match;

  always_comb begin
    outcome_correct = 1'b0;
    outcome_mispredict = 1'b0;
    outcome_dropped_pending = 1'b0;
    outcome_dropped_freed = 1'b0;
    two_counted = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      outcome_correct |= events_o[thread].correct != '0;
      outcome_mispredict |= events_o[thread].mispredicted != '0;
      outcome_dropped_pending |= events_o[thread].dropped_pending != '0;
      outcome_dropped_freed |= events_o[thread].dropped_freed != '0;
      two_counted |= 3'(events_o[thread].correct) + 3'(events_o[thread].mispredicted) >= 3'd2;
    end

    outcome_no_token = 1'b0;
    correct_dropped_pending = 1'b0;
    counted_under_barrier = 1'b0;
    flush_first = 1'b0;
    flush_match = 1'b0;
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      hlv_replay_rob_t barrier;
      barrier = barrier_o[stage_thread[port]];
      outcome_no_token |= alive[port] && !stage_hit[port] && !stage_freed[port];
      correct_dropped_pending |= alive[port] && stage_hit[port] && pending[port] &&
          !stage_mispredict[port];
      counted_under_barrier |= counted[port] && barrier.valid &&
          !hlv_replay_older(stage_rob_id[port], barrier.rob_id, IndexBits);
      flush_first |= verdict_i[port].valid &&
          squashed_by(flush_i[verdict_i[port].thread], verdict_i[port].rob_id);
      flush_match |= stage_valid[port] &&
          squashed_by(flush_i[stage_thread[port]], stage_rob_id[port]);
    end
  end

  // verilog_format: off
  // Outcomes of the verdict table
  c_verdict_correct : cover property (@(posedge clk_i) disable iff (!rst_ni) outcome_correct);
  c_verdict_mispredict : cover property (@(posedge clk_i) disable iff (!rst_ni) outcome_mispredict);
  c_verdict_dropped_pending : cover property (@(posedge clk_i) disable iff (!rst_ni) outcome_dropped_pending);
  c_verdict_dropped_freed : cover property (@(posedge clk_i) disable iff (!rst_ni) outcome_dropped_freed);
  c_verdict_no_token : cover property (@(posedge clk_i) disable iff (!rst_ni) outcome_no_token);

  // Review findings
  c_r3_correct_verdict_of_pending_load : cover property (@(posedge clk_i) disable iff (!rst_ni) correct_dropped_pending);
  c_r13_verdict_counted_under_barrier : cover property (@(posedge clk_i) disable iff (!rst_ni) counted_under_barrier);

  // Same-cycle meetings
  c_meet_two_verdicts_counted : cover property (@(posedge clk_i) disable iff (!rst_ni) two_counted);
  c_meet_flush_and_verdict_first_cycle : cover property (@(posedge clk_i) disable iff (!rst_ni) flush_first);
  c_meet_flush_and_verdict_match_cycle : cover property (@(posedge clk_i) disable iff (!rst_ni) flush_match);
  // verilog_format: on

endmodule
