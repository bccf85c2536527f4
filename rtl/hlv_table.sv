// Storage arrays

module hlv_table
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned RowBits = hlv_row_bits(Cfg)
) (
    input logic clk_i,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0] meta_rd_en_i,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits-1:0] meta_rd_row_i,
    output hlv_meta_t [NumReadCopies-1:0][NumHalfBanks-1:0][WaysPerHalf-1:0] meta_rd_data_o,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_en_i,
    input logic [NumReadCopies-1:0][NumHalfBanks-1:0][RowBits:0] value_rd_row_i,
    output hlv_values_t [NumReadCopies-1:0][NumHalfBanks-1:0] value_rd_data_o,
    input hlv_hb_write_t [NumReadCopies-1:0][NumHalfBanks-1:0] table_write_i,
    input logic [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0] counter_rd_en_i,
    input  logic   [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0][CounterRowBits-1:0] counter_rd_row_i,
    output hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0][NumCounterCopies-1:0] counter_rd_data_o,
    input hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write_i,
    input logic init_meta_i,
    input logic init_counter_i,
    input logic [CounterRowBits-1:0] init_row_i
);

  localparam int unsigned MetaRows = 64;
  localparam int unsigned MetaBits = $bits(hlv_meta_t);
  localparam int unsigned ValueRows = 64;
  localparam int unsigned MetaAddrBits = $clog2(MetaRows);
  localparam int unsigned ValueAddrBits = $clog2(ValueRows);
  localparam int unsigned NumHalves = NumWays / WaysPerHalf;

  // Check that a value row {set in bank, way in half} fits the macro
  if (RowBits + 1 > ValueAddrBits) begin : g_depth_error
    $error("hlv_table: %0d row bits do not fit the %0d-row macros", RowBits, ValueRows);
  end

  logic                                                                       meta_init_write;
  logic             [NumReadCopies-1:0][NumHalfBanks-1:0][   WaysPerHalf-1:0] meta_wr_en;
  logic             [NumReadCopies-1:0][NumHalfBanks-1:0][  MetaAddrBits-1:0] meta_wr_addr;
  hlv_meta_t        [NumReadCopies-1:0][   NumHalves-1:0][   WaysPerHalf-1:0] meta_wr_data;
  logic             [NumReadCopies-1:0][NumHalfBanks-1:0][ ValueAddrBits-1:0] value_wr_addr;
  logic             [   NumThreads-1:0][    NumSlots-1:0]                     counter_wr_en;
  logic             [   NumThreads-1:0][    NumSlots-1:0][CounterRowBits-1:0] counter_wr_addr;
  hlv_counter_row_t [   NumThreads-1:0][    NumSlots-1:0]                     counter_wr_data;

  // Skip sweep rows beyond the meta depth
  assign meta_init_write = init_meta_i && ((init_row_i >> RowBits) == '0);

  // Select meta writes of each copy, the sweep clearing both copies first.
  // The values and each half's meta words of a copy's write are the same on
  // every half-bank, so they are taken once. The row is taken per half-bank,
  // so that each address net reaches the macros of one half-bank only.
  always_comb begin
    for (int unsigned copy = 0; copy < NumReadCopies; copy++) begin
      if (init_meta_i) begin
        meta_wr_data[copy] = '0;
      end else begin
        for (int unsigned half = 0; half < NumHalves; half++) begin
          meta_wr_data[copy][half] = table_write_i[copy][half].meta;
        end
      end
      for (int unsigned hb = 0; hb < NumHalfBanks; hb++) begin
        meta_wr_addr[copy][hb] = init_meta_i ? MetaAddrBits'(init_row_i) :
            MetaAddrBits'(table_write_i[copy][hb].row[RowBits-1:0]);
        meta_wr_en[copy][hb] = init_meta_i ? {WaysPerHalf{meta_init_write}} :
            table_write_i[copy][hb].meta_en;
      end
    end
  end

  // Address the value row by set and way in half
  always_comb begin
    for (int unsigned copy = 0; copy < NumReadCopies; copy++) begin
      for (int unsigned hb = 0; hb < NumHalfBanks; hb++) begin
        value_wr_addr[copy][hb] = ValueAddrBits'({
          table_write_i[copy][hb].row[RowBits-1:0], table_write_i[copy][hb].value_way
        });
      end
    end
  end

  // Select counter writes, the sweep taking precedence
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (init_counter_i) begin
          counter_wr_en[thread][slot]   = 1'b1;
          counter_wr_addr[thread][slot] = init_row_i;
          counter_wr_data[thread][slot] = '0;
        end else begin
          counter_wr_en[thread][slot]   = counter_write_i[thread][slot].en;
          counter_wr_addr[thread][slot] = counter_write_i[thread][slot].row;
          counter_wr_data[thread][slot] = counter_write_i[thread][slot].data;
        end
      end
    end
  end

  // Meta arrays
  for (genvar copy = 0; copy < NumReadCopies; copy++) begin : g_meta_copy
    for (genvar hb = 0; hb < NumHalfBanks; hb++) begin : g_half_bank
      for (genvar way = 0; way < WaysPerHalf; way++) begin : g_way
        hlv_ram_1r1w #(
            .Rows (MetaRows),
            .Width(MetaBits)
        ) u_ram (
            .clk_i    (clk_i),
            .rd_en_i  (meta_rd_en_i[copy][hb]),
            .rd_addr_i(MetaAddrBits'(meta_rd_row_i[copy][hb])),
            .rd_data_o(meta_rd_data_o[copy][hb][way]),
            .wr_en_i  (meta_wr_en[copy][hb][way]),
            .wr_addr_i(meta_wr_addr[copy][hb]),
            .wr_data_i(meta_wr_data[copy][hb%NumHalves][way]),
            .wr_mask_i({MetaBits{1'b1}})
        );
      end
    end
  end

  // Value arrays
  for (genvar copy = 0; copy < NumReadCopies; copy++) begin : g_value_copy
    for (genvar hb = 0; hb < NumHalfBanks; hb++) begin : g_half_bank
      for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
        hlv_ram_1r1w #(
            .Rows (ValueRows),
            .Width(ValueBits)
        ) u_ram (
            .clk_i    (clk_i),
            .rd_en_i  (value_rd_en_i[copy][hb]),
            .rd_addr_i(ValueAddrBits'(value_rd_row_i[copy][hb])),
            .rd_data_o(value_rd_data_o[copy][hb][slot]),
            .wr_en_i  (table_write_i[copy][hb].value_en),
            .wr_addr_i(value_wr_addr[copy][hb]),
            .wr_data_i(table_write_i[copy][0].values[slot]),
            .wr_mask_i({ValueBits{1'b1}})
        );
      end
    end
  end

  // Counter arrays
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_counter_thread
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      for (genvar copy = 0; copy < NumCounterCopies; copy++) begin : g_copy
        hlv_ram_1r1w #(
            .Rows (CounterRows),
            .Width(CounterRowWidth)
        ) u_ram (
            .clk_i    (clk_i),
            .rd_en_i  (counter_rd_en_i[thread][slot][copy]),
            .rd_addr_i(counter_rd_row_i[thread][slot][copy]),
            .rd_data_o(counter_rd_data_o[thread][slot][copy]),
            .wr_en_i  (counter_wr_en[thread][slot]),
            .wr_addr_i(counter_wr_addr[thread][slot]),
            .wr_data_i(counter_wr_data[thread][slot]),
            .wr_mask_i({CounterRowWidth{1'b1}})
        );
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar copy = 0; copy < NumReadCopies; copy++) begin : g_assert_copy
    for (genvar hb = 0; hb < NumHalfBanks; hb++) begin : g_assert_half_bank
      // Rows of a smaller configuration leave the upper row bits zero
      assert property (@(posedge clk_i)
          (|table_write_i[copy][hb].meta_en || table_write_i[copy][hb].value_en) |->
          32'(table_write_i[copy][hb].row) < 2 ** RowBits);
    end
  end
`endif

endmodule
