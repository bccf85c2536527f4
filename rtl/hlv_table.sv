// Storage arrays

module hlv_table
  import hlv_pkg::*;
#(
  parameter hlv_cfg_t Cfg = HlvCfgDefault,
  localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
  localparam int unsigned RowBits = hlv_row_bits(Cfg)
) (
  input  logic                                                              clk_i,
  input  logic               [NumReadCopies-1:0][NumHalfBanks-1:0]          meta_rd_en_i,
  input  logic               [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row_i,
  output hlv_meta_t          [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_o,
  input  logic               [NumReadCopies-1:0][NumHalfBanks-1:0]          value_rd_en_i,
  input  logic               [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits:0] value_rd_row_i,
  output hlv_values_t        [NumReadCopies-1:0][NumHalfBanks-1:0]          value_rd_data_o,
  input  hlv_hb_write_t      [ NumHalfBanks-1:0]                            table_write_i,
  input  logic   [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0]       counter_rd_en_i,
  input  logic   [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0][CounterRowBits-1:0] counter_rd_row_i,
  output hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0] counter_rd_data_o,
  input  hlv_counter_write_t [   NumThreads-1:0][    NumSlots-1:0]          counter_write_i,
  input  logic                                                              init_meta_i,
  input  logic                                                              init_counter_i,
  input  logic               [CounterRowBits-1:0]                           init_row_i
);

endmodule
