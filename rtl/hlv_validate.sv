// Writeback validation

module hlv_validate
  import hlv_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Cfg is kept so that every unit takes the same configuration parameter
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type wb_req_t = hlv_wb_req_t,
    parameter type mispredict_t = hlv_mispredict_t,
    parameter type flush_req_t = hlv_flush_req_t
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  wb_req_t             [NumWbPorts-1:0]                 wb_req_i,
    input  flush_req_t          [NumThreads-1:0]                 flush_req_i,
    output logic                [NumWbPorts-1:0][VpqIdxBits-1:0] view_idx_o,
    input  hlv_vpq_view_t       [NumWbPorts-1:0]                 view_i,
    output hlv_vpq_wb_t         [NumWbPorts-1:0]                 wb_o,
    output mispredict_t         [NumThreads-1:0]                 mispredict_o,
    output hlv_wb_error_event_t [NumWbPorts-1:0]                 wb_error_event_o
);

  // Check every writeback against its entry
  logic [NumWbPorts-1:0] candidate;

  always_comb begin
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      logic thread;
      logic live;
      logic pass;
      logic same_value;
      thread = wb_req_i[port].thread;
      view_idx_o[port] = wb_req_i[port].vpq_idx;

      live = wb_req_i[port].valid && !(flush_req_i[thread].valid && hlv_rob_squashed(
                                       wb_req_i[port].rob_id, flush_req_i[thread].rob_id));
      pass = view_i[port].valid && view_i[port].thread == thread &&
          view_i[port].rob_id == wb_req_i[port].rob_id;
      same_value = view_i[port].value == wb_req_i[port].value;

      wb_o[port] = '{
          valid: live && pass,
          idx: wb_req_i[port].vpq_idx,
          correct: view_i[port].predicted && same_value,
          value: wb_req_i[port].value
      };

      candidate[port] = live && wb_req_i[port].consumed &&
          (!pass || !view_i[port].predicted || !same_value);

      wb_error_event_o[port] = '{
          valid: live && (!pass || (wb_req_i[port].consumed && !view_i[port].predicted)),
          thread: thread
      };
    end
  end

  // Compare ROB ages of the ports pairwise, independent of the checks
  logic [NumWbPorts-1:0][NumWbPorts-1:0] older;

  always_comb begin
    for (int unsigned port = 0; port < NumWbPorts; port++) begin
      for (int unsigned other = 0; other < NumWbPorts; other++) begin
        older[port][other] = hlv_rob_older(wb_req_i[port].rob_id, wb_req_i[other].rob_id);
      end
    end
  end

  // Select the oldest candidate of each thread
  // A candidate qualifies when no other candidate of its thread is older. ROB
  // age orders only ids within 256 of each other, so three candidates can each
  // have an older one; then none qualifies and the lowest candidate is taken.
  // Among several qualifying candidates (equal ids) the lowest port is taken.
  logic [NumThreads-1:0][NumWbPorts-1:0] thread_candidate;
  logic [NumThreads-1:0][NumWbPorts-1:0] qualify;
  logic [NumThreads-1:0][NumWbPorts-1:0] select;
  mispredict_t [NumThreads-1:0] report_d;
  mispredict_t [NumThreads-1:0] report_q;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        thread_candidate[thread][port] = candidate[port] && wb_req_i[port].thread == 1'(thread);
      end

      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        qualify[thread][port] = thread_candidate[thread][port];
        for (int unsigned other = 0; other < NumWbPorts; other++) begin
          if (other != port) begin
            qualify[thread][port] &= !thread_candidate[thread][other] || !older[other][port];
          end
        end
      end

      report_d[thread] = '0;
      for (int unsigned port = 0; port < NumWbPorts; port++) begin
        logic pick;
        logic taken;
        pick = |qualify[thread] ? qualify[thread][port] : thread_candidate[thread][port];
        taken = 1'b0;
        for (int unsigned lower = 0; lower < port; lower++) begin
          taken |= |qualify[thread] ? qualify[thread][lower] : thread_candidate[thread][lower];
        end
        select[thread][port] = pick && !taken;
        report_d[thread].valid |= select[thread][port];
        report_d[thread].rob_id |= select[thread][port] ? wb_req_i[port].rob_id : '0;
        report_d[thread].vpq_idx |= select[thread][port] ? wb_req_i[port].vpq_idx : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= report_d;
    end
  end

  assign mispredict_o = report_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    a_one_report_per_thread :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select[thread]));

    a_report_follows_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !mispredict_o[thread].valid || $past(
        |thread_candidate[thread]
    ));

    a_candidate_is_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
        rst_ni && |thread_candidate[thread]
    ) || mispredict_o[thread].valid);

    for (genvar port = 0; port < NumWbPorts; port++) begin : g_port
      // The report has no older candidate, unless every candidate had one
      a_report_is_oldest :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(mispredict_o[thread].valid && $past(
          |qualify[thread] && thread_candidate[thread][port]
      ) && hlv_rob_older(
          $past(wb_req_i[port].rob_id), mispredict_o[thread].rob_id
      )));

      // With no candidate unordered below it, the lowest candidate is reported
      a_report_lowest_when_unordered :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(mispredict_o[thread].valid && $past(
          !(|qualify[thread]) && thread_candidate[thread][port] &&
          !(|(thread_candidate[thread] & ((NumWbPorts)'(1) << port) - 1))
      )) || mispredict_o[thread].rob_id == $past(wb_req_i[port].rob_id));
    end
  end
`endif

endmodule
