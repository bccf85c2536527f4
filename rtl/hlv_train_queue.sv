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
  logic             [StageSize-1:0]                stage_valid_q;
  hlv_train_entry_t [StageSize-1:0]                stage_entry_q;
  logic             [StageSize-1:0]                stage_valid_d;
  hlv_train_entry_t [StageSize-1:0]                stage_entry_d;

  // FIFO
  hlv_train_entry_t [    Depth-1:0]                fifo_q;
  logic             [  PtrBits-1:0]                read_ptr_q;
  logic             [  PtrBits-1:0]                write_ptr_q;
  logic             [ FillBits-1:0]                count_q;
  logic             [ WaitBits-1:0]                wait_q;

  logic                                            fifo_empty;
  logic                                            head_valid;
  logic                                            head_suppressed;
  logic                                            pop;
  logic                                            pop_fifo;
  logic                                            pop_stage;
  logic             [  PtrBits-1:0]                write_ptr_next;

  // Next state for no pop (index 0) and for a pop (index 1)
  logic             [          1:0]                pop_fifo_by;
  logic             [          1:0]                pop_stage_by;
  logic             [          1:0][StageSize-1:0] rest_valid_by;
  logic             [          1:0][ FillBits-1:0] space_by;
  logic             [          1:0][StageSize-1:0] rest_push_by;
  logic             [          1:0][ FillBits-1:0] push_count_by;
  logic             [          1:0][          1:0] drop_full_by;
  logic             [          1:0][  PtrBits-1:0] read_ptr_by;
  logic             [          1:0][  PtrBits-1:0] write_ptr_by;
  logic             [          1:0][ FillBits-1:0] count_by;
  logic             [          1:0][ WaitBits-1:0] wait_by;
  logic             [StageSize-1:0]                rest_push;
  hlv_train_entry_t                                first_write;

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
  assign drop_suppressed_o = head_suppressed;
  assign pop = (issue_i && request_o) || drop_suppressed_o;
  assign pop_fifo = pop_fifo_by[pop];
  assign pop_stage = pop_stage_by[pop];
  assign write_ptr_next = ptr_inc(write_ptr_q);

  // Work out both outcomes from the registers alone, so that the issue grant,
  // which arrives late in the cycle, only selects between them
  always_comb begin
    for (int unsigned popped = 0; popped < 2; popped++) begin
      pop_fifo_by[popped]   = (popped != 0) && !fifo_empty;
      pop_stage_by[popped]  = (popped != 0) && fifo_empty;

      // Compact the input stage entries left after the pop
      rest_valid_by[popped] = stage_valid_q;
      if (pop_stage_by[popped]) begin
        rest_valid_by[popped] = {1'b0, stage_valid_q[1]};
      end

      // Move the rest into the FIFO where it fits
      space_by[popped] = DepthCount - count_q + FillBits'(pop_fifo_by[popped]);
      rest_push_by[popped][0] = rest_valid_by[popped][0] && (space_by[popped] != '0);
      rest_push_by[popped][1] = rest_valid_by[popped][1] && (space_by[popped] > FillBits'(1));
      push_count_by[popped] = FillBits'(rest_push_by[popped][0]) +
          FillBits'(rest_push_by[popped][1]);
      drop_full_by[popped] = 2'(rest_valid_by[popped][0] && !rest_push_by[popped][0]) +
          2'(rest_valid_by[popped][1] && !rest_push_by[popped][1]);

      // Step the pointers, the count and the wait
      read_ptr_by[popped] = pop_fifo_by[popped] ? ptr_inc(read_ptr_q) : read_ptr_q;
      if (rest_push_by[popped][1]) begin
        write_ptr_by[popped] = ptr_inc(write_ptr_next);
      end else if (rest_push_by[popped][0]) begin
        write_ptr_by[popped] = write_ptr_next;
      end else begin
        write_ptr_by[popped] = write_ptr_q;
      end
      count_by[popped] = count_q - FillBits'(pop_fifo_by[popped]) + push_count_by[popped];
      if ((popped != 0) || !head_valid) begin
        wait_by[popped] = '0;
      end else if (wait_q != UrgentWait) begin
        wait_by[popped] = wait_q + 1'b1;
      end else begin
        wait_by[popped] = wait_q;
      end
    end
  end

  assign drop_full_o = drop_full_by[pop];
  assign rest_push   = rest_push_by[pop];

  // A pop from the input stage moves its second entry into the FIFO first
  assign first_write = pop_stage ? stage_entry_q[1] : stage_entry_q[0];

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
      read_ptr_q <= read_ptr_by[pop];
      write_ptr_q <= write_ptr_by[pop];
      count_q <= count_by[pop];
      wait_q <= wait_by[pop];
    end
  end

  // Write the FIFO slots. The storage needs no reset because the count guards it.
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (rest_push[0] && (write_ptr_q == PtrBits'(slot))) begin
        fifo_q[slot] <= first_write;
      end else if (rest_push[1] && (write_ptr_next == PtrBits'(slot))) begin
        fifo_q[slot] <= stage_entry_q[1];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // An update enters the input stage one cycle after its commit with at most
  // Depth + StageSize - 1 updates ahead. Each oldest update issues within
  // UrgentWait + 2 cycles, and its line lands three cycles after the issue.
  localparam int unsigned IssueWait = Cfg.UrgentWait + 2;
  localparam int unsigned WriteBound = (Depth + StageSize) * IssueWait + 3;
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
