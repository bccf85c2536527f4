// Cover points of the lookup snapshot

module hlv_cover_lookup
  import hlv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumLookupPorts-1:0] granted_c1,
    input logic [NumLookupPorts-1:0][NumWays-1:0] match_c1,
    input logic [NumLookupPorts-1:0][NumWays-1:0] fwd_c0_c1,
    input logic [NumLookupPorts-1:0][NumWays-1:0] fwd_c1
);

  // Find snapshots that an own-lane write of C0 or C1 replaced on the matching way
  logic [NumLookupPorts-1:0] snapshot_written_c0;
  logic [NumLookupPorts-1:0] snapshot_written_c1;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      snapshot_written_c1[port] = granted_c1[port] && (|(match_c1[port] & fwd_c1[port]));
      snapshot_written_c0[port] = granted_c1[port] &&
          (|(match_c1[port] & fwd_c0_c1[port] & ~fwd_c1[port]));
    end
  end

  // Snapshot replaced by a write landing in C0 or C1
  c_snapshot_written_c0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |snapshot_written_c0);
  c_snapshot_written_c1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |snapshot_written_c1);

endmodule
