// Register-file macro models for gate-level simulation

// Rows start unknown, since the macros have no reset. A read of the row
// written at the same edge returns X, because the macro leaves it undefined.
// An unknown enable or address spoils every row or word that it could touch.
module hlv_gls_regfile #(
    parameter ROWS = 64,
    parameter ADDR_BITS = 6
) (
    input                  rclk,
    input                  wclk,
    input                  ren_in,
    input  [ADDR_BITS-1:0] raddr_in,
    output [         63:0] rdata_out,
    input                  wen_in,
    input  [ADDR_BITS-1:0] waddr_in,
    input  [         63:0] wdata_in,
    input  [         63:0] wmask_in
);

  reg [63:0] rows[0:ROWS-1];
  reg [63:0] rdata_q;
  integer row;

  assign rdata_out = rdata_q;

  // Write under the bit mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      rows[waddr_in] <= (rows[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) begin
      rows[waddr_in] <= 64'bx;
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        rows[row] <= 64'bx;
      end
    end
  end

  // Read one edge later and hold while idle
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      if (wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in == raddr_in)) begin
        rdata_q <= 64'bx;
      end else begin
        rdata_q <= rows[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_q <= 64'bx;
    end
  end

endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  hlv_gls_regfile #(
      .ROWS(64),
      .ADDR_BITS(6)
  ) u_rows (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  hlv_gls_regfile #(
      .ROWS(128),
      .ADDR_BITS(7)
  ) u_rows (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
