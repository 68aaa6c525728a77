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

  `include "aw_params.vh"

  localparam GROUPS = AW_MASK_BYTES;
  localparam BYTE_W = AW_MASK_BYTE_W;
  localparam BYTE_BITS = AW_MASK_BYTE_BITS;
  localparam SUMMARY_W = AW_MASK_GROUPS;
  localparam RANK_W = AW_MASK_RANK_W;
  localparam LEAVES_W = AW_MASK_LEAVES_W;
  localparam SLOT_W = AW_MASK_SLOT_W;
  localparam LINE_LEAVES = AW_MASK_LINE_LEAVES;
  localparam COUNT_W = AW_MASK_BYTE_COUNT_W;
  localparam SEL_W = AW_MASK_BIT_SEL_W;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire load_valid;
  input wire [SUMMARY_W-1:0] load_summary;
  input wire flag_valid;
  input wire [SLOT_W-1:0] flag_line;
  input wire [LINE_LEAVES-1:0] flag_any;
  input wire [LINE_LEAVES-1:0] flag_masked;
  input wire scan_valid;
  input wire [LEAVES_W-1:0] scan_leaves;
  input wire scan_qbit;
  input wire clear_valid;
  input wire [AW_MASK_GROUP_W-1:0] clear_index;
  input wire [BYTE_W-1:0] query_group;
  output wire [RANK_W-1:0] query_base;
  output wire [BYTE_BITS-1:0] query_bits;
  output wire [SUMMARY_W-1:0] pending;
  output reg scan_done;

  // ---- Storage ----
  // Leaves are stored by rank (their order among the set summary bits), so
  // the scan below records the rank of each summary group's first leaf.
  reg [SUMMARY_W-1:0] summary;
  reg [SUMMARY_W-1:0] leaf_nonzero;
  reg [SUMMARY_W-1:0] leaf_masked;
  reg [SUMMARY_W-1:0] effective;
  reg [RANK_W-1:0] rank_base[0:GROUPS-1];
  reg [GROUPS-1:0] line_in;

  // ---- Scan state ----
  // scan_left marks the summary groups above the last one scanned. The scan
  // picks the lowest open group one-hot and takes its bit count from a table
  // of the static summary, so no group number is encoded or decoded on the
  // way from the scan state to the rank.
  reg scan_on;
  reg [GROUPS-1:0] scan_left;
  reg [LEAVES_W-1:0] scan_rank;
  reg [SLOT_W-1:0] scan_last_line;

  // ---- Bit count of each summary group and rank of each bit in it ----
  // Each bit's rank among the set bits below it in its group is taken from
  // the static summary, so no running count follows the group pick.
  reg [GROUPS-1:0] group_any;
  reg [COUNT_W-1:0] group_size[0:GROUPS-1];
  reg [GROUPS*BYTE_BITS*SEL_W-1:0] bit_rank;
  integer group;
  integer size_bit;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group]  = |summary[group*BYTE_BITS+:BYTE_BITS];
      group_size[group] = {COUNT_W{1'b0}};
      for (size_bit = 0; size_bit < BYTE_BITS; size_bit = size_bit + 1) begin
        bit_rank[(group*BYTE_BITS+size_bit)*SEL_W+:SEL_W] = group_size[group][SEL_W-1:0];
        group_size[group] = group_size[group] + {{(COUNT_W - 1) {1'b0}},
            summary[group*BYTE_BITS+size_bit]};
      end
    end
  end

  // ---- Lowest open group, one-hot ----
  wire [GROUPS-1:0] group_open = group_any & scan_left;
  wire group_found = |group_open;
  reg [GROUPS-1:0] open_below;
  reg [GROUPS-1:0] group_pick;
  integer span;

  always @(*) begin
    open_below = {group_open[GROUPS-2:0], 1'b0};
    for (span = 1; span < GROUPS; span = span * 2) begin
      open_below = open_below | (open_below << span);
    end
    group_pick = group_open & ~open_below;
  end

  // ---- Picked group's bits and count ----
  reg [BYTE_BITS-1:0] group_bits;
  reg [COUNT_W-1:0] group_count;
  reg [BYTE_BITS*SEL_W-1:0] group_ranks;

  always @(*) begin
    group_bits  = {BYTE_BITS{1'b0}};
    group_count = {COUNT_W{1'b0}};
    group_ranks = {(BYTE_BITS * SEL_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_bits  = group_bits | ({BYTE_BITS{group_pick[group]}} &
          summary[group*BYTE_BITS+:BYTE_BITS]);
      group_count = group_count | ({COUNT_W{group_pick[group]}} & group_size[group]);
      group_ranks = group_ranks | ({(BYTE_BITS * SEL_W) {group_pick[group]}} &
          bit_rank[group*BYTE_BITS*SEL_W+:BYTE_BITS*SEL_W]);
    end
  end

  // ---- Deposit of leaf flags onto the group's summary bits ----
  wire [SUMMARY_W+BYTE_BITS-1:0] flags_padded = {{BYTE_BITS{1'b0}}, leaf_nonzero};
  wire [BYTE_BITS-1:0] flags_window = scan_rank[RANK_W] ? {BYTE_BITS{1'b0}} :
      flags_padded[{1'b0, scan_rank[RANK_W-1:0]}+:BYTE_BITS];
  reg [BYTE_BITS-1:0] group_effective;
  integer bit_pos;

  always @(*) begin
    for (bit_pos = 0; bit_pos < BYTE_BITS; bit_pos = bit_pos + 1) begin
      group_effective[bit_pos] = group_bits[bit_pos] &
          flags_window[group_ranks[bit_pos*SEL_W+:SEL_W]];
    end
  end

  // ---- Leaf lines of the group in ----
  // A group's leaves span the line of its first rank and at most the next
  // one. The next line is checked whatever the group's size, unless the
  // first rank starts a line, because this keeps the check off the path
  // through the group search.
  wire [SLOT_W-1:0] rank_line = scan_rank[RANK_W-1:AW_MASK_LEAF_SEL_W];
  wire [SLOT_W-1:0] rank_line_next = rank_line + 1'b1;
  wire lines_ready = line_in[rank_line] && ((rank_line == scan_last_line) ||
      (scan_rank[AW_MASK_LEAF_SEL_W-1:0] == {AW_MASK_LEAF_SEL_W{1'b0}}) ||
      line_in[rank_line_next]);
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
  wire [RANK_W-1:0] last_rank = scan_leaves[RANK_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (start_valid) begin
      effective <= {SUMMARY_W{1'b0}};
    end else if (scan_step) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (group_pick[group]) begin
          effective[group*BYTE_BITS+:BYTE_BITS] <= group_effective;
        end
      end
    end else if (clear_valid) begin
      effective[clear_index] <= 1'b0;
    end

    if (load_valid) begin
      summary <= load_summary;
    end

    if (flag_valid) begin
      leaf_nonzero[flag_line*LINE_LEAVES+:LINE_LEAVES] <= flag_any;
      leaf_masked[flag_line*LINE_LEAVES+:LINE_LEAVES]  <= flag_masked;
    end

    // The query page's leaf is the last one. A line that arrived before the
    // leaf count was known carries its unlimited flag, so it is replaced
    // here. A line still to come is flagged on arrival.
    if (scan_valid) begin
      scan_left      <= {GROUPS{1'b1}};
      scan_rank      <= {LEAVES_W{1'b0}};
      scan_last_line <= last_rank[RANK_W-1:AW_MASK_LEAF_SEL_W];
      if (scan_qbit && (scan_leaves != {LEAVES_W{1'b0}}) &&
          line_in[last_rank[RANK_W-1:AW_MASK_LEAF_SEL_W]]) begin
        leaf_nonzero[last_rank] <= leaf_masked[last_rank];
      end
    end else if (scan_step) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (group_pick[group]) begin
          rank_base[group] <= scan_rank[RANK_W-1:0];
        end
      end
      scan_rank <= scan_rank + {{(LEAVES_W - COUNT_W) {1'b0}}, group_count};
      scan_left <= scan_left & ~group_pick;
    end
  end

  assign pending    = effective;
  assign query_base = rank_base[query_group];
  assign query_bits = summary[query_group*BYTE_BITS+:BYTE_BITS];

endmodule
