// Selective-replay testbench package

package hlv_replay_tb_pkg;
  import hlv_replay_pkg::*;

  // Inputs of one cycle
  typedef struct packed {
    logic rst_n;
    hlv_replay_dispatch_t [NumDispatch-1:0] dispatch;
    hlv_replay_issue_t [NumIssue-1:0] issue;
    hlv_replay_verdict_t [NumVerdict-1:0] verdict;
    hlv_replay_rob_t [NumThreads-1:0] flush;
    logic [NumSlots-1:0] request_ready;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbAddrBits-1:0] paddr;
    logic [ApbDataBits-1:0] pwdata;
    logic [ApbDataBits/8-1:0] pstrb;
    logic [2:0] pprot;
  } hlv_replay_tb_in_t;

  // Outputs of one cycle, sampled before the rising edge
  typedef struct packed {
    logic ready;
    logic [NumThreads-1:0][CreditBits-1:0] credit;
    hlv_replay_request_t [NumSlots-1:0] request;
    hlv_replay_rob_t [NumThreads-1:0] barrier;
    hlv_replay_rob_t [NumThreads-1:0] refetch;
    logic pready;
    logic [ApbDataBits-1:0] prdata;
    logic pslverr;
  } hlv_replay_tb_out_t;

  // Register map
  localparam logic [ApbAddrBits-1:0] RegId = 12'h000;
  localparam logic [ApbAddrBits-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrBits-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrBits-1:0] RegErrors = 12'h00C;
  localparam logic [ApbAddrBits-1:0] RegClear = 12'h010;
  localparam logic [ApbDataBits-1:0] ReplayIdValue = 32'h484C5652;
  localparam logic [ApbDataBits-1:0] ReplayCtrlEnable = 32'h1;
  localparam logic [ApbDataBits-1:0] ReplayCtrlRefetchOnly = 32'h2;

  // Event counter indices
  localparam int unsigned CntGranted = 0;
  localparam int unsigned CntCorrect = 1;
  localparam int unsigned CntMispredicted = 2;
  localparam int unsigned CntDroppedPending = 3;
  localparam int unsigned CntDroppedFreed = 4;
  localparam int unsigned CntRequested = 5;
  localparam int unsigned CntAccepted = 6;
  localparam int unsigned CntRefetch = 7;
  localparam int unsigned CntBarrier = 8;
  localparam int unsigned CntNoToken = 9;
  localparam int unsigned CntErrors = 10;
  localparam int unsigned NumCounters = 11;

  function automatic logic [ApbAddrBits-1:0] replay_counter_address(int unsigned thread,
                                                             int unsigned index, bit high);
    return ApbAddrBits'(32'h100 + 32'h100 * thread + 8 * index + (high ? 4 : 0));
  endfunction

// Port trace of one cycle, kept in a class so that it is not copied into every caller of tick
  class hlv_replay_trace;
    static function void print(hlv_replay_tb_in_t in, hlv_replay_tb_out_t out,
                               longint unsigned cycle);
      string line;
      line = $sformatf("TRACE %0d rst_n %0d ready %0d credit %0d/%0d", cycle, in.rst_n, out.ready,
                       out.credit[0], out.credit[1]);
      for (int i = 0; i < NumDispatch; i++)
        if (in.dispatch[i].valid)
          line = {line, $sformatf(" | D t%0d r%0d d%0s s%0s%0s%0s%0s", in.dispatch[i].thread,
                                  in.dispatch[i].rob_id,
                                  in.dispatch[i].dst_valid ? $sformatf("%0d", in.dispatch[i].dst) : "-",
                                  in.dispatch[i].src_valid[0] ? $sformatf("%0d", in.dispatch[i].src[0]) : "-",
                                  in.dispatch[i].src_valid[1] ? $sformatf(",%0d", in.dispatch[i].src[1]) : "",
                                  in.dispatch[i].src_valid[2] ? $sformatf(",%0d", in.dispatch[i].src[2]) : "",
                                  in.dispatch[i].predicted ? " P" : "")};
      for (int i = 0; i < NumIssue; i++)
        if (in.issue[i].valid)
          line = {line, $sformatf(" | I t%0d r%0d", in.issue[i].thread, in.issue[i].rob_id)};
      for (int i = 0; i < NumVerdict; i++)
        if (in.verdict[i].valid)
          line = {line, $sformatf(" | V t%0d r%0d %s", in.verdict[i].thread, in.verdict[i].rob_id,
                                  in.verdict[i].mispredict ? "miss" : "ok")};
      for (int i = 0; i < NumThreads; i++)
        if (in.flush[i].valid) line = {line, $sformatf(" | F t%0d r%0d", i, in.flush[i].rob_id)};
      for (int i = 0; i < NumSlots; i++)
        if (out.request[i].valid)
          line = {line, $sformatf(" | R%0d t%0d r%0d%s", i, out.request[i].thread,
                                  out.request[i].rob_id, in.request_ready[i] ? " acc" : "")};
      for (int i = 0; i < NumThreads; i++)
        if (out.barrier[i].valid) line = {line, $sformatf(" | B t%0d r%0d", i, out.barrier[i].rob_id)};
      for (int i = 0; i < NumThreads; i++)
        if (out.refetch[i].valid) line = {line, $sformatf(" | X t%0d r%0d", i, out.refetch[i].rob_id)};
      if (in.psel)
        line = {line, $sformatf(" | APB %s %h %h en %0d rdy %0d rd %h err %0d", in.pwrite ? "W" : "R",
                                in.paddr, in.pwdata, in.penable, out.pready, out.prdata, out.pslverr)};
      $display("%s", line);
    endfunction
  endclass

  `include "hlv_replay_model.svh"
  `include "hlv_replay_core.svh"

endpackage
