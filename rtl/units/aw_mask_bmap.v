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
  localparam BANK_ADDR_W = SLOT_W + 1;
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

  // ---- Producer of each context ----
  // Every context has its own encoder, leaf pipeline, store bank and leaf
  // queue, so no context waits for another.
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_ctx

      // ---- Summary, leaf flags and ranks ----
      wire [AW_MASK_GROUPS-1:0] pending;
      wire [RANK_W-1:0] query_base;
      wire [AW_MASK_BYTE_BITS-1:0] query_bits;
      wire find_valid;
      wire find_found;
      wire [GROUP_W-1:0] find_index;
      reg [GROUP_W-1:0] p3_group;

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
          .clear_valid (find_valid && find_found),
          .clear_index (find_index),
          .query_group (p3_group[GROUP_W-1:AW_MASK_BIT_SEL_W]),
          .query_base  (query_base),
          .query_bits  (query_bits),
          .pending     (pending),
          .scan_done   (scan_done[ctx])
      );

      // ---- P0: issue ----
      // A search in P1 clears its bit at the end of that cycle, so a
      // context issues every second cycle at most.
      reg [RESERVE_W-1:0] reserved;
      wire issue = scan_done[ctx] && !cancel[ctx] && (|pending) && !find_valid &&
          (reserved < QUEUE_DEPTH);

      // ---- P1, P2: summary priority encoder ----
      wire prio_valid;
      wire prio_found;
      wire [GROUP_W-1:0] prio_index;

      aw_mask_prio256 u_prio (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (issue),
          .in_vector (pending),
          .find_valid(find_valid),
          .find_found(find_found),
          .find_index(find_index),
          .out_valid (prio_valid),
          .out_found (prio_found),
          .out_index (prio_index)
      );

      // ---- P3: rank of the leaf ----
      reg p3_valid;
      reg [AW_MASK_BYTE_COUNT_W-1:0] below_count;
      integer bit_pos;

      always @(*) begin
        below_count = {AW_MASK_BYTE_COUNT_W{1'b0}};
        for (bit_pos = 0; bit_pos < AW_MASK_BYTE_BITS; bit_pos = bit_pos + 1) begin
          if ((bit_pos < p3_group[AW_MASK_BIT_SEL_W-1:0]) && query_bits[bit_pos]) begin
            below_count = below_count + 1'b1;
          end
        end
      end

      wire [RANK_W-1:0] p3_rank = query_base +
          {{(RANK_W - AW_MASK_BYTE_COUNT_W) {1'b0}}, below_count};
      wire p3_keep = prio_found && !cancel[ctx];

      reg p4_valid;
      reg [GROUP_W-1:0] p4_group;
      reg [RANK_W-1:0] p4_rank;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          p3_valid <= 1'b0;
          p4_valid <= 1'b0;
        end else begin
          p3_valid <= prio_valid && p3_keep;
          p4_valid <= p3_valid;
        end
      end

      always @(posedge clk) begin
        p3_group <= prio_index;
        p4_group <= p3_group;
        p4_rank  <= p3_rank;
      end

      // ---- P4: leaf store read ----
      // A line that returns after the scan has ended is not needed and is
      // not written. Reads start only after the scan, so they never meet a
      // write. The smallest macro is 64 words deep, so the upper half of the
      // bank is unused.
      wire [SLOT_W-1:0] p4_line = p4_rank[RANK_W-1:LEAF_SEL_W];
      wire bank_write = store_valid && (store_ctx == ctx) && !scan_done[ctx];
      wire [AW_DATA_W-1:0] bank_rdata;

      aw_lib_ram_sp #(
          .WIDTH(AW_DATA_W),
          .DEPTH(BANK_DEPTH)
      ) u_store (
          .clk  (clk),
          .en   (bank_write || p4_valid),
          .we   (bank_write),
          .addr ({1'b0, bank_write ? store_line : p4_line}),
          .wdata(store_data),
          .rdata(bank_rdata)
      );

      // ---- P5: leaf select and queue push ----
      reg p5_valid;
      reg [GROUP_W-1:0] p5_group;
      reg [LEAF_SEL_W-1:0] p5_slot;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          p5_valid <= 1'b0;
        end else begin
          p5_valid <= p4_valid;
        end
      end

      always @(posedge clk) begin
        p5_group <= p4_group;
        p5_slot  <= p4_rank[LEAF_SEL_W-1:0];
      end

      wire [AW_LEAF_W-1:0] p5_word = bank_rdata[p5_slot*AW_LEAF_W+:AW_LEAF_W];
      wire [AW_LEAF_W-1:0] p5_leaf = (p5_group == query_group[ctx]) ?
          (p5_word & query_mask[ctx]) : p5_word;
      wire p5_keep = !cancel[ctx];

      // ---- Leaf queue ----
      // push_ready is never low when a leaf arrives, because of the
      // reservations. The bound checker asserts it.
      wire queue_pop;
      wire [QUEUE_W-1:0] queue_head;
      wire queue_push_ready;
      wire [QUEUE_COUNT_W-1:0] queue_count;

      aw_lib_fifo #(
          .WIDTH(QUEUE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(p5_valid && p5_keep),
          .push_ready(queue_push_ready),
          .push_data ({p5_group, p5_leaf}),
          .pop_valid (leaf_valid[ctx]),
          .pop_ready (queue_pop),
          .pop_data  (queue_head),
          .count     (queue_count)
      );

      wire queue_ready_unused = queue_push_ready;
      assign queue_pop = leaf_pop[ctx] || (cancel[ctx] && leaf_valid[ctx]);
      assign leaf_group[ctx*GROUP_W+:GROUP_W] = queue_head[AW_LEAF_W+:GROUP_W];
      assign leaf_bits[ctx*AW_LEAF_W+:AW_LEAF_W] = queue_head[AW_LEAF_W-1:0];

      // ---- Reservations ----
      // Every leaf in the pipeline or in the queue holds one reservation, so
      // the queue never overflows and the context is empty at a count of 0.
      wire [RESERVE_W-1:0] reserve_add = {{(RESERVE_W - 1) {1'b0}}, issue};
      wire [RESERVE_W-1:0] reserve_sub =
          {{(RESERVE_W - 1) {1'b0}}, prio_valid && !p3_keep} +
          {{(RESERVE_W - 1) {1'b0}}, p5_valid && !p5_keep} +
          {{(RESERVE_W - 1) {1'b0}}, queue_pop};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reserved <= {RESERVE_W{1'b0}};
        end else if (start_valid && (start_ctx == ctx)) begin
          reserved <= {RESERVE_W{1'b0}};
        end else begin
          reserved <= reserved + reserve_add - reserve_sub;
        end
      end

      assign bitmap_done[ctx] = scan_done[ctx] && !(|pending) &&
          (reserved == {RESERVE_W{1'b0}});
      assign busy[ctx] = (reserved != {RESERVE_W{1'b0}}) || find_valid ||
          (queue_count != {QUEUE_COUNT_W{1'b0}});

    end
  endgenerate

endmodule
