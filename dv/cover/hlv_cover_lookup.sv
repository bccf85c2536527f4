// Cover points of the lookup arbiter and snapshot

module hlv_cover_lookup
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned NumReadPorts = NumReadCopies * NumHalfBanks,
    localparam int unsigned RowBits = hlv_row_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumLookupPorts-1:0] candidate,
    input logic [NumLookupPorts-1:0] leader_alone,
    input logic [NumLookupPorts-1:0] leader_grant,
    input logic [NumLookupPorts-1:0] group_grant,
    input logic [NumLookupPorts-1:0][NumReadPorts-1:0] need,
    input logic [NumLookupPorts-1:0][NumLookupPorts-1:0] overlap,
    input logic [NumReadPorts-1:0] walk_read_taken,
    input logic [NumLookupPorts-1:0] granted_c1,
    input logic [NumLookupPorts-1:0][RowBits-1:0] row_c1,
    input logic [NumLookupPorts-1:0][NumWays-1:0] match_c1,
    input logic [NumLookupPorts-1:0][NumWays-1:0] write_c0_c1,
    input hlv_hb_write_t [NumLookupPorts-1:0][1:0] half_write_c1
);

  // Find why each candidate lost its ports
  logic [NumLookupPorts-1:0] lost_to_lookup;
  logic [NumLookupPorts-1:0] lost_to_update;
  logic [NumLookupPorts-1:0] lost_to_walk;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      logic lower;
      lower = 1'b0;
      for (int unsigned other = 0; other < port; other++) begin
        lower |= candidate[other] && overlap[other][port];
      end
      lost_to_walk[port] = candidate[port] && !group_grant[port] &&
          (|(need[port] & walk_read_taken));
      lost_to_lookup[port] = candidate[port] && !group_grant[port] && lower &&
          !(|(need[port] & walk_read_taken));
      lost_to_update[port] = candidate[port] && leader_alone[port] && !leader_grant[port] &&
          !group_grant[port];
    end
  end

  // Find snapshots that a write of C0 or C1 replaced on the matching way
  logic [NumLookupPorts-1:0] snapshot_written_c0;
  logic [NumLookupPorts-1:0] snapshot_written_c1;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      logic [NumWays-1:0] written_c1;
      for (int unsigned way = 0; way < NumWays; way++) begin
        written_c1[way] = half_write_c1[port][way>>1].meta_en[way&1] &&
            half_write_c1[port][way>>1].row == MaxRowBits'(row_c1[port]);
      end
      snapshot_written_c1[port] = granted_c1[port] && (|(match_c1[port] & written_c1));
      snapshot_written_c0[port] = granted_c1[port] &&
          (|(match_c1[port] & write_c0_c1[port] & ~written_c1));
    end
  end

  // Lookups losing a read port
  c_lookup_loses_to_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lost_to_lookup);
  c_lookup_loses_to_urgent_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lost_to_update);
  c_lookup_loses_to_urgent_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lost_to_walk);

  // Snapshot replaced by a write landing in C0 or C1
  c_snapshot_written_c0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |snapshot_written_c0);
  c_snapshot_written_c1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |snapshot_written_c1);

endmodule
