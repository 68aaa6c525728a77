// ============================================================================
// aw_kvbuf.v : page buffers and half ownership
// ============================================================================

module aw_kvbuf #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    sched_alloc,
    sched_alloc_slot,
    kvbuf_slot_free,
    fetch_buf_wr_en,
    fetch_buf_wr_slot,
    fetch_buf_wr_half,
    fetch_buf_wr_addr,
    fetch_buf_wr_data,
    fetch_half_done,
    fetch_half_slot,
    fetch_half_sel,
    fetch_half_err,
    kvbuf_k_ready,
    kvbuf_v_ready,
    kvbuf_k_err,
    kvbuf_v_err,
    qk_buf_rd_en,
    qk_buf_rd_slot,
    qk_buf_rd_addr,
    kvbuf_k_rdata,
    qk_k_release,
    qk_k_release_slot,
    pv_buf_rd_en,
    pv_buf_rd_slot,
    pv_buf_rd_addr,
    kvbuf_v_rdata,
    pv_v_release,
    pv_v_release_slot
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire sched_alloc;
  input wire [AW_SLOT_W-1:0] sched_alloc_slot;
  output wire [AW_SLOTS-1:0] kvbuf_slot_free;
  input wire fetch_buf_wr_en;
  input wire [AW_SLOT_W-1:0] fetch_buf_wr_slot;
  input wire fetch_buf_wr_half;
  input wire [AW_BUF_ADDR_W-1:0] fetch_buf_wr_addr;
  input wire [AW_DATA_W-1:0] fetch_buf_wr_data;
  input wire fetch_half_done;
  input wire [AW_SLOT_W-1:0] fetch_half_slot;
  input wire fetch_half_sel;
  input wire fetch_half_err;
  output wire [AW_SLOTS-1:0] kvbuf_k_ready;
  output wire [AW_SLOTS-1:0] kvbuf_v_ready;
  output wire [AW_SLOTS-1:0] kvbuf_k_err;
  output wire [AW_SLOTS-1:0] kvbuf_v_err;
  input wire qk_buf_rd_en;
  input wire [AW_SLOT_W-1:0] qk_buf_rd_slot;
  input wire [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  output wire [AW_DATA_W-1:0] kvbuf_k_rdata;
  input wire qk_k_release;
  input wire [AW_SLOT_W-1:0] qk_k_release_slot;
  input wire pv_buf_rd_en;
  input wire [AW_SLOT_W-1:0] pv_buf_rd_slot;
  input wire [AW_BUF_ADDR_W-1:0] pv_buf_rd_addr;
  output wire [AW_DATA_W-1:0] kvbuf_v_rdata;
  input wire pv_v_release;
  input wire [AW_SLOT_W-1:0] pv_v_release_slot;

  // ---- Owner state per half ----
  // Bits [2s+1:2s] hold slot s.
  reg  [AW_SLOTS*AW_HALF_ST_W-1:0] k_state_q;
  reg  [AW_SLOTS*AW_HALF_ST_W-1:0] v_state_q;

  // ---- Read error per half ----
  // A half that ends with an error still becomes COMPUTING, so that it is
  // released in slot order. The flag tells its array to skip it unread.
  reg  [             AW_SLOTS-1:0] k_err_q;
  reg  [             AW_SLOTS-1:0] v_err_q;

  // ---- Read slot pipeline ----
  reg                              k_rd_s1;
  reg                              v_rd_s1;
  reg  [            AW_SLOT_W-1:0] k_rd_slot_s1;
  reg  [            AW_SLOT_W-1:0] v_rd_slot_s1;
  reg  [            AW_DATA_W-1:0] k_rdata_s2;
  reg  [            AW_DATA_W-1:0] v_rdata_s2;

  wire [   AW_SLOTS*AW_DATA_W-1:0] k_ram_rdata;
  wire [   AW_SLOTS*AW_DATA_W-1:0] v_ram_rdata;

  genvar slot;
  generate
    for (slot = 0; slot < AW_SLOTS; slot = slot + 1) begin : g_slot

      wire alloc_hit = sched_alloc && (sched_alloc_slot == slot);
      wire k_done_hit = fetch_half_done && (fetch_half_slot == slot) && (fetch_half_sel == AW_HALF_K);
      wire v_done_hit = fetch_half_done && (fetch_half_slot == slot) && (fetch_half_sel == AW_HALF_V);
      wire k_release_hit = qk_k_release && (qk_k_release_slot == slot);
      wire v_release_hit = pv_v_release && (pv_v_release_slot == slot);

      wire [AW_HALF_ST_W-1:0] k_state = k_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W];
      wire [AW_HALF_ST_W-1:0] v_state = v_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W];

      // ---- Owner transitions ----
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          k_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_FREE;
          v_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_FREE;
          k_err_q[slot] <= 1'b0;
          v_err_q[slot] <= 1'b0;
        end else begin
          if (alloc_hit) begin
            k_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_FILLING;
          end else if (k_done_hit) begin
            k_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_COMPUTING;
          end else if (k_release_hit) begin
            k_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_FREE;
          end
          if (alloc_hit) begin
            v_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_FILLING;
          end else if (v_done_hit) begin
            v_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_COMPUTING;
          end else if (v_release_hit) begin
            v_state_q[slot*AW_HALF_ST_W+:AW_HALF_ST_W] <= AW_HALF_FREE;
          end
          if (alloc_hit) begin
            k_err_q[slot] <= 1'b0;
            v_err_q[slot] <= 1'b0;
          end else begin
            if (k_done_hit) begin
              k_err_q[slot] <= fetch_half_err;
            end
            if (v_done_hit) begin
              v_err_q[slot] <= fetch_half_err;
            end
          end
        end
      end

      assign kvbuf_slot_free[slot] = (k_state == AW_HALF_FREE) && (v_state == AW_HALF_FREE);
      assign kvbuf_k_ready[slot]   = (k_state == AW_HALF_COMPUTING);
      assign kvbuf_v_ready[slot]   = (v_state == AW_HALF_COMPUTING);
      assign kvbuf_k_err[slot]     = k_err_q[slot];
      assign kvbuf_v_err[slot]     = v_err_q[slot];

      // ---- Half RAMs ----
      // The owner state keeps the writer and the reader of a half apart, so
      // the write takes the port whenever it targets the half.
      wire k_wr = fetch_buf_wr_en && (fetch_buf_wr_slot == slot) && (fetch_buf_wr_half == AW_HALF_K);
      wire v_wr = fetch_buf_wr_en && (fetch_buf_wr_slot == slot) && (fetch_buf_wr_half == AW_HALF_V);
      wire k_rd = qk_buf_rd_en && (qk_buf_rd_slot == slot);
      wire v_rd = pv_buf_rd_en && (pv_buf_rd_slot == slot);

      aw_lib_ram_sp #(
          .WIDTH(AW_DATA_W),
          .DEPTH(AW_BUF_DEPTH)
      ) u_k_ram (
          .clk  (clk),
          .en   (k_wr || k_rd),
          .we   (k_wr),
          .addr (k_wr ? fetch_buf_wr_addr : qk_buf_rd_addr),
          .wdata(fetch_buf_wr_data),
          .rdata(k_ram_rdata[slot*AW_DATA_W+:AW_DATA_W])
      );

      aw_lib_ram_sp #(
          .WIDTH(AW_DATA_W),
          .DEPTH(AW_BUF_DEPTH)
      ) u_v_ram (
          .clk  (clk),
          .en   (v_wr || v_rd),
          .we   (v_wr),
          .addr (v_wr ? fetch_buf_wr_addr : pv_buf_rd_addr),
          .wdata(fetch_buf_wr_data),
          .rdata(v_ram_rdata[slot*AW_DATA_W+:AW_DATA_W])
      );

    end
  endgenerate

  // ---- Read data select and register ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_rd_s1 <= 1'b0;
      v_rd_s1 <= 1'b0;
    end else begin
      k_rd_s1 <= qk_buf_rd_en;
      v_rd_s1 <= pv_buf_rd_en;
    end
  end

  always @(posedge clk) begin
    if (qk_buf_rd_en) begin
      k_rd_slot_s1 <= qk_buf_rd_slot;
    end
    if (pv_buf_rd_en) begin
      v_rd_slot_s1 <= pv_buf_rd_slot;
    end
    if (k_rd_s1) begin
      k_rdata_s2 <= k_ram_rdata[k_rd_slot_s1*AW_DATA_W+:AW_DATA_W];
    end
    if (v_rd_s1) begin
      v_rdata_s2 <= v_ram_rdata[v_rd_slot_s1*AW_DATA_W+:AW_DATA_W];
    end
  end

  assign kvbuf_k_rdata = k_rdata_s2;
  assign kvbuf_v_rdata = v_rdata_s2;

endmodule
