// ============================================================================
// aw_mask_leaf.v : 64-bit leaf word lowest-bit encoder
// ============================================================================

module aw_mask_leaf (
    leaf,
    found,
    index,
    rest
);

  localparam GROUPS = 8;
  localparam GROUP_W = 8;

  // ---- Ports ----
  input wire [63:0] leaf;
  output reg found;
  output reg [5:0] index;
  output wire [63:0] rest;

  // ---- Group flags and offsets ----
  reg [GROUPS-1:0] group_any;
  reg [2:0] group_low[0:GROUPS-1];
  integer group;
  integer bit_pos;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group] = |leaf[group*GROUP_W+:GROUP_W];
      group_low[group] = 3'd0;
      for (bit_pos = GROUP_W - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin
        if (leaf[group*GROUP_W+bit_pos]) begin
          group_low[group] = bit_pos[2:0];
        end
      end
    end
  end

  // ---- Lowest group ----
  always @(*) begin
    found = |group_any;
    index = 6'd0;
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_any[group]) begin
        index = {group[2:0], group_low[group]};
      end
    end
  end

  // ---- Word without its lowest bit ----
  assign rest = leaf & (leaf - 64'd1);

endmodule
