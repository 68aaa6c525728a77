// ============================================================================
// aw_kvbuf.v : page buffer quarters and their ownership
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
    fetch_qtr_done,
    fetch_qtr_slot,
    fetch_qtr_sel,
    fetch_qtr_err,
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
    qk_k_release_part,
    qk_k_release_drop,
    pv_buf_rd_en,
    pv_buf_rd_slot,
    pv_buf_rd_addr,
    kvbuf_v_rdata,
    pv_v_release,
    pv_v_release_slot,
    pv_v_release_part,
    pv_v_release_drop
);

  `include "aw_params.vh"
  `include "aw_codes.vh"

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
  input wire fetch_qtr_done;
  input wire [AW_SLOT_W-1:0] fetch_qtr_slot;
  input wire [AW_QTR_W-1:0] fetch_qtr_sel;
  input wire fetch_qtr_err;
  output wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_ready;
  output wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_ready;
  output wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_err;
  output wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_err;
  input wire qk_buf_rd_en;
  input wire [AW_SLOT_W-1:0] qk_buf_rd_slot;
  input wire [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  output wire [AW_DATA_W-1:0] kvbuf_k_rdata;
  input wire qk_k_release;
  input wire [AW_SLOT_W-1:0] qk_k_release_slot;
  input wire [AW_PARTS-1:0] qk_k_release_part;
  input wire qk_k_release_drop;
  input wire pv_buf_rd_en;
  input wire [AW_SLOT_W-1:0] pv_buf_rd_slot;
  input wire [AW_BUF_ADDR_W-1:0] pv_buf_rd_addr;
  output wire [AW_DATA_W-1:0] kvbuf_v_rdata;
  input wire pv_v_release;
  input wire [AW_SLOT_W-1:0] pv_v_release_slot;
  input wire [AW_PARTS-1:0] pv_v_release_part;
  input wire pv_v_release_drop;

  // ---- Variant shape ----
  localparam QTR_BIT = (VARIANT != AW_VARIANT_B16) ? AW_QTR_BIT_I8 : AW_QTR_BIT_B16;
  localparam QTR_DEPTH = (VARIANT != AW_VARIANT_B16) ? AW_QTR_DEPTH_I8 : AW_QTR_DEPTH_B16;
  localparam HALF_QTRS = AW_SLOTS * AW_PARTS;

  // ---- Quarter address ----
  // The part is one bit of the half address. In -I8 the bits above it are
  // always zero.
  wire wr_part = fetch_buf_wr_addr[QTR_BIT];
  wire k_rd_part = qk_buf_rd_addr[QTR_BIT];
  wire v_rd_part = pv_buf_rd_addr[QTR_BIT];
  wire [QTR_BIT-1:0] wr_word = fetch_buf_wr_addr[QTR_BIT-1:0];
  wire [QTR_BIT-1:0] k_rd_word = qk_buf_rd_addr[QTR_BIT-1:0];
  wire [QTR_BIT-1:0] v_rd_word = pv_buf_rd_addr[QTR_BIT-1:0];

  generate
    if (QTR_BIT < AW_BUF_ADDR_W - 1) begin : g_high_unused
      // verilator lint_off UNUSEDSIGNAL
      wire unused_high = &{
        1'b0,
        fetch_buf_wr_addr[AW_BUF_ADDR_W-1:QTR_BIT+1],
        qk_buf_rd_addr[AW_BUF_ADDR_W-1:QTR_BIT+1],
        pv_buf_rd_addr[AW_BUF_ADDR_W-1:QTR_BIT+1]
      };
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // ==========================================================================
  // ---- Quarters ----
  // ==========================================================================
  localparam QTRS = AW_SLOTS * AW_QTRS;

  // Quarter {slot, half, part} is entry 4s + 2h + p of the owner registers
  reg  [   QTRS*AW_QTR_ST_W-1:0] qtr_state_q;
  reg  [               QTRS-1:0] qtr_err_q;
  reg  [               QTRS-1:0] qtr_drop_q;

  wire [HALF_QTRS*AW_DATA_W-1:0] k_ram_rdata;
  wire [HALF_QTRS*AW_DATA_W-1:0] v_ram_rdata;

  genvar slot;
  genvar quarter;
  generate
    for (slot = 0; slot < AW_SLOTS; slot = slot + 1) begin : g_slot
      for (quarter = 0; quarter < AW_QTRS; quarter = quarter + 1) begin : g_qtr

        localparam HALF = quarter / AW_PARTS;
        localparam PART = quarter % AW_PARTS;
        localparam OUT = slot * AW_PARTS + PART;
        localparam HALF_BIT = (HALF != 0);
        localparam PART_BIT = (PART != 0);

        // ---- Events ----
        wire alloc_hit = sched_alloc && (sched_alloc_slot == slot);
        wire done_hit = fetch_qtr_done && (fetch_qtr_slot == slot) && (fetch_qtr_sel == quarter);
        wire release_hit = (HALF == AW_HALF_K) ?
            (qk_k_release && (qk_k_release_slot == slot) && qk_k_release_part[PART]) :
            (pv_v_release && (pv_v_release_slot == slot) && pv_v_release_part[PART]);
        wire release_drop = (HALF == AW_HALF_K) ? qk_k_release_drop : pv_v_release_drop;

        // ---- Owner state ----
        // A drop release of a FILLING quarter only marks it. The quarter
        // stays with aw_fetch until it is closed, so no late beat of the
        // dropped page can reach the next page in this slot.
        localparam INDEX = slot * AW_QTRS + quarter;

        wire [AW_QTR_ST_W-1:0] state = qtr_state_q[INDEX*AW_QTR_ST_W+:AW_QTR_ST_W];
        wire drop_hit = release_hit && release_drop;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            qtr_state_q[INDEX*AW_QTR_ST_W+:AW_QTR_ST_W] <= AW_QTR_FREE;
            qtr_err_q[INDEX]                            <= 1'b0;
            qtr_drop_q[INDEX]                           <= 1'b0;
          end else begin
            case (state)
              AW_QTR_FILLING: begin
                if (done_hit) begin
                  qtr_state_q[INDEX*AW_QTR_ST_W+:AW_QTR_ST_W] <=
                      (qtr_drop_q[INDEX] || drop_hit) ? AW_QTR_FREE : AW_QTR_COMPUTING;
                  qtr_err_q[INDEX] <= fetch_qtr_err;
                end else if (drop_hit) begin
                  qtr_drop_q[INDEX] <= 1'b1;
                end
              end
              AW_QTR_COMPUTING: begin
                if (release_hit) begin
                  qtr_state_q[INDEX*AW_QTR_ST_W+:AW_QTR_ST_W] <= AW_QTR_FREE;
                end
              end
              default: begin
                if (alloc_hit) begin
                  qtr_state_q[INDEX*AW_QTR_ST_W+:AW_QTR_ST_W] <= AW_QTR_FILLING;
                  qtr_err_q[INDEX]                            <= 1'b0;
                  qtr_drop_q[INDEX]                           <= 1'b0;
                end
              end
            endcase
          end
        end

        wire computing = (state == AW_QTR_COMPUTING);

        if (HALF == AW_HALF_K) begin : g_k_out
          assign kvbuf_k_ready[OUT] = computing;
          assign kvbuf_k_err[OUT]   = computing && qtr_err_q[INDEX];
        end else begin : g_v_out
          assign kvbuf_v_ready[OUT] = computing;
          assign kvbuf_v_err[OUT]   = computing && qtr_err_q[INDEX];
        end

        // ---- Quarter RAM ----
        // The owner state keeps the writer and the reader of a quarter
        // apart, so the write takes the port whenever it targets it.
        wire wr = fetch_buf_wr_en && (fetch_buf_wr_slot == slot) &&
            (fetch_buf_wr_half == HALF_BIT) && (wr_part == PART_BIT);
        wire rd = (HALF == AW_HALF_K) ?
            (qk_buf_rd_en && (qk_buf_rd_slot == slot) && (k_rd_part == PART_BIT)) :
            (pv_buf_rd_en && (pv_buf_rd_slot == slot) && (v_rd_part == PART_BIT));
        wire [QTR_BIT-1:0] rd_word = (HALF == AW_HALF_K) ? k_rd_word : v_rd_word;
        wire [AW_DATA_W-1:0] rdata;

        aw_lib_ram_sp #(
            .WIDTH(AW_DATA_W),
            .DEPTH(QTR_DEPTH)
        ) u_ram (
            .clk  (clk),
            .en   (wr || rd),
            .we   (wr),
            .addr (wr ? wr_word : rd_word),
            .wdata(fetch_buf_wr_data),
            .rdata(rdata)
        );

        if (HALF == AW_HALF_K) begin : g_k_data
          assign k_ram_rdata[OUT*AW_DATA_W+:AW_DATA_W] = rdata;
        end else begin : g_v_data
          assign v_ram_rdata[OUT*AW_DATA_W+:AW_DATA_W] = rdata;
        end

      end

      assign kvbuf_slot_free[slot] = (qtr_state_q[slot*AW_QTRS*AW_QTR_ST_W+:AW_QTRS*AW_QTR_ST_W] ==
          {AW_QTRS{AW_QTR_FREE}});
    end
  endgenerate

  // ==========================================================================
  // ---- Read data select and register ----
  // ==========================================================================
  // The quarter of a read is registered with the enable. The 8:1 select
  // follows the macro output and its row select in the next cycle.
  localparam SEL_W = AW_SLOT_W + 1;

  reg                 k_rd_s1;
  reg                 v_rd_s1;
  reg [    SEL_W-1:0] k_sel_s1;
  reg [    SEL_W-1:0] v_sel_s1;
  reg [AW_DATA_W-1:0] k_rdata_s2;
  reg [AW_DATA_W-1:0] v_rdata_s2;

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
      k_sel_s1 <= {qk_buf_rd_slot, k_rd_part};
    end
    if (pv_buf_rd_en) begin
      v_sel_s1 <= {pv_buf_rd_slot, v_rd_part};
    end
    if (k_rd_s1) begin
      k_rdata_s2 <= k_ram_rdata[k_sel_s1*AW_DATA_W+:AW_DATA_W];
    end
    if (v_rd_s1) begin
      v_rdata_s2 <= v_ram_rdata[v_sel_s1*AW_DATA_W+:AW_DATA_W];
    end
  end

  assign kvbuf_k_rdata = k_rdata_s2;
  assign kvbuf_v_rdata = v_rdata_s2;

endmodule
