// ============================================================================
// aw_mask_bits.v : one context's bitmap summary, leaf flags and ranks
// ============================================================================

module aw_mask_bits (
    clk,
    rst_n,
    start_valid,
    load_valid,
    load_summary,
    flag_valid,
    flag_line,
    flag_any,
    flag_masked,
    scan_valid,
    scan_leaves,
    scan_qbit,
    clear_valid,
    clear_index,
    query_group,
    query_base,
    query_bits,
    pending,
    scan_done
);

  localparam GROUPS = 32;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire load_valid;
  input wire [255:0] load_summary;
  input wire flag_valid;
  input wire [4:0] flag_line;
  input wire [7:0] flag_any;
  input wire [7:0] flag_masked;
  input wire scan_valid;
  input wire [8:0] scan_leaves;
  input wire scan_qbit;
  input wire clear_valid;
  input wire [7:0] clear_index;
  input wire [4:0] query_group;
  output wire [7:0] query_base;
  output wire [7:0] query_bits;
  output wire [255:0] pending;
  output reg scan_done;

  // ---- Storage ----
  // Leaves are stored by rank (their order among the set summary bits), so
  // the scan below records the rank of each summary group's first leaf.
  reg [255:0] summary;
  reg [255:0] leaf_nonzero;
  reg [255:0] leaf_masked;
  reg [255:0] effective;
  reg [7:0] rank_base[0:GROUPS-1];
  reg [GROUPS-1:0] line_in;

  // ---- Scan state ----
  reg scan_on;
  reg [5:0] scan_group;
  reg [8:0] scan_rank;
  reg [4:0] scan_last_line;

  // ---- Next summary group with a set bit ----
  reg [GROUPS-1:0] group_any;
  reg [GROUPS-1:0] group_open;
  reg group_found;
  reg [4:0] group_next;
  integer group;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group]  = |summary[group*8+:8];
      group_open[group] = group_any[group] && ({1'b0, group[4:0]} >= scan_group);
    end
    group_found = |group_open;
    group_next  = 5'd0;
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_open[group]) begin
        group_next = group[4:0];
      end
    end
  end

  // ---- Deposit of leaf flags onto the group's summary bits ----
  wire [7:0] group_bits = summary[group_next*8+:8];
  wire [263:0] flags_padded = {8'd0, leaf_nonzero};
  wire [7:0] flags_window = scan_rank[8] ? 8'd0 : flags_padded[{1'b0, scan_rank[7:0]}+:8];
  reg [7:0] group_effective;
  reg [3:0] group_count;
  integer bit_pos;

  always @(*) begin
    group_count = 4'd0;
    group_effective = 8'd0;
    for (bit_pos = 0; bit_pos < 8; bit_pos = bit_pos + 1) begin
      if (group_bits[bit_pos]) begin
        group_effective[bit_pos] = flags_window[group_count[2:0]];
        group_count = group_count + 4'd1;
      end
    end
  end

  // ---- Leaf lines of the group in ----
  // A group's leaves span the line of its first rank and at most the next
  // one. The next line is checked whatever the group's size, unless the
  // first rank starts a line, because this keeps the check off the path
  // through the group search.
  wire [4:0] rank_line = scan_rank[7:3];
  wire [4:0] rank_line_next = rank_line + 5'd1;
  wire lines_ready = line_in[rank_line] && ((rank_line == scan_last_line) ||
      (scan_rank[2:0] == 3'd0) || line_in[rank_line_next]);
  wire scan_step = scan_on && group_found && lines_ready;

  // ---- Control ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_in <= {GROUPS{1'b0}};
    end else if (start_valid) begin
      line_in <= {GROUPS{1'b0}};
    end else if (flag_valid) begin
      line_in[flag_line] <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_on   <= 1'b0;
      scan_done <= 1'b0;
    end else if (start_valid) begin
      scan_on   <= 1'b0;
      scan_done <= 1'b0;
    end else if (scan_valid) begin
      scan_on <= 1'b1;
    end else if (scan_on && !group_found) begin
      scan_on   <= 1'b0;
      scan_done <= 1'b1;
    end
  end

  // ---- Storage updates ----
  wire [7:0] last_rank = scan_leaves[7:0] - 8'd1;

  always @(posedge clk) begin
    if (start_valid) begin
      effective <= 256'd0;
    end else if (scan_step) begin
      effective[group_next*8+:8] <= group_effective;
    end else if (clear_valid) begin
      effective[clear_index] <= 1'b0;
    end

    if (load_valid) begin
      summary <= load_summary;
    end

    if (flag_valid) begin
      leaf_nonzero[flag_line*8+:8] <= flag_any;
      leaf_masked[flag_line*8+:8]  <= flag_masked;
    end

    // The query page's leaf is the last one. A line that arrived before the
    // leaf count was known carries its unlimited flag, so it is replaced
    // here. A line still to come is flagged on arrival.
    if (scan_valid) begin
      scan_group     <= 6'd0;
      scan_rank      <= 9'd0;
      scan_last_line <= last_rank[7:3];
      if (scan_qbit && (scan_leaves != 9'd0) && line_in[last_rank[7:3]]) begin
        leaf_nonzero[last_rank] <= leaf_masked[last_rank];
      end
    end else if (scan_step) begin
      rank_base[group_next] <= scan_rank[7:0];
      scan_rank             <= scan_rank + {5'd0, group_count};
      scan_group            <= {1'b0, group_next} + 6'd1;
    end
  end

  assign pending    = effective;
  assign query_base = rank_base[query_group];
  assign query_bits = summary[query_group*8+:8];

endmodule
