// Replay registers, modes and event counters

module hlv_replay_ctx
  import hlv_replay_pkg::*;
#(
    parameter hlv_replay_cfg_t Cfg = HlvReplayCfgDefault
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   psel_i,
    input  logic                                                   penable_i,
    input  logic                                                   pwrite_i,
    input  logic               [  ApbAddrBits-1:0]                 paddr_i,
    input  logic               [  ApbDataBits-1:0]                 pwdata_i,
    input  logic               [ApbDataBits/8-1:0]                 pstrb_i,
    input  logic               [              2:0]                 pprot_i,
    output logic                                                   pready_o,
    output logic               [  ApbDataBits-1:0]                 prdata_o,
    output logic                                                   pslverr_o,
    output logic                                                   ready_o,
    output hlv_replay_mode_t                                       mode_o,
    input  hlv_replay_events_t [   NumThreads-1:0]                 events_i,
    input  hlv_replay_errors_t [   NumThreads-1:0]                 errors_i,
    input  logic               [   NumThreads-1:0]                 barrier_valid_i,
    input  logic               [   NumThreads-1:0][CreditBits-1:0] free_count_i
);

  localparam int unsigned HoldBits = EventCounterBits - ApbDataBits;
  localparam int unsigned CounterIndexBits = 5;
  localparam int unsigned CounterPageLsb = 8;
  localparam int unsigned CounterPageBits = ApbAddrBits - CounterPageLsb;
  localparam int unsigned ErrorKinds = 4;
  localparam int unsigned ErrorBits = NumThreads * ErrorKinds;

  // Register offsets
  localparam logic [ApbAddrBits-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrBits-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrBits-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrBits-1:0] AddrErrors = 12'h00C;
  localparam logic [ApbAddrBits-1:0] AddrClear = 12'h010;

  localparam logic [ApbDataBits-1:0] IdValue = 32'h484C_5652;

  // Field positions
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlRefetchOnly = 1;
  localparam int unsigned StatusBarrier = 0;
  localparam int unsigned StatusCredit0 = 4;
  localparam int unsigned StatusCredit1 = 12;
  localparam int unsigned ErrorNoCredit = 0;
  localparam int unsigned ErrorVerdict = 1;
  localparam int unsigned ErrorOverwrite = 2;
  localparam int unsigned ErrorIssue = 3;
  localparam int unsigned ClearAll = 0;
  localparam int unsigned CounterHigh = 2;
  localparam int unsigned CounterIndex = 3;

  // Reset values
  localparam logic CtrlEnableReset = 1'b1;

  // Registers outside the counter pages
  typedef enum logic [3:0] {
    RegisterNone,
    RegisterId,
    RegisterCtrl,
    RegisterStatus,
    RegisterErrors,
    RegisterClear
  } register_e;

  // Address decode
  typedef struct packed {
    logic                        misaligned;
    logic                        counter_region;
    logic                        counter_thread;
    logic [CounterIndexBits-1:0] counter_index;
    logic                        counter_high;
    logic                        writable;
    register_e                   select;
  } apb_decode_t;

  logic                        ready_q;
  logic                        ctrl_enable_q;
  logic                        ctrl_refetch_only_q;
  logic [       ErrorBits-1:0] error_q;
  logic [       ErrorBits-1:0] error_set;
  logic [        HoldBits-1:0] hold_q;

  logic [ CounterPageBits-1:0] counter_page;
  apb_decode_t                 decode;
  apb_decode_t                 decode_q;

  logic                        access;
  logic                        known;
  logic                        error;
  logic                        write_ok;
  logic                        read_ok;
  logic [     ApbDataBits-1:0] read_data;

  logic                        counter_known;
  logic [EventCounterBits-1:0] counter_value;

  logic                        ctrl_write;
  logic                        errors_write;
  logic                        clear;

  // Upper write data and PPROT[2:1] have no field
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        unused_apb;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_apb = ^{pwdata_i, pprot_i};

  // Ready from the first clock edge out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o = ready_q;
  assign pready_o = ready_q;

  // Decode the address
  assign counter_page = paddr_i[ApbAddrBits-1:CounterPageLsb];

  always_comb begin
    decode = '0;
    decode.misaligned = paddr_i[1:0] != 2'b00;
    decode.counter_region = (counter_page != '0) && (counter_page <= CounterPageBits'(NumThreads));
    // Page 1 holds thread 0 and page 2 thread 1
    decode.counter_thread = counter_page[0] == 1'b0;
    decode.counter_index = paddr_i[CounterIndex+:CounterIndexBits];
    decode.counter_high = paddr_i[CounterHigh];
    unique case (paddr_i)
      AddrId: decode.select = RegisterId;
      AddrCtrl: begin
        decode.select = RegisterCtrl;
        decode.writable = 1'b1;
      end
      AddrStatus: decode.select = RegisterStatus;
      AddrErrors: begin
        decode.select = RegisterErrors;
        decode.writable = 1'b1;
      end
      AddrClear: begin
        decode.select = RegisterClear;
        decode.writable = 1'b1;
      end
      default: decode.select = RegisterNone;
    endcase
  end

  // Register the decode whenever psel is high. The address holds from the setup
  // phase through the access phase, so the read data and the error of the access
  // come from these flops and not from paddr_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= '0;
    end else if (psel_i) begin
      decode_q <= decode;
    end
  end

  assign access = ready_q && psel_i && penable_i;

  // Read data and access rights
  always_comb begin
    known = decode_q.select != RegisterNone;
    read_data = '0;
    if (decode_q.counter_region) begin
      known = counter_known;
      read_data = decode_q.counter_high ? ApbDataBits'(hold_q) : counter_value[ApbDataBits-1:0];
    end else begin
      unique case (decode_q.select)
        RegisterId: read_data = IdValue;
        RegisterCtrl: begin
          read_data[CtrlEnable] = ctrl_enable_q;
          read_data[CtrlRefetchOnly] = ctrl_refetch_only_q;
        end
        RegisterStatus: begin
          read_data[StatusBarrier+:NumThreads] = barrier_valid_i;
          read_data[StatusCredit0+:CreditBits] = free_count_i[0];
          read_data[StatusCredit1+:CreditBits] = free_count_i[1];
        end
        RegisterErrors: read_data[ErrorBits-1:0] = error_q;
        default: ;
      endcase
    end
  end

  // Refuse unknown, misaligned, read-only and unprivileged accesses
  assign error = !known || decode_q.misaligned || (pwrite_i && !decode_q.writable) || !pprot_i[0];
  assign write_ok = access && pwrite_i && !error;
  assign read_ok = access && !pwrite_i && !error;

  assign prdata_o = read_ok ? read_data : '0;
  assign pslverr_o = access && error;

  // Decode the writes
  assign ctrl_write = write_ok && (decode_q.select == RegisterCtrl) && pstrb_i[0];
  assign errors_write = write_ok && (decode_q.select == RegisterErrors) && pstrb_i[0];
  assign clear = write_ok && (decode_q.select == RegisterClear) && pstrb_i[0] &&
      pwdata_i[ClearAll];

  // Control fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= CtrlEnableReset;
      ctrl_refetch_only_q <= 1'b0;
    end else if (ctrl_write) begin
      ctrl_enable_q <= pwdata_i[CtrlEnable];
      ctrl_refetch_only_q <= pwdata_i[CtrlRefetchOnly];
    end
  end

  always_comb begin
    mode_o = '0;
    mode_o.enable = ctrl_enable_q;
    mode_o.refetch_only = ctrl_refetch_only_q;
  end

  // Collect the protocol errors of this cycle
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      error_set[ErrorKinds*thread+ErrorNoCredit] = errors_i[thread].no_credit != '0;
      error_set[ErrorKinds*thread+ErrorVerdict] = errors_i[thread].verdict != '0;
      error_set[ErrorKinds*thread+ErrorOverwrite] = errors_i[thread].overwrite != '0;
      error_set[ErrorKinds*thread+ErrorIssue] = errors_i[thread].issue != '0;
    end
  end

  // Keep the error bits until written with 1. An error of the clearing cycle sets its bit again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (errors_write) begin
      error_q <= (error_q & ~pwdata_i[ErrorBits-1:0]) | error_set;
    end else begin
      error_q <= error_q | error_set;
    end
  end

  // Latch the upper counter bits on a low-half read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (read_ok && decode_q.counter_region && !decode_q.counter_high) begin
      hold_q <= counter_value[ApbDataBits+:HoldBits];
    end
  end

  hlv_replay_counters u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .events_i   (events_i),
      .errors_i   (errors_i),
      .rd_thread_i(decode_q.counter_thread),
      .rd_index_i (decode_q.counter_index),
      .rd_known_o (counter_known),
      .rd_value_o (counter_value)
  );

  // Assertions
