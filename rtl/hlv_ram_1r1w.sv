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

endmodule
