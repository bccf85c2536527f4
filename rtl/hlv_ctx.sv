// Registers, modes, event counters, initialization and walk

module hlv_ctx
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned OccupancyBits = $clog2(NumWays * (1 << Cfg.SetBits) + 1)
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        psel_i,
    input  logic                                                        penable_i,
    input  logic                                                        pwrite_i,
    input  logic                [   ApbAddrBits-1:0]                    paddr_i,
    input  logic                [   ApbDataBits-1:0]                    pwdata_i,
    input  logic                [ ApbDataBits/8-1:0]                    pstrb_i,
    input  logic                [               2:0]                    pprot_i,
    output logic                                                        pready_o,
    output logic                [   ApbDataBits-1:0]                    prdata_o,
    output logic                                                        pslverr_o,
    output logic                                                        ready_o,
    output hlv_mode_t                                                   mode_o,
    output logic                                                        init_busy_o,
    output logic                [    NumDomains-1:0]                    suppress_o,
    output logic                                                        partition_clear_o,
    output logic                                                        init_meta_o,
    output logic                                                        init_counter_o,
    output logic                [CounterRowBits-1:0]                    init_row_o,
    output hlv_walk_req_t                                               walk_req_o,
    input  logic                                                        walk_issue_i,
    input  logic                                                        walk_busy_i,
    input  hlv_lookup_event_t   [NumLookupPorts-1:0]                    lookup_event_i,
    input  hlv_commit_event_t   [NumCommitPorts-1:0]                    commit_event_i,
    input  hlv_wb_error_event_t [    NumWbPorts-1:0]                    wb_error_event_i,
    input  hlv_train_event_t    [    NumThreads-1:0]                    train_event_i,
    input  logic                [    NumThreads-1:0][OccupancyBits-1:0] occupancy_i
);

  localparam int unsigned RowBits = hlv_row_bits(Cfg);
  localparam int unsigned CapBits = 3;
  localparam logic [CapBits-1:0] CapMax = CapBits'(NumWays);
  localparam int unsigned HoldBits = EventCounterBits - ApbDataBits;
  localparam int unsigned CounterIndexBits = 5;
  localparam int unsigned CounterPageLsb = 8;
  localparam int unsigned CounterPageBits = ApbAddrBits - CounterPageLsb;
  localparam logic [CounterRowBits-1:0] LastInitRow = {CounterRowBits{1'b1}};
  // Cycles from a change to partitioned mode to the clear of the lines outside their half
  localparam int unsigned ClearDelay = 3;

  // Register offsets
  localparam logic [ApbAddrBits-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrBits-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrBits-1:0] AddrCaps = 12'h008;
  localparam logic [ApbAddrBits-1:0] AddrInval = 12'h00C;
  localparam logic [ApbAddrBits-1:0] AddrStatus = 12'h010;
  localparam logic [ApbAddrBits-1:0] AddrClear = 12'h014;
  localparam logic [ApbAddrBits-1:0] AddrWalkMaskLo = 12'h020;
  localparam logic [ApbAddrBits-1:0] AddrWalkMaskHi = 12'h024;
  localparam logic [ApbAddrBits-1:0] AddrPendMaskLo = 12'h028;
  localparam logic [ApbAddrBits-1:0] AddrPendMaskHi = 12'h02C;
  localparam logic [ApbAddrBits-1:0] AddrOcc0 = 12'h030;
  localparam logic [ApbAddrBits-1:0] AddrOcc1 = 12'h034;

  localparam logic [ApbDataBits-1:0] IdValue = 32'h484C_5650;

  // Field positions
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlLastValue = 1;
  localparam int unsigned CtrlProfile = 2;
  localparam int unsigned CtrlSharing = 3;
  localparam int unsigned CapsCap0 = 0;
  localparam int unsigned CapsCap1 = 8;
  localparam int unsigned StatusInitBusy = 0;
  localparam int unsigned StatusWalkBusy = 1;
  localparam int unsigned StatusWalkPending = 2;
  localparam int unsigned StatusSharingEffective = 3;
  localparam int unsigned StatusSharingPending = 4;
  localparam int unsigned InvalDomain = 0;
  localparam int unsigned ClearAll = 0;
  localparam int unsigned CounterHigh = 2;
  localparam int unsigned CounterIndex = 3;

  // Reset values
  localparam logic CtrlProfileReset = 1'b1;

  // Registers outside the counter pages
  typedef enum logic [3:0] {
    RegisterNone,
    RegisterId,
    RegisterCtrl,
    RegisterCaps,
    RegisterInval,
    RegisterStatus,
    RegisterClear,
    RegisterWalkMaskLo,
    RegisterWalkMaskHi,
    RegisterPendMaskLo,
    RegisterPendMaskHi,
    RegisterOcc0,
    RegisterOcc1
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

  logic                                     ready_q;
  logic                                     init_busy_q;
  logic [  CounterRowBits-1:0]              init_row_q;

  logic                                     ctrl_enable_q;
  logic                                     ctrl_last_value_q;
  logic                                     ctrl_profile_q;
  logic                                     ctrl_sharing_q;
  logic                                     sharing_effective_q;
  logic [      NumThreads-1:0][CapBits-1:0] cap_q;
  logic [        HoldBits-1:0]              hold_q;

  logic [ CounterPageBits-1:0]              counter_page;
  apb_decode_t                              decode;
  apb_decode_t                              decode_q;

  logic                                     access;
  logic                                     known;
  logic                                     error;
  logic                                     write_ok;
  logic                                     read_ok;
  logic [     ApbDataBits-1:0]              read_data;

  logic                                     counter_known;
  logic [EventCounterBits-1:0]              counter_value;

  logic                                     ctrl_write;
  logic                                     caps_write;
  logic                                     inval;
  logic                                     clear;
  logic                                     sharing_request;
  logic                                     partition_request;
  logic                                     sharing_pending;
  logic [      ClearDelay-1:0]              clear_delay_q;

  logic [      NumDomains-1:0]              walk_active_mask;
  logic [      NumDomains-1:0]              walk_pending_mask;
  logic                                     walk_active;
  logic                                     walk_pending;

  // Upper write data and PPROT[2:1] have no field
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     unused_apb;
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

  assign ready_o  = ready_q;
  assign pready_o = ready_q;

  // Sweep every counter row once, starting with ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!ready_q) begin
      init_busy_q <= 1'b1;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + CounterRowBits'(1);
      if (init_row_q == LastInitRow) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = init_busy_q;
  assign init_counter_o = init_busy_q;
  assign init_meta_o = init_busy_q && ((init_row_q >> RowBits) == '0);
  assign init_row_o = init_row_q;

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
      AddrCaps: begin
        decode.select = RegisterCaps;
        decode.writable = 1'b1;
      end
      AddrInval: begin
        decode.select = RegisterInval;
        decode.writable = 1'b1;
      end
      AddrStatus: decode.select = RegisterStatus;
      AddrClear: begin
        decode.select = RegisterClear;
        decode.writable = 1'b1;
      end
      AddrWalkMaskLo: decode.select = RegisterWalkMaskLo;
      AddrWalkMaskHi: decode.select = RegisterWalkMaskHi;
      AddrPendMaskLo: decode.select = RegisterPendMaskLo;
      AddrPendMaskHi: decode.select = RegisterPendMaskHi;
      AddrOcc0: decode.select = RegisterOcc0;
      AddrOcc1: decode.select = RegisterOcc1;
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
          read_data[CtrlLastValue] = ctrl_last_value_q;
          read_data[CtrlProfile] = ctrl_profile_q;
          read_data[CtrlSharing] = ctrl_sharing_q;
        end
        RegisterCaps: begin
          read_data[CapsCap0+:CapBits] = cap_q[0];
          read_data[CapsCap1+:CapBits] = cap_q[1];
        end
        RegisterStatus: begin
          read_data[StatusInitBusy] = init_busy_q;
          read_data[StatusWalkBusy] = walk_active || walk_pending;
          read_data[StatusWalkPending] = walk_pending;
          read_data[StatusSharingEffective] = sharing_effective_q;
          read_data[StatusSharingPending] = sharing_pending;
        end
        RegisterWalkMaskLo: read_data = walk_active_mask[0+:ApbDataBits];
        RegisterWalkMaskHi: read_data = walk_active_mask[ApbDataBits+:ApbDataBits];
        RegisterPendMaskLo: read_data = walk_pending_mask[0+:ApbDataBits];
        RegisterPendMaskHi: read_data = walk_pending_mask[ApbDataBits+:ApbDataBits];
        RegisterOcc0: read_data = ApbDataBits'(occupancy_i[0]);
        RegisterOcc1: read_data = ApbDataBits'(occupancy_i[1]);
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
  assign caps_write = write_ok && (decode_q.select == RegisterCaps);
  assign inval = write_ok && (decode_q.select == RegisterInval) && pstrb_i[0];
  assign clear = write_ok && (decode_q.select == RegisterClear) && pstrb_i[0] &&
      pwdata_i[ClearAll];

  // Control fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      ctrl_last_value_q <= 1'b0;
      ctrl_profile_q <= CtrlProfileReset;
      ctrl_sharing_q <= 1'b0;
    end else if (ctrl_write) begin
      ctrl_enable_q <= pwdata_i[CtrlEnable];
      ctrl_last_value_q <= pwdata_i[CtrlLastValue];
      ctrl_profile_q <= pwdata_i[CtrlProfile];
      ctrl_sharing_q <= pwdata_i[CtrlSharing];
    end
  end

  // Caps, each byte on its own strobe, saturated at the way count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= {NumThreads{CapBits'(Cfg.CapReset)}};
    end else if (caps_write) begin
      if (pstrb_i[CapsCap0/8]) begin
        cap_q[0] <= (pwdata_i[CapsCap0+:CapBits] > CapMax) ? CapMax : pwdata_i[CapsCap0+:CapBits];
      end
      if (pstrb_i[CapsCap1/8]) begin
        cap_q[1] <= (pwdata_i[CapsCap1+:CapBits] > CapMax) ? CapMax : pwdata_i[CapsCap1+:CapBits];
      end
    end
  end

  // Leaving shared mode takes effect at once and clears the lines outside their
  // owner's half three cycles later, once the updates issued under shared mode have
  // written their lines
  assign sharing_request   = ctrl_write ? pwdata_i[CtrlSharing] : ctrl_sharing_q;
  assign partition_request = ctrl_write && !pwdata_i[CtrlSharing] && sharing_effective_q;
  assign sharing_pending   = ctrl_sharing_q && !sharing_effective_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_delay_q <= '0;
    end else begin
      clear_delay_q <= {clear_delay_q[ClearDelay-2:0], partition_request};
    end
  end

  assign partition_clear_o = clear_delay_q[ClearDelay-1];

  // Hold a return to shared mode until the clear, so that it applies after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sharing_effective_q <= 1'b0;
    end else begin
      sharing_effective_q <= sharing_request && (clear_delay_q[ClearDelay-2:0] == '0);
    end
  end

  // Mode fields
  always_comb begin
    mode_o = '0;
    mode_o.enable = ctrl_enable_q;
    mode_o.last_value = ctrl_last_value_q;
    mode_o.profile = ctrl_profile_q ? ProfileFiveBit : ProfileFourBit;
    mode_o.sharing = sharing_effective_q ? SharingShared : SharingPartitioned;
    mode_o.cap = cap_q;
  end

  // Latch the upper counter bits on a low-half read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (read_ok && decode_q.counter_region && !decode_q.counter_high) begin
      hold_q <= counter_value[ApbDataBits+:HoldBits];
    end
  end

  hlv_ctx_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_i   (init_busy_q),
      .inval_i       (inval),
      .inval_domain_i(pwdata_i[InvalDomain+:DomainBits]),
      .walk_req_o    (walk_req_o),
      .walk_issue_i  (walk_issue_i),
      .walk_busy_i   (walk_busy_i),
      .suppress_o    (suppress_o),
      .active_mask_o (walk_active_mask),
      .pending_mask_o(walk_pending_mask),
      .active_o      (walk_active),
      .pending_o     (walk_pending)
  );

  hlv_ctx_counters u_counters (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .lookup_event_i  (lookup_event_i),
      .commit_event_i  (commit_event_i),
      .wb_error_event_i(wb_error_event_i),
      .train_event_i   (train_event_i),
      .rd_thread_i     (decode_q.counter_thread),
      .rd_index_i      (decode_q.counter_index),
      .rd_known_o      (counter_known),
      .rd_value_o      (counter_value)
  );

  // Assertions
`ifndef SYNTHESIS
  // Keep each property on readable lines, because the formatter splits every $past call
  // verilog_format: off
  // Disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [MaxSetBits-1:0] LastWalkSet = MaxSetBits'((1 << Cfg.SetBits) - 1);

  // Ready stays high until the next reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> ready_o);

  // APB access follows a setup cycle, or a wait state while not ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i |-> $past(psel_i) && (!$past(penable_i) || !$past(pready_o)));

  // APB access ends after the cycle with pready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pready_o |=> !(psel_i && penable_i));

  // APB signals hold from setup through the access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i) && $stable(pprot_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pwrite_i |-> $stable(pwdata_i) && $stable(pstrb_i));

  // APB responses only in the access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> access);

  // The decode registered before the access matches its address
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> decode_q == decode);

  // A walk request holds until issued
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_o.valid && !walk_issue_i |=> walk_req_o.valid && $stable(walk_req_o));

  // The walk set starts at zero, steps by one on each issue and only increases
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(walk_req_o.valid) |-> walk_req_o.set == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_o.valid && walk_issue_i && (walk_req_o.set != LastWalkSet) |=>
      walk_req_o.valid && (walk_req_o.set == $past(walk_req_o.set) + MaxSetBits'(1)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_o.valid && $past(walk_req_o.valid) |-> walk_req_o.set >= $past(walk_req_o.set));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_o.valid && walk_issue_i && (walk_req_o.set == LastWalkSet) |=> !walk_req_o.valid);

  // The sweep starts with ready at row zero and lasts one cycle per counter row
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(init_busy_o) |-> (init_row_o == '0) && !$past(ready_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_busy_o && (init_row_o != LastInitRow) |=>
      init_busy_o && (init_row_o == $past(init_row_o) + CounterRowBits'(1)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_busy_o && (init_row_o == LastInitRow) |=> !init_busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o && !init_busy_o |=> !init_busy_o);

  // Suppression covers the walk's domains while it runs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_active |-> (walk_active_mask & ~suppress_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_o.valid |-> walk_req_o.domains == walk_active_mask);

  // Shared mode never overlaps a pending partition clear
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_o.sharing == SharingShared |-> clear_delay_q == '0);

  // The clear follows a change from shared to partitioned mode by three cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      partition_clear_o |-> $past(partition_request, ClearDelay));
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