`ifndef SYNTHESIS
  // Keep each property on readable lines, because the formatter splits every $past call
  // verilog_format: off
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Ready stays high until the next reset
  a_ready_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> ready_o);

  // APB access follows a setup cycle, or a wait state while not ready
  a_apb_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i |-> $past(psel_i) && (!$past(penable_i) || !$past(pready_o)));

  // APB access ends after the cycle with pready
  a_apb_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pready_o |=> !(psel_i && penable_i));

  // APB signals hold from setup through the access phase
  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i) && $stable(pprot_i));
  a_apb_stable_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pwrite_i |-> $stable(pwdata_i) && $stable(pstrb_i));

  // APB responses only in the access phase
  a_apb_error_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> access);

  // The decode registered before the access matches its address
  a_apb_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> decode_q == decode);

  // An error sets its bit for the next cycle, and a bit falls only by a write of 1
  a_error_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> (error_q & $past(error_set)) == $past(error_set));
  a_error_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !errors_write |=> (error_q & $past(error_q)) == $past(error_q));

  // The mode changes only by a CTRL write
  a_mode_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctrl_write |=> $stable(mode_o));

  // The barrier event is the barrier's valid bit, and the free count stays within the tokens
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    a_barrier_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        events_i[thread].barrier == barrier_valid_i[thread]);
    a_free_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_count_i[thread] <= CreditBits'(Cfg.Tokens));
  end
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
