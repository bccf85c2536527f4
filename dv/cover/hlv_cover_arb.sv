// Cover points of the read port arbiter

module hlv_cover_arb
  import hlv_pkg::*;
#(
    parameter hlv_cfg_t Cfg = HlvCfgDefault,
    localparam int unsigned NumHalfBanks = hlv_num_half_banks(Cfg),
    localparam int unsigned NumReadPorts = NumReadCopies * NumHalfBanks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumLookupPorts-1:0] lookup_valid,
    input logic [NumLookupPorts-1:0] lookup_grant,
    input logic [NumLookupPorts-1:0] leader_trial,
    input logic [NumLookupPorts-1:0] leader_grant,
    input logic [NumLookupPorts-1:0][NumReadPorts-1:0] lookup_need,
    input logic [NumLookupPorts-1:0][NumLookupPorts-1:0] overlap,
    input logic [NumReadPorts-1:0] walk_taken
);

  // Find why each candidate lost its ports
  logic [NumLookupPorts-1:0] lost_to_lookup;
  logic [NumLookupPorts-1:0] lost_to_update;
  logic [NumLookupPorts-1:0] lost_to_walk;

  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      logic lower;
      logic walk;
      lower = 1'b0;
      for (int unsigned other = 0; other < port; other++) begin
        lower |= lookup_valid[other] && overlap[other][port];
      end
      walk = |(lookup_need[port] & walk_taken);
      lost_to_walk[port] = lookup_valid[port] && !lookup_grant[port] && walk;
      lost_to_lookup[port] = lookup_valid[port] && !lookup_grant[port] && lower && !walk;
      lost_to_update[port] = leader_trial[port] && !leader_grant[port] && !lookup_grant[port];
    end
  end

  // Lookups losing a read port
  c_lookup_loses_to_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lost_to_lookup);
  c_lookup_loses_to_urgent_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lost_to_update);
  c_lookup_loses_to_urgent_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lost_to_walk);

endmodule
