// ============================================================================
// aw_mask_prio256.v : pipelined 256-bit lowest-bit priority encoder
// ============================================================================

module aw_mask_prio256 (
    clk,
    rst_n,
    in_valid,
    in_vector,
    find_valid,
    find_found,
    find_index,
    out_valid,
    out_found,
    out_index
);

  localparam VECTOR_W = 256;
  localparam INDEX_W = 8;
  localparam GROUPS = 16;
  localparam GROUP_W = 16;
  localparam OFFSET_W = 4;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [VECTOR_W-1:0] in_vector;
  output wire find_valid;
  output wire find_found;
  output reg [INDEX_W-1:0] find_index;
  output reg out_valid;
  output reg out_found;
  output reg [INDEX_W-1:0] out_index;

  // ---- Stage 1: group flags and offsets ----
  reg [GROUPS-1:0] group_any;
  reg [OFFSET_W-1:0] group_low[0:GROUPS-1];
  reg [GROUPS-1:0] group_any_s1;
  reg [OFFSET_W*GROUPS-1:0] group_low_s1;
  reg valid_s1;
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
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    group_any_s1 <= group_any;
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_low_s1[group*OFFSET_W+:OFFSET_W] <= group_low[group];
    end
  end

  // ---- Stage 2: lowest group ----
  // The result is also given before its register, so that the caller can
  // clear the found bit in time for a search in the next cycle.
  always @(*) begin
    find_index = {INDEX_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_any_s1[group]) begin
        find_index = {group[INDEX_W-OFFSET_W-1:0], group_low_s1[group*OFFSET_W+:OFFSET_W]};
      end
    end
  end

  assign find_valid = valid_s1;
  assign find_found = |group_any_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always @(posedge clk) begin
    out_found <= find_found;
    out_index <= find_index;
  end

endmodule
