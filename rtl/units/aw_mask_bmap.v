// ============================================================================
// aw_mask_bmap.v : leaf store and bitmap leaf producer
// ============================================================================

module aw_mask_bmap (
    clk,
    rst_n,
    start_valid,
    start_ctx,
    start_qp,
    load_valid,
    load_ctx,
    load_summary,
    flag_valid,
    flag_ctx,
    flag_line,
    flag_any,
    flag_masked,
    scan_valid,
    scan_ctx,
    scan_leaves,
    scan_qbit,
    store_valid,
    store_ctx,
    store_line,
    store_data,
    cancel,
    scan_done,
    leaf_valid,
    leaf_group,
    leaf_bits,
    leaf_pop,
    bitmap_done,
    busy
);

  `include "aw_params.vh"

  localparam CTX = AW_CTX_NUM;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;
  localparam RESERVE_W = 3;
  localparam QUEUE_W = AW_MASK_GROUP_W + AW_LEAF_W;
  localparam GROUP_W = AW_MASK_GROUP_W;
  localparam RANK_W = AW_MASK_RANK_W;
  localparam SLOT_W = AW_MASK_SLOT_W;
  localparam LEAF_SEL_W = AW_MASK_LEAF_SEL_W;
  localparam BANKS = 2;
  localparam BANK_ADDR_W = AW_CTX_W + SLOT_W - 1;
  localparam BANK_DEPTH = 1 << BANK_ADDR_W;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire [AW_CTX_W-1:0] start_ctx;
  input wire [AW_PAGE_W-1:0] start_qp;
  input wire load_valid;
  input wire [AW_CTX_W-1:0] load_ctx;
  input wire [AW_MASK_GROUPS-1:0] load_summary;
  input wire flag_valid;
  input wire [AW_CTX_W-1:0] flag_ctx;
  input wire [SLOT_W-1:0] flag_line;
  input wire [AW_MASK_LINE_LEAVES-1:0] flag_any;
  input wire [AW_MASK_LINE_LEAVES-1:0] flag_masked;
  input wire scan_valid;
  input wire [AW_CTX_W-1:0] scan_ctx;
  input wire [AW_MASK_LEAVES_W-1:0] scan_leaves;
  input wire scan_qbit;
  input wire store_valid;
  input wire [AW_CTX_W-1:0] store_ctx;
  input wire [SLOT_W-1:0] store_line;
  input wire [AW_DATA_W-1:0] store_data;
  input wire [CTX-1:0] cancel;
  output wire [CTX-1:0] scan_done;
  output wire [CTX-1:0] leaf_valid;
  output wire [CTX*GROUP_W-1:0] leaf_group;
  output wire [CTX*AW_LEAF_W-1:0] leaf_bits;
  input wire [CTX-1:0] leaf_pop;
  output wire [CTX-1:0] bitmap_done;
  output wire [CTX-1:0] busy;

  // ---- Query page limits per context ----
  reg [  GROUP_W-1:0] query_group[0:CTX-1];
  reg [AW_LEAF_W-1:0] query_mask [0:CTX-1];

  always @(posedge clk) begin
    if (start_valid) begin
      query_group[start_ctx] <= start_qp[AW_PAGE_W-1:AW_MASK_GROUP_SHIFT];
      query_mask[start_ctx] <= {AW_LEAF_W{1'b1}} >>
          ({AW_MASK_GROUP_SHIFT{1'b1}} - start_qp[AW_MASK_GROUP_SHIFT-1:0]);
    end
  end

  // ---- Per-context bitmap state ----
  wire [AW_MASK_GROUPS-1:0] pending[0:CTX-1];
  wire [RANK_W-1:0] query_base[0:CTX-1];
  wire [AW_MASK_BYTE_BITS-1:0] query_bits[0:CTX-1];
  wire [CTX-1:0] pending_any;
  wire stall;
  wire prio_valid;
  wire prio_found;
  wire [GROUP_W-1:0] prio_index;
  wire [AW_CTX_W-1:0] prio_ctx;
  wire prio_move = prio_valid && !stall;
  reg p3_valid;
  reg [AW_CTX_W-1:0] p3_ctx;
  reg [GROUP_W-1:0] p3_group;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_ctx
      aw_mask_bits u_bits (
          .clk         (clk),
          .rst_n       (rst_n),
          .start_valid (start_valid && (start_ctx == ctx)),
          .load_valid  (load_valid && (load_ctx == ctx)),
          .load_summary(load_summary),
          .flag_valid  (flag_valid && (flag_ctx == ctx)),
          .flag_line   (flag_line),
          .flag_any    (flag_any),
          .flag_masked (flag_masked),
          .scan_valid  (scan_valid && (scan_ctx == ctx)),
          .scan_leaves (scan_leaves),
          .scan_qbit   (scan_qbit),
          .clear_valid (prio_move && prio_found && (prio_ctx == ctx)),
          .clear_index (prio_index),
          .query_group (p3_group[GROUP_W-1:AW_MASK_BIT_SEL_W]),
          .query_base  (query_base[ctx]),
          .query_bits  (query_bits[ctx]),
          .pending     (pending[ctx]),
          .scan_done   (scan_done[ctx])
      );
      assign pending_any[ctx] = |pending[ctx];
    end
  endgenerate

  // ---- Reservations ----
  // Every leaf in the pipeline or in a queue holds one reservation, so a
  // queue never overflows and a context is known empty when its count is 0.
  reg [RESERVE_W-1:0] reserved[0:CTX-1];
  reg [CTX-1:0] inflight;
  wire [CTX-1:0] issue_ok;
  reg [AW_CTX_W-1:0] rr_next;
  reg issue;
  reg [AW_CTX_W-1:0] issue_ctx;
  integer c;
  integer offset;

  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_issue
      assign issue_ok[ctx] = scan_done[ctx] && !cancel[ctx] && pending_any[ctx] &&
          !inflight[ctx] && (reserved[ctx] < QUEUE_DEPTH);
    end
  endgenerate

  // ---- P0: round-robin issue ----
  reg [AW_CTX_W-1:0] rr_ctx;

  always @(*) begin
    issue = 1'b0;
    issue_ctx = rr_next;
    for (offset = CTX - 1; offset >= 0; offset = offset - 1) begin
      rr_ctx = rr_next + offset[AW_CTX_W-1:0];
      if (issue_ok[rr_ctx]) begin
        issue = !stall;
        issue_ctx = rr_ctx;
      end
    end
  end

  // ---- P1, P2: summary priority encoder ----
  aw_mask_prio256 #(
      .TAG_W(AW_CTX_W)
  ) u_prio (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (!stall),
      .in_valid (issue),
      .in_vector(pending[issue_ctx]),
      .in_tag   (issue_ctx),
      .out_valid(prio_valid),
      .out_found(prio_found),
      .out_index(prio_index),
      .out_tag  (prio_ctx)
  );

  // ---- P3: rank of the leaf ----
  reg [AW_MASK_BYTE_COUNT_W-1:0] below_count;
  integer bit_pos;

  always @(*) begin
    below_count = {AW_MASK_BYTE_COUNT_W{1'b0}};
    for (bit_pos = 0; bit_pos < AW_MASK_BYTE_BITS; bit_pos = bit_pos + 1) begin
      if ((bit_pos < p3_group[AW_MASK_BIT_SEL_W-1:0]) && query_bits[p3_ctx][bit_pos]) begin
        below_count = below_count + 1'b1;
      end
    end
  end

  wire [RANK_W-1:0] p3_rank = query_base[p3_ctx] +
      {{(RANK_W - AW_MASK_BYTE_COUNT_W) {1'b0}}, below_count};
  wire p3_keep = prio_found && !cancel[prio_ctx];

  reg p4_valid;
  reg [AW_CTX_W-1:0] p4_ctx;
  reg [GROUP_W-1:0] p4_group;
  reg [RANK_W-1:0] p4_rank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
    end else if (!stall) begin
      p3_valid <= prio_valid && p3_keep;
      p4_valid <= p3_valid;
    end
  end

  always @(posedge clk) begin
    if (!stall) begin
      p3_ctx   <= prio_ctx;
      p3_group <= prio_index;
      p4_ctx   <= p3_ctx;
      p4_group <= p3_group;
      p4_rank  <= p3_rank;
    end
  end

  // ---- P4: leaf store read ----
  // A returning leaf line is written in the cycle it arrives and cannot
  // wait, so a read of the same bank holds the producer for that cycle.
  // Lines alternate banks, so a burst holds it every other cycle at most.
  wire [SLOT_W-1:0] p4_line = p4_rank[RANK_W-1:LEAF_SEL_W];
  wire store_bank = store_line[0];
  assign stall = p4_valid && store_valid && (store_bank == p4_line[0]);

  reg [BANKS-1:0] bank_en;
  reg [BANKS-1:0] bank_we;
  reg [BANK_ADDR_W-1:0] bank_addr[0:BANKS-1];
  wire [AW_DATA_W-1:0] bank_rdata[0:BANKS-1];
  integer bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (store_valid && (store_bank == bank[0])) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = {store_ctx, store_line[SLOT_W-1:1]};
      end else begin
        bank_en[bank]   = p4_valid && (p4_line[0] == bank[0]);
        bank_we[bank]   = 1'b0;
        bank_addr[bank] = {p4_ctx, p4_line[SLOT_W-1:1]};
      end
    end
  end

  generate
    for (ctx = 0; ctx < BANKS; ctx = ctx + 1) begin : g_bank
      aw_lib_ram_sp #(
          .WIDTH(AW_DATA_W),
          .DEPTH(BANK_DEPTH)
      ) u_store (
          .clk  (clk),
          .en   (bank_en[ctx]),
          .we   (bank_we[ctx]),
          .addr (bank_addr[ctx]),
          .wdata(store_data),
          .rdata(bank_rdata[ctx])
      );
    end
  endgenerate

  // ---- P5: leaf select and queue push ----
  reg p5_valid;
  reg [AW_CTX_W-1:0] p5_ctx;
  reg [GROUP_W-1:0] p5_group;
  reg [LEAF_SEL_W-1:0] p5_slot;
  reg p5_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid <= 1'b0;
    end else begin
      p5_valid <= p4_valid && !stall;
    end
  end

  always @(posedge clk) begin
    p5_ctx   <= p4_ctx;
    p5_group <= p4_group;
    p5_slot  <= p4_rank[LEAF_SEL_W-1:0];
    p5_bank  <= p4_line[0];
  end

  wire [AW_DATA_W-1:0] p5_line = bank_rdata[p5_bank];
  wire [AW_LEAF_W-1:0] p5_word = p5_line[p5_slot*AW_LEAF_W+:AW_LEAF_W];
  wire [AW_LEAF_W-1:0] p5_leaf = (p5_group == query_group[p5_ctx]) ?
      (p5_word & query_mask[p5_ctx]) : p5_word;
  wire p5_keep = !cancel[p5_ctx];

  // ---- Leaf queues ----
  wire [CTX-1:0] queue_pop;
  wire [QUEUE_W-1:0] queue_head[0:CTX-1];
  wire [CTX-1:0] queue_push_ready;
  wire [QUEUE_COUNT_W-1:0] queue_count[0:CTX-1];

  // push_ready is never low when a leaf arrives, because of the
  // reservations. The bound checker asserts it.
  wire queue_ready_unused = &queue_push_ready;

  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_queue
      aw_lib_fifo #(
          .WIDTH(QUEUE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(p5_valid && p5_keep && (p5_ctx == ctx)),
          .push_ready(queue_push_ready[ctx]),
          .push_data ({p5_group, p5_leaf}),
          .pop_valid (leaf_valid[ctx]),
          .pop_ready (queue_pop[ctx]),
          .pop_data  (queue_head[ctx]),
          .count     (queue_count[ctx])
      );
      assign queue_pop[ctx] = leaf_pop[ctx] || (cancel[ctx] && leaf_valid[ctx]);
      assign leaf_group[ctx*GROUP_W+:GROUP_W] = queue_head[ctx][AW_LEAF_W+:GROUP_W];
      assign leaf_bits[ctx*AW_LEAF_W+:AW_LEAF_W] = queue_head[ctx][AW_LEAF_W-1:0];
      assign bitmap_done[ctx] = scan_done[ctx] && !pending_any[ctx] &&
          (reserved[ctx] == {RESERVE_W{1'b0}});
      assign busy[ctx] = (reserved[ctx] != {RESERVE_W{1'b0}}) || inflight[ctx] ||
          (queue_count[ctx] != {QUEUE_COUNT_W{1'b0}});
    end
  endgenerate

  // ---- Reservation and issue bookkeeping ----
  reg [RESERVE_W-1:0] reserve_add[0:CTX-1];
  reg [RESERVE_W-1:0] reserve_sub[0:CTX-1];

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      reserve_add[c] = {{(RESERVE_W - 1) {1'b0}}, issue && (issue_ctx == c[AW_CTX_W-1:0])};
      reserve_sub[c] = {{(RESERVE_W - 1) {1'b0}}, prio_move && !p3_keep && (prio_ctx == c[AW_CTX_W-1:0])} +
          {{(RESERVE_W - 1) {1'b0}}, p5_valid && !p5_keep && (p5_ctx == c[AW_CTX_W-1:0])} +
          {{(RESERVE_W - 1) {1'b0}}, queue_pop[c]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {CTX{1'b0}};
      rr_next  <= {AW_CTX_W{1'b0}};
      for (c = 0; c < CTX; c = c + 1) begin
        reserved[c] <= {RESERVE_W{1'b0}};
      end
    end else begin
      if (issue) begin
        rr_next <= issue_ctx + 1'b1;
      end
      for (c = 0; c < CTX; c = c + 1) begin
        if (start_valid && (start_ctx == c[AW_CTX_W-1:0])) begin
          reserved[c] <= {RESERVE_W{1'b0}};
          inflight[c] <= 1'b0;
        end else begin
          reserved[c] <= reserved[c] + reserve_add[c] - reserve_sub[c];
          if (issue && (issue_ctx == c[AW_CTX_W-1:0])) begin
            inflight[c] <= 1'b1;
          end else if (prio_move && (prio_ctx == c[AW_CTX_W-1:0])) begin
            inflight[c] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
