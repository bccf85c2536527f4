// Invalidation walk sequencer

module hlv_ctx_walk
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           init_busy_i,
    input  logic                           inval_i,
    input  logic          [DomainBits-1:0] inval_domain_i,
    output hlv_walk_req_t                  walk_req_o,
    input  logic                           walk_issue_i,
    input  logic                           walk_busy_i,
    output logic          [NumDomains-1:0] suppress_o,
    output logic          [NumDomains-1:0] active_mask_o,
    output logic          [NumDomains-1:0] pending_mask_o,
    output logic                           active_o,
    output logic                           pending_o
);

  localparam int unsigned SetBits = Cfg.SetBits;
  localparam logic [SetBits-1:0] LastSet = {SetBits{1'b1}};

  logic                  active_q;
  logic                  issuing_q;
  logic [   SetBits-1:0] set_q;
  logic [NumDomains-1:0] active_mask_q;
  logic [NumDomains-1:0] pending_mask_q;
  logic [NumDomains-1:0] inval_mask;
  logic                  pending_any;
  logic                  start;
  logic                  finish;

  // Decode the command
  always_comb begin
    inval_mask = '0;
    inval_mask[inval_domain_i] = inval_i;
  end

  // Start when idle and something waits, end once the last operation has left the pipeline
  assign pending_any = pending_mask_q != '0;
  assign start = !active_q && pending_any && !init_busy_i;
  assign finish = active_q && !issuing_q && !walk_busy_i;

  // Walk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_mask_q <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      active_mask_q <= pending_mask_q;
    end else if (finish) begin
      active_q <= 1'b0;
      active_mask_q <= '0;
    end
  end

  // Step the set on an issue. Both outcomes come from the registers, so the
  // issue, which arrives late in the cycle, only selects between them.
  logic               issuing_held;
  logic               issuing_stepped;
  logic [SetBits-1:0] set_held;
  logic [SetBits-1:0] set_stepped;

  always_comb begin
    issuing_held = issuing_q;
    set_held = set_q;
    if (start) begin
      issuing_held = 1'b1;
      set_held = '0;
    end
    issuing_stepped = issuing_held;
    set_stepped = set_held;
    if (!start && !finish && issuing_q) begin
      if (set_q == LastSet) begin
        issuing_stepped = 1'b0;
      end else begin
        set_stepped = set_q + SetBits'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      set_q <= '0;
    end else begin
      issuing_q <= walk_issue_i ? issuing_stepped : issuing_held;
      set_q <= walk_issue_i ? set_stepped : set_held;
    end
  end

  // Collect commands, including one that arrives as a walk starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_mask_q <= '0;
    end else begin
      pending_mask_q <= (start ? '0 : pending_mask_q) | inval_mask;
    end
  end

  // Outputs
  always_comb begin
    walk_req_o = '0;
    walk_req_o.valid = issuing_q;
    walk_req_o.set = MaxSetBits'(set_q);
    walk_req_o.domains = active_mask_q;
  end

  assign suppress_o = active_mask_q | pending_mask_q;
  assign active_mask_o = active_mask_q;
  assign pending_mask_o = pending_mask_q;
  assign active_o = active_q;
  assign pending_o = pending_any;

  // Assertions
`ifndef SYNTHESIS
  // Keep each property on readable lines, because the formatter splits every $past call
  // verilog_format: off
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // A walk issues only what it requests
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_issue_i |-> issuing_q);

  // Requests and walk masks exist only during a walk
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_q |-> !issuing_q && (active_mask_q == '0));

  // Every walk has something to invalidate
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(active_q) |-> active_mask_q != '0);
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
