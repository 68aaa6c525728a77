// ============================================================================
// aw_mask_leaf.v : 64-bit leaf word lowest-bit encoder
// ============================================================================

module aw_mask_leaf (
    leaf,
    found,
    index,
    rest
);

  localparam WORD_W = 64;
  localparam INDEX_W = 6;
  localparam GROUPS = 8;
  localparam GROUP_W = 8;
  localparam OFFSET_W = 3;

  // ---- Ports ----
  input wire [WORD_W-1:0] leaf;
  output reg found;
  output reg [INDEX_W-1:0] index;
  output wire [WORD_W-1:0] rest;

  // ---- Group flags and offsets ----
  reg [GROUPS-1:0] group_any;
  reg [OFFSET_W-1:0] group_low[0:GROUPS-1];
  integer group;
  integer bit_pos;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group] = |leaf[group*GROUP_W+:GROUP_W];
      group_low[group] = {OFFSET_W{1'b0}};
      for (bit_pos = GROUP_W - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin
        if (leaf[group*GROUP_W+bit_pos]) begin
          group_low[group] = bit_pos[OFFSET_W-1:0];
        end
      end
    end
  end

  // ---- Lowest group ----
  always @(*) begin
    found = |group_any;
    index = {INDEX_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_any[group]) begin
        index = {group[INDEX_W-OFFSET_W-1:0], group_low[group]};
      end
    end
  end

  // ---- Word without its lowest bit ----
  assign rest = leaf & (leaf - {{(WORD_W - 1) {1'b0}}, 1'b1});

endmodule
