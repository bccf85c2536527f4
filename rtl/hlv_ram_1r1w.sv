// Register-file macro wrapper

module hlv_ram_1r1w #(
    parameter int unsigned Rows = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = $clog2(Rows)
) (
    input  logic                clk_i,
    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    output logic [   Width-1:0] rd_data_o,
    input  logic                wr_en_i,
    input  logic [AddrBits-1:0] wr_addr_i,
    input  logic [   Width-1:0] wr_data_i,
    input  logic [   Width-1:0] wr_mask_i
);

  localparam int unsigned MacroWidth = 64;

  // Check the word width
  if (Width > MacroWidth) begin : g_width_error
    $error("hlv_ram_1r1w: Width %0d exceeds the macro word of %0d bits", Width, MacroWidth);
  end

`ifdef HLV_MACROS

  localparam int unsigned MacroRowsSmall = 64;
  localparam int unsigned MacroRowsLarge = 128;

  // Bits above Width are written as zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MacroWidth-1:0] macro_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MacroWidth-1:0] macro_wr_data;
  logic [MacroWidth-1:0] macro_wr_mask;

  // Zero the unused upper bits and leave them unmasked
  assign macro_wr_data = MacroWidth'(wr_data_i);
  assign macro_wr_mask = MacroWidth'(wr_mask_i);

  // Pick the macro by depth
  if (Rows == MacroRowsSmall) begin : g_macro_small
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(macro_rd_data),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (macro_wr_data),
        .wmask_in (macro_wr_mask)
    );
  end else if (Rows == MacroRowsLarge) begin : g_macro_large
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(macro_rd_data),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (macro_wr_data),
        .wmask_in (macro_wr_mask)
    );
  end else begin : g_macro_error
    $error("hlv_ram_1r1w: no register-file macro has %0d rows", Rows);
  end

  // Drop the unused upper bits
  assign rd_data_o = macro_rd_data[Width-1:0];

`else

  logic [Width-1:0] mem_q     [Rows];
  logic             collision;

  // Flag a read of the row written at the same edge
  assign collision = rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i);

  // Write under the bit mask
  // This is a plain always block, because the random start below needs a
  // second writer, which always_ff does not allow.
  always @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  // Read one cycle later and hold while idle
  // The macro leaves a read of the row being written undefined, so the model
  // returns X there to keep every reader from relying on either word.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      if (collision) begin
        rd_data_o <= 'x;
      end else begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // Start from random contents, because no array is ever reset
  initial begin
    for (int unsigned row = 0; row < Rows; row++) begin
      mem_q[row] = Width'({$urandom(), $urandom()});
    end
  end
`endif

`endif

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < Rows);
  assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < Rows);
  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i));
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_addr_i));
`endif

endmodule
