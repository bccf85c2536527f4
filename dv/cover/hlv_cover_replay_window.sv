// Cover points of the replay window

module hlv_cover_replay_window
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault,
    localparam int unsigned Entries = hlv_replay_entries(Cfg),
    localparam int unsigned Tokens = Cfg.Tokens,
    localparam int unsigned PregBits = Cfg.PregBits
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_i,
    input hlv_replay_issue_t [NumIssue-1:0] issue_i,
    input logic [NumIssue-1:0] issue_stale_i,
    input logic [NumIssue-1:0] issue_take_o,
    input hlv_replay_verdict_t [NumVerdict-1:0] verdict_i,
    input token_vector_t [NumThreads-1:0] live_i,
    input hlv_replay_free_t [NumVerdict-1:0] free_o,
    input token_vector_t [NumThreads-1:0] match_o,
    input hlv_replay_rob_t [NumThreads-1:0] flush_i,
    input hlv_replay_accept_t [NumSlots-1:0] accept_i,
    input hlv_replay_reg_t [NumSlots-1:0] accept_dst_o,
    input logic [NumThreads-1:0][Entries-1:0] valid_q,
    input logic [NumThreads-1:0][Entries-1:0] issued_q,
    input logic [NumThreads-1:0][Entries-1:0] wrap_q,
    input logic [NumThreads-1:0][Entries-1:0] predicted_q,
    input logic [NumThreads-1:0][Entries-1:0] had_token_q,
    input logic [NumThreads-1:0][Entries-1:0][Tokens-1:0] vector_q,
    input logic [NumThreads-1:0][Entries-1:0][PregBits:0] dst_q
);

  localparam int unsigned IndexBits = Cfg.RobIndexBits;

  typedef logic [IndexBits-1:0] index_t;

  function automatic logic squashed_by(hlv_replay_rob_t flush, rob_id_t rob_id);
    return flush.valid && hlv_replay_squashed(rob_id, flush.rob_id, IndexBits);
  endfunction

  // Entry named by a ROB id, valid and of the same wrap
  function automatic logic entry_live(logic thread, rob_id_t rob_id);
    index_t index;
    index = index_t'(rob_id);
    return valid_q[thread][index] && wrap_q[thread][index] == rob_id[IndexBits];
  endfunction

  // Keep the ROB ids of the last cycle's verdicts, which reach their match now
  rob_id_t [NumVerdict-1:0] verdict_rob_past;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_rob_past <= '0;
    end else begin
      for (int unsigned port = 0; port < NumVerdict; port++) begin
        verdict_rob_past[port] <= verdict_i[port].rob_id;
      end
    end
  end

  // Tokens freed by counted verdicts in this cycle
  logic [NumThreads-1:0][Tokens-1:0] verdict_freed;

  always_comb begin
    verdict_freed = '0;
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      if (free_o[port].valid) begin
        verdict_freed[free_o[port].thread][free_o[port].token] = 1'b1;
      end
    end
  end

  // Classify issue reports and acceptances
  logic stale_at_issue;
  logic accept_meets_issue;
  logic accept_meets_reader;
  logic accept_meets_match;
  logic match_meets_issue;

  always_comb begin
    stale_at_issue = |(issue_stale_i & issue_take_o);
    accept_meets_issue = 1'b0;
    accept_meets_reader = 1'b0;
    accept_meets_match = 1'b0;
    match_meets_issue = 1'b0;

    for (int unsigned port = 0; port < NumIssue; port++) begin
      hlv_replay_issue_t issue;
      index_t index;
      issue = issue_i[port];
      index = index_t'(issue.rob_id);
      match_meets_issue |= issue_take_o[port] && !issued_q[issue.thread][index] &&
          |(vector_q[issue.thread][index] & match_o[issue.thread][Tokens-1:0]);
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        accept_meets_issue |= issue.valid && accept_i[slot].valid &&
            accept_i[slot].thread == issue.thread && accept_i[slot].rob_id == issue.rob_id &&
            entry_live(issue.thread, issue.rob_id);
        for (int unsigned source = 0; source < NumSources; source++) begin
          accept_meets_reader |= issue_take_o[port] && accept_dst_o[slot].valid &&
              issue.src_valid[source] && issue.src[source] == accept_dst_o[slot].dst;
        end
      end
    end

    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      hlv_replay_accept_t accept;
      index_t index;
      accept = accept_i[slot];
      index = index_t'(accept.rob_id);
      accept_meets_match |= accept.valid && entry_live(accept.thread, accept.rob_id) &&
          !squashed_by(flush_i[accept.thread], accept.rob_id) &&
          |(vector_q[accept.thread][index] & match_o[accept.thread][Tokens-1:0]);
    end
  end

  // Scan the entries for the matches, frees and flushes of this cycle
  logic flush_squashes_consumer;
  logic match_marks_load;
  logic dispatch_over_match;
  logic free_meets_reader;

  always_comb begin
    flush_squashes_consumer = 1'b0;
    match_marks_load = 1'b0;
    dispatch_over_match = 1'b0;
    free_meets_reader = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        logic valid;
        logic matched;
        logic marked;
        logic freed;
        rob_id_t rob_id;
        valid = valid_q[thread][entry];
        rob_id = rob_id_t'({wrap_q[thread][entry], index_t'(entry)});
        matched = valid && issued_q[thread][entry] &&
            |(vector_q[thread][entry] & match_o[thread][Tokens-1:0]);

        // A flush leaves the registers as they are, so a squashed producer still names the
        // register that the match marks
        marked = issued_q[thread][entry] && dst_q[thread][entry][PregBits] &&
            |(vector_q[thread][entry] & match_o[thread][Tokens-1:0]);
        freed = |(vector_q[thread][entry] & verdict_freed[thread]);
        for (int unsigned port = 0; port < NumVerdict; port++) begin
          freed |= free_o[port].valid && free_o[port].thread == 1'(thread) &&
              index_t'(verdict_rob_past[port]) == index_t'(entry);
        end
        freed &= valid && dst_q[thread][entry][PregBits];

        flush_squashes_consumer |= valid && issued_q[thread][entry] &&
            squashed_by(flush_i[thread], rob_id) &&
            |(vector_q[thread][entry] & live_i[thread][Tokens-1:0]);
        match_marks_load |= matched && predicted_q[thread][entry] && had_token_q[thread][entry];

        for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
          hlv_replay_dispatch_t dispatch;
          dispatch = dispatch_i[slot];
          dispatch_over_match |= marked && dispatch.valid && dispatch.dst_valid &&
              dispatch.dst[PregBits-1:0] == dst_q[thread][entry][PregBits-1:0];
          for (int unsigned source = 0; source < NumSources; source++) begin
            free_meets_reader |= freed && dispatch.valid && dispatch.thread == 1'(thread) &&
                dispatch.src_valid[source] &&
                dispatch.src[source][PregBits-1:0] == dst_q[thread][entry][PregBits-1:0];
          end
        end
      end
    end
  end

  // verilog_format: off
  c_stale_source_at_issue : cover property (@(posedge clk_i) disable iff (!rst_ni) stale_at_issue);

  // Review findings
  c_r1_flush_squashes_issued_consumer : cover property (@(posedge clk_i) disable iff (!rst_ni) flush_squashes_consumer);
  c_r5_accept_and_issue : cover property (@(posedge clk_i) disable iff (!rst_ni) accept_meets_issue);
  c_r6_match_and_issue_of_dependent : cover property (@(posedge clk_i) disable iff (!rst_ni) match_meets_issue);
  c_r8_match_marks_predicted_load : cover property (@(posedge clk_i) disable iff (!rst_ni) match_marks_load);

  // Same-cycle meetings
  c_meet_verdict_free_and_dispatch_reader : cover property (@(posedge clk_i) disable iff (!rst_ni) free_meets_reader);
  c_meet_accept_producer_and_reader : cover property (@(posedge clk_i) disable iff (!rst_ni) accept_meets_reader);
  c_meet_accept_and_match : cover property (@(posedge clk_i) disable iff (!rst_ni) accept_meets_match);
  c_meet_dispatch_over_match : cover property (@(posedge clk_i) disable iff (!rst_ni) dispatch_over_match);
  // verilog_format: on

endmodule
