// Training queue of one thread

module hlv_train_queue
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    parameter int unsigned Thread = 0
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  hlv_train_push_t  [NumCommitPorts-1:0] push_i,
    input  logic             [    NumDomains-1:0] suppress_i,
    input  logic                                  init_busy_i,
    input  logic                                  hold_drop_i,
    input  logic                                  issue_i,
    output logic                                  request_o,
    output logic                                  urgent_o,
    output hlv_train_entry_t                      head_o,
    output logic                                  drop_suppressed_o,
    output logic             [               1:0] drop_full_o
);

  localparam int unsigned Depth = Cfg.TrainQueueDepth;
  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FillBits = $clog2(Depth + 1);
  localparam int unsigned WaitBits = $clog2(Cfg.UrgentWait + 1);
  localparam int unsigned StageSize = NumCommitPorts;
  localparam logic [FillBits-1:0] DepthCount = FillBits'(Depth);
  localparam logic [FillBits-1:0] UrgentLevel = FillBits'(Cfg.UrgentLevel);
  localparam logic [WaitBits-1:0] UrgentWait = WaitBits'(Cfg.UrgentWait);

  // Input stage
  logic             [StageSize-1:0] stage_valid_q;
  hlv_train_entry_t [StageSize-1:0] stage_entry_q;
  logic             [StageSize-1:0] stage_valid_d;
  hlv_train_entry_t [StageSize-1:0] stage_entry_d;

  // FIFO
  hlv_train_entry_t [    Depth-1:0] fifo_q;
  logic             [  PtrBits-1:0] read_ptr_q;
  logic             [  PtrBits-1:0] write_ptr_q;
  logic             [ FillBits-1:0] count_q;
  logic             [ WaitBits-1:0] wait_q;

  logic                             fifo_empty;
  logic                             head_valid;
  logic                             head_suppressed;
  logic                             pop;
  logic                             pop_fifo;
  logic                             pop_stage;
  logic             [StageSize-1:0] rest_valid;
  hlv_train_entry_t [StageSize-1:0] rest_entry;
  logic             [ FillBits-1:0] space;
  logic             [StageSize-1:0] rest_push;
  logic             [ FillBits-1:0] push_count;
  logic             [  PtrBits-1:0] write_ptr_next;
  logic             [  PtrBits-1:0] write_ptr_after;

  function automatic logic [PtrBits-1:0] ptr_inc(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Select the head
  assign fifo_empty = (count_q == '0);
  assign head_valid = !fifo_empty || stage_valid_q[0];
  assign head_o = fifo_empty ? stage_entry_q[0] : fifo_q[read_ptr_q];
  assign head_suppressed = head_valid && suppress_i[head_o.domain];

  // Request the head or drop it when suppressed
  assign request_o = head_valid && !head_suppressed && !init_busy_i;
  assign urgent_o = request_o && ((wait_q >= UrgentWait) || (count_q >= UrgentLevel));
  assign drop_suppressed_o = head_suppressed && !hold_drop_i;
  assign pop = (issue_i && request_o) || drop_suppressed_o;
  assign pop_fifo = pop && !fifo_empty;
  assign pop_stage = pop && fifo_empty;

  // Compact the input stage entries left after the pop
  always_comb begin
    rest_valid = stage_valid_q;
    rest_entry = stage_entry_q;
    if (pop_stage) begin
      rest_valid = {1'b0, stage_valid_q[1]};
      rest_entry = {stage_entry_q[1], stage_entry_q[1]};
    end
  end

  // Move the rest into the FIFO where it fits
  always_comb begin
    space = DepthCount - count_q + FillBits'(pop_fifo);
    rest_push[0] = rest_valid[0] && (space != '0);
    rest_push[1] = rest_valid[1] && (space > FillBits'(1));
    push_count = FillBits'(rest_push[0]) + FillBits'(rest_push[1]);
    drop_full_o = 2'(rest_valid[0] && !rest_push[0]) + 2'(rest_valid[1] && !rest_push[1]);
    write_ptr_next = ptr_inc(write_ptr_q);
    write_ptr_after = rest_push[1] ?
        ptr_inc(write_ptr_next) : (rest_push[0] ? write_ptr_next : write_ptr_q);
  end

  // Load the pushes of this thread, oldest first
  always_comb begin
    stage_valid_d = '0;
    stage_entry_d = stage_entry_q;
    for (int port = 0; port < NumCommitPorts; port++) begin
      if (push_i[port].valid && (push_i[port].thread == 1'(Thread))) begin
        if (stage_valid_d[0]) begin
          stage_valid_d[1] = 1'b1;
          stage_entry_d[1] = push_i[port].entry;
        end else begin
          stage_valid_d[0] = 1'b1;
          stage_entry_d[0] = push_i[port].entry;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_entry_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
      wait_q <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
      stage_entry_q <= stage_entry_d;
      if (pop_fifo) begin
        read_ptr_q <= ptr_inc(read_ptr_q);
      end
      write_ptr_q <= write_ptr_after;
      count_q <= count_q - FillBits'(pop_fifo) + push_count;

      // Count the cycles the head waits
      if (pop || !head_valid) begin
        wait_q <= '0;
      end else if (wait_q != UrgentWait) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // FIFO storage needs no reset because the count guards it
  always_ff @(posedge clk_i) begin
    if (rest_push[0]) begin
      fifo_q[write_ptr_q] <= rest_entry[0];
    end
    if (rest_push[1]) begin
      fifo_q[write_ptr_next] <= rest_entry[1];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The last line write of an update lands three cycles after its issue
  localparam int unsigned WriteBound = (Depth + 2) * (Cfg.UrgentWait + 3) + 4;
  localparam int unsigned HeadBound = WriteBound - 3;

  typedef logic [63:0] stamp_t;

  stamp_t                 cycle_q;
  stamp_t [StageSize-1:0] stage_stamp_q;
  stamp_t [    Depth-1:0] fifo_stamp_q;
  stamp_t                 head_stamp;
  stamp_t [StageSize-1:0] rest_stamp;

  assign head_stamp = fifo_empty ? stage_stamp_q[0] : fifo_stamp_q[read_ptr_q];

  always_comb begin
    rest_stamp = stage_stamp_q;
    if (pop_stage) begin
      rest_stamp = {stage_stamp_q[1], stage_stamp_q[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      stage_stamp_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      stage_stamp_q <= {2{cycle_q}};
      if (rest_push[0]) begin
        fifo_stamp_q[write_ptr_q] <= rest_stamp[0];
      end
      if (rest_push[1]) begin
        fifo_stamp_q[write_ptr_next] <= rest_stamp[1];
      end
    end
  end

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= DepthCount);

  a_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_fifo |-> count_q != '0);

  a_pop_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> head_valid);

  a_one_pop_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_i && drop_suppressed_o));

  a_issue_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> request_o);

  a_stage_compact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q[1] |-> stage_valid_q[0]);

  // The head is the oldest entry, so its age bounds every entry behind it
  a_update_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid |-> (cycle_q - head_stamp) <= stamp_t'(HeadBound));
`endif

endmodule
