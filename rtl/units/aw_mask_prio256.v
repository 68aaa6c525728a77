// ============================================================================
// aw_mask_prio256.v : pipelined 256-bit lowest-bit priority encoder
// ============================================================================

module aw_mask_prio256 #(
    parameter TAG_W = 2
) (
    clk,
    rst_n,
    enable,
    in_valid,
    in_vector,
    in_tag,
    out_valid,
    out_found,
    out_index,
    out_tag
);

  localparam VECTOR_W = 256;
  localparam INDEX_W = 8;
  localparam GROUPS = 16;
  localparam GROUP_W = 16;
  localparam OFFSET_W = 4;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire in_valid;
  input wire [VECTOR_W-1:0] in_vector;
  input wire [TAG_W-1:0] in_tag;
  output reg out_valid;
  output reg out_found;
  output reg [INDEX_W-1:0] out_index;
  output reg [TAG_W-1:0] out_tag;

  // ---- Stage 1: group flags and offsets ----
  reg [GROUPS-1:0] group_any;
  reg [OFFSET_W-1:0] group_low[0:GROUPS-1];
  reg [GROUPS-1:0] group_any_s1;
  reg [OFFSET_W*GROUPS-1:0] group_low_s1;
  reg valid_s1;
  reg [TAG_W-1:0] tag_s1;
  integer group;
  integer bit_pos;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group] = |in_vector[group*GROUP_W+:GROUP_W];
      group_low[group] = {OFFSET_W{1'b0}};
      for (bit_pos = GROUP_W - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin
        if (in_vector[group*GROUP_W+bit_pos]) begin
          group_low[group] = bit_pos[OFFSET_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (enable) begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      group_any_s1 <= group_any;
      tag_s1       <= in_tag;
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_low_s1[group*OFFSET_W+:OFFSET_W] <= group_low[group];
      end
    end
  end

  // ---- Stage 2: lowest group ----
  reg [INDEX_W-1:0] index_s2;

  always @(*) begin
    index_s2 = {INDEX_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_any_s1[group]) begin
        index_s2 = {group[INDEX_W-OFFSET_W-1:0], group_low_s1[group*OFFSET_W+:OFFSET_W]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      out_found <= |group_any_s1;
      out_index <= index_s2;
      out_tag   <= tag_s1;
    end
  end

endmodule
