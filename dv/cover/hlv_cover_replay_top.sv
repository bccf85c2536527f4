// Cover points at the ports of hlv_replay_top

module hlv_cover_replay_top
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_o,
    input hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_i,
    input logic [NumThreads-1:0][CreditBits-1:0] credit_o,
    input hlv_replay_issue_t [NumIssue-1:0] issue_i,
    input hlv_replay_verdict_t [NumVerdict-1:0] verdict_i,
    input hlv_replay_request_t [NumSlots-1:0] request_o,
    input logic [NumSlots-1:0] request_ready_i,
    input hlv_replay_rob_t [NumThreads-1:0] barrier_o,
    input hlv_replay_rob_t [NumThreads-1:0] flush_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrBits-1:0] paddr_i
);

  localparam int unsigned IndexBits = Cfg.RobIndexBits;
  localparam logic [ApbAddrBits-1:0] CtrlAddress = 12'h004;

  typedef logic [IndexBits-1:0] index_t;

  function automatic logic squashed_by(hlv_replay_rob_t flush, rob_id_t rob_id);
    return flush.valid && hlv_replay_squashed(rob_id, flush.rob_id, IndexBits);
  endfunction

  // Classify the request slots
  logic [NumSlots-1:0][NumThreads-1:0] shown;
  logic [NumThreads-1:0] thread_shown;
  logic refused;

  always_comb begin
    thread_shown = '0;
    refused = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        shown[slot][thread] = request_o[slot].valid && request_o[slot].thread == 1'(thread);
        thread_shown[thread] |= shown[slot][thread];
      end
      refused |= request_o[slot].valid && !request_ready_i[slot];
    end
  end

  // Remember the last cycle's transfers
  hlv_replay_rob_t [NumThreads-1:0] barrier_past;
  logic [NumThreads-1:0] barrier_squashed_past;
  logic [NumThreads-1:0] mispredict_past;
  hlv_replay_dispatch_t [NumDispatch-1:0] dispatch_past;
  hlv_replay_rob_t [NumThreads-1:0] accepted_past;
  logic [NumThreads-1:0] mispredict;

  always_comb begin
    mispredict = '0;
    for (int unsigned port = 0; port < NumVerdict; port++) begin
      if (verdict_i[port].valid && verdict_i[port].mispredict) begin
        mispredict[verdict_i[port].thread] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_past <= '0;
      barrier_squashed_past <= '0;
      mispredict_past <= '0;
      dispatch_past <= '0;
      accepted_past <= '0;
    end else begin
      barrier_past <= barrier_o;
      mispredict_past <= mispredict;
      dispatch_past <= dispatch_i;
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        barrier_squashed_past[thread] <= squashed_by(flush_i[thread], barrier_o[thread].rob_id);
        accepted_past[thread] <= '0;
      end
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (request_o[slot].valid && request_ready_i[slot]) begin
          accepted_past[request_o[slot].thread] <= '{valid: 1'b1, rob_id: request_o[slot].rob_id};
        end
      end
    end
  end

  // Barrier moves
  logic barrier_raised;
  logic barrier_older;
  logic barrier_drained;
  logic barrier_flushed;
  logic barrier_held;

  always_comb begin
    barrier_raised  = 1'b0;
    barrier_older   = 1'b0;
    barrier_drained = 1'b0;
    barrier_flushed = 1'b0;
    barrier_held    = 1'b0;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      barrier_raised |= !barrier_past[thread].valid && barrier_o[thread].valid;
      barrier_older |= barrier_past[thread].valid && barrier_o[thread].valid &&
          hlv_replay_older(barrier_o[thread].rob_id, barrier_past[thread].rob_id, IndexBits);
      barrier_drained |= barrier_past[thread].valid && !barrier_o[thread].valid &&
          !barrier_squashed_past[thread];
      barrier_flushed |= barrier_past[thread].valid && !barrier_o[thread].valid &&
          barrier_squashed_past[thread];
      barrier_held |= barrier_o[thread].valid;
    end
  end

  // Cases of the review findings and of the same-cycle table
  logic replay_then_flush;
  logic request_below_barrier;
  logic request_squashed;
  logic accept_squashed;
  logic verdict_accepted;
  logic reads_last_group;
  logic no_destination;
  logic issue_after_dispatch;
  logic consecutive_mispredicts;
  logic ctrl_write_dispatch;

  always_comb begin
    replay_then_flush = 1'b0;
    request_below_barrier = 1'b0;
    request_squashed = 1'b0;
    accept_squashed = 1'b0;
    verdict_accepted = 1'b0;
    reads_last_group = 1'b0;
    no_destination = 1'b0;
    issue_after_dispatch = 1'b0;
    consecutive_mispredicts = |(mispredict & mispredict_past);
    ctrl_write_dispatch = 1'b0;

    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      replay_then_flush |= accepted_past[thread].valid && flush_i[thread].valid &&
          !squashed_by(flush_i[thread], accepted_past[thread].rob_id);
    end

    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      hlv_replay_request_t request;
      hlv_replay_rob_t barrier;
      request = request_o[slot];
      barrier = barrier_o[request.thread];
      request_below_barrier |= request.valid && barrier.valid &&
          index_t'(request.rob_id) < index_t'(barrier.rob_id);
      request_squashed |= request.valid && squashed_by(flush_i[request.thread], request.rob_id);
      accept_squashed |= request.valid && request_ready_i[slot] &&
          squashed_by(flush_i[request.thread], request.rob_id);
      for (int unsigned port = 0; port < NumVerdict; port++) begin
        verdict_accepted |= request.valid && request_ready_i[slot] && verdict_i[port].valid &&
            verdict_i[port].thread == request.thread && verdict_i[port].rob_id == request.rob_id;
      end
    end

    for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
      hlv_replay_dispatch_t dispatch;
      dispatch = dispatch_i[slot];
      no_destination |= dispatch.valid && !dispatch.dst_valid && dispatch.src_valid != '0;
      ctrl_write_dispatch |= dispatch.valid && dispatch.predicted;
      for (int unsigned older = 0; older < NumDispatch; older++) begin
        hlv_replay_dispatch_t writer;
        writer = dispatch_past[older];
        for (int unsigned source = 0; source < NumSources; source++) begin
          reads_last_group |= dispatch.valid && writer.valid && writer.dst_valid &&
              writer.thread == dispatch.thread && dispatch.src_valid[source] &&
              dispatch.src[source] == writer.dst;
        end
      end
    end
    ctrl_write_dispatch &= psel_i && penable_i && pwrite_i && paddr_i == CtrlAddress;

    for (int unsigned port = 0; port < NumIssue; port++) begin
      for (int unsigned slot = 0; slot < NumDispatch; slot++) begin
        issue_after_dispatch |= issue_i[port].valid && dispatch_past[slot].valid &&
            dispatch_past[slot].thread == issue_i[port].thread &&
            dispatch_past[slot].rob_id == issue_i[port].rob_id;
      end
    end
  end

  // verilog_format: off
  // Write out every slot and thread, because the simulator merges the points of a generate loop
  c_slot0_thread0_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[0][0] && request_ready_i[0]);
  c_slot0_thread0_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[0][0] && !request_ready_i[0]);
  c_slot0_thread1_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[0][1] && request_ready_i[0]);
  c_slot0_thread1_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[0][1] && !request_ready_i[0]);
  c_slot1_thread0_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[1][0] && request_ready_i[1]);
  c_slot1_thread0_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[1][0] && !request_ready_i[1]);
  c_slot1_thread1_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[1][1] && request_ready_i[1]);
  c_slot1_thread1_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[1][1] && !request_ready_i[1]);
  c_slot2_thread0_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[2][0] && request_ready_i[2]);
  c_slot2_thread0_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[2][0] && !request_ready_i[2]);
  c_slot2_thread1_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[2][1] && request_ready_i[2]);
  c_slot2_thread1_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[2][1] && !request_ready_i[2]);
  c_slot3_thread0_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[3][0] && request_ready_i[3]);
  c_slot3_thread0_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[3][0] && !request_ready_i[3]);
  c_slot3_thread1_accepted : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[3][1] && request_ready_i[3]);
  c_slot3_thread1_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) shown[3][1] && !request_ready_i[3]);

  // Credits
  c_credit_full_thread0 : cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_o[0]) == Cfg.Tokens);
  c_credit_full_thread1 : cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_o[1]) == Cfg.Tokens);

  // Barrier
  c_barrier_raised : cover property (@(posedge clk_i) disable iff (!rst_ni) barrier_raised);
  c_barrier_moved_older : cover property (@(posedge clk_i) disable iff (!rst_ni) barrier_older);
  c_barrier_dropped_by_drain : cover property (@(posedge clk_i) disable iff (!rst_ni) barrier_drained);
  c_barrier_dropped_by_flush : cover property (@(posedge clk_i) disable iff (!rst_ni) barrier_flushed);

  // Review findings seen at the ports
  c_r2_flush_after_replay : cover property (@(posedge clk_i) disable iff (!rst_ni) replay_then_flush);
  c_r9_both_threads_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) (&thread_shown) && refused);
  c_r10_request_below_barrier_index : cover property (@(posedge clk_i) disable iff (!rst_ni) request_below_barrier);
  c_r11_read_of_last_group : cover property (@(posedge clk_i) disable iff (!rst_ni) reads_last_group);
  c_r12_no_destination : cover property (@(posedge clk_i) disable iff (!rst_ni) no_destination);
  c_r14_request_squashed : cover property (@(posedge clk_i) disable iff (!rst_ni) request_squashed);

  // The reset must be seen, so this point has no disable
  c_r4_reset_under_barrier : cover property (@(posedge clk_i) ready_o && barrier_held ##1 !rst_ni);

  // Same-cycle meetings seen at the ports
  c_meet_issue_after_dispatch : cover property (@(posedge clk_i) disable iff (!rst_ni) issue_after_dispatch);
  c_meet_accept_and_flush : cover property (@(posedge clk_i) disable iff (!rst_ni) accept_squashed);
  c_meet_verdict_and_accept : cover property (@(posedge clk_i) disable iff (!rst_ni) verdict_accepted);
  c_meet_consecutive_mispredicts : cover property (@(posedge clk_i) disable iff (!rst_ni) consecutive_mispredicts);
  c_meet_ctrl_write_and_dispatch : cover property (@(posedge clk_i) disable iff (!rst_ni) ctrl_write_dispatch);
  // verilog_format: on

endmodule
