// ============================================================================
// aw_out.v : normalization and AXI write channel
// ============================================================================

module aw_out #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    csr_tkt_valid,
    out_tkt_ready,
    csr_tkt_ctx,
    csr_tkt_mode,
    csr_tkt_out_addr,
    csr_tkt_rec_addr,
    csr_tkt_record,
    out_rec_done,
    out_rec_done_ctx,
    out_rec_done_err,
    out_rec_done_rewritten,
    pv_out_valid,
    out_pv_ready,
    pv_out_ctx,
    pv_out_row,
    pv_out_chunk,
    pv_out_data,
    pv_out_last,
    pv_out_m,
    pv_out_l,
    merge_out_valid,
    out_merge_ready,
    merge_out_ctx,
    merge_out_row,
    merge_out_chunk,
    merge_out_data,
    merge_out_last,
    merge_out_m,
    merge_out_l,
    append_wr_valid,
    out_append_wr_ready,
    append_wr_ctx,
    append_wr_addr,
    append_wr_beats,
    append_wd_valid,
    out_append_wd_ready,
    append_wd_data,
    append_wd_strb,
    append_wd_last,
    out_append_bresp_valid,
    out_append_bresp_err
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Field widths ----
  localparam CHUNK_W = 2;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AW_ID_W-1:0] m_axi_awid;
  output wire [AW_ADDR_W-1:0] m_axi_awaddr;
  output wire [AW_LEN_W-1:0] m_axi_awlen;
  output wire [AW_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AW_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [AW_AXI_CACHE_W-1:0] m_axi_awcache;
  output wire [AW_AXI_PROT_W-1:0] m_axi_awprot;
  output wire [AW_AXI_QOS_W-1:0] m_axi_awqos;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [AW_DATA_W-1:0] m_axi_wdata;
  output wire [AW_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AW_ID_W-1:0] m_axi_bid;
  input wire [AW_AXI_RESP_W-1:0] m_axi_bresp;
  input wire csr_tkt_valid;
  output wire out_tkt_ready;
  input wire [AW_CTX_W-1:0] csr_tkt_ctx;
  input wire [AW_MODE_W-1:0] csr_tkt_mode;
  input wire [AW_ADDR_W-1:0] csr_tkt_out_addr;
  input wire [AW_ADDR_W-1:0] csr_tkt_rec_addr;
  input wire [AW_REC_W-1:0] csr_tkt_record;
  output wire out_rec_done;
  output wire [AW_CTX_W-1:0] out_rec_done_ctx;
  output wire out_rec_done_err;
  output wire out_rec_done_rewritten;
  input wire pv_out_valid;
  output wire out_pv_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Stream order and append framing are checked by the bound checker only
  input wire [AW_CTX_W-1:0] pv_out_ctx;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ROW_W-1:0] pv_out_row;
  // verilator lint_off UNUSEDSIGNAL
  input wire [CHUNK_W-1:0] pv_out_chunk;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ACC_W-1:0] pv_out_data;
  // verilator lint_off UNUSEDSIGNAL
  input wire pv_out_last;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ROW_FP_W-1:0] pv_out_m;
  input wire [AW_ROW_FP_W-1:0] pv_out_l;
  input wire merge_out_valid;
  output wire out_merge_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Stream order is checked by the bound checker only
  input wire [AW_CTX_W-1:0] merge_out_ctx;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ROW_W-1:0] merge_out_row;
  // verilator lint_off UNUSEDSIGNAL
  input wire [CHUNK_W-1:0] merge_out_chunk;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ACC_W-1:0] merge_out_data;
  // verilator lint_off UNUSEDSIGNAL
  input wire merge_out_last;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ROW_FP_W-1:0] merge_out_m;
  input wire [AW_ROW_FP_W-1:0] merge_out_l;
  input wire append_wr_valid;
  output wire out_append_wr_ready;
  // verilator lint_off UNUSEDSIGNAL
  input wire [AW_CTX_W-1:0] append_wr_ctx;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ADDR_W-1:0] append_wr_addr;
  input wire [AW_BEATS_W-1:0] append_wr_beats;
  input wire append_wd_valid;
  output wire out_append_wd_ready;
  input wire [AW_DATA_W-1:0] append_wd_data;
  input wire [AW_STRB_W-1:0] append_wd_strb;
  // verilator lint_off UNUSEDSIGNAL
  input wire append_wd_last;
  // verilator lint_on UNUSEDSIGNAL
  output wire out_append_bresp_valid;
  output wire out_append_bresp_err;

  `include "aw_arith.vh"

  localparam LANES = 32;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_RESULT = 2'd0;
  localparam [KIND_W-1:0] KIND_RECORD = 2'd1;
  localparam [KIND_W-1:0] KIND_REWRITE = 2'd2;
  localparam RES_FIFO_DEPTH = 32;
  localparam RES_FIFO_ADDR_W = 5;
  localparam RES_SLICES = 4;
  localparam RES_SLICE_W = AW_DATA_W / RES_SLICES;
  // Word, beat and line counts up to 65
  localparam COUNT_W = 7;
  localparam INFLIGHT_W = 3;
  localparam ROW_COUNT_W = AW_ROW_W + 1;
  localparam BOUNDARY_LSB = 12;
  localparam REC_LANE_LSB = $clog2(AW_REC_BYTES);
  localparam REC_LANE_W = AW_BEAT_SHIFT - REC_LANE_LSB;
  localparam [COUNT_W-1:0] RESULT_WORDS = 64;
  localparam [COUNT_W-1:0] RESULT_BEATS = AW_OUT_BEATS;
  localparam [COUNT_W-1:0] BURST_MAX = AW_BURST_BEATS;
  localparam [COUNT_W-1:0] BOUNDARY_LINES = 1 << (BOUNDARY_LSB - AW_BEAT_SHIFT);
  localparam NORM_DEPTH = 1 + AW_LAT_FMUL_SPLIT;
  localparam RECIP_DEPTH = AW_LAT_RECIP_SPLIT;
  localparam LSE_DEPTH = AW_LAT_LOG2 + AW_LAT_FADD_SPLIT + AW_LAT_FMUL_SPLIT;

  // ==========================================================================
  // Ticket
  // ==========================================================================
  reg                  ticket_q;
  reg  [ AW_CTX_W-1:0] ticket_ctx_q;
  reg  [AW_MODE_W-1:0] ticket_mode_q;
  // verilator lint_off UNUSEDSIGNAL
  // Records are 16-byte aligned, so bits 3:0 of their address are zero
  reg  [AW_ADDR_W-1:0] ticket_rec_addr_q;
  // verilator lint_on UNUSEDSIGNAL
  reg  [ AW_REC_W-1:0] ticket_record_q;

  reg                  open_q;
  wire                 ticket_take = csr_tkt_valid && open_q && !ticket_q;
  wire                 mode_pv = ticket_q && (ticket_mode_q == AW_MODE_PV);
  wire                 mode_drop = ticket_q && (ticket_mode_q == AW_MODE_DROP);
  wire                 mode_zero = ticket_q && (ticket_mode_q == AW_MODE_ZERO);
  wire                 mode_merge = ticket_q && (ticket_mode_q == AW_MODE_MERGE);
  wire                 mode_norm = mode_pv || mode_merge;

  wire                 record_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      ticket_q <= 1'b0;
    end else if (!open_q) begin
      open_q <= 1'b1;
    end else if (ticket_take) begin
      ticket_q <= 1'b1;
    end else if (record_fire) begin
      ticket_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ticket_take) begin
      ticket_ctx_q      <= csr_tkt_ctx;
      ticket_mode_q     <= csr_tkt_mode;
      ticket_rec_addr_q <= csr_tkt_rec_addr;
      ticket_record_q   <= csr_tkt_record;
    end
  end

  // The ticket port opens on the first edge after reset
  assign out_tkt_ready = open_q && !ticket_q;

  // ==========================================================================
  // Final stream source
  // ==========================================================================
  wire                      src_valid = mode_merge ? merge_out_valid : pv_out_valid;
  wire    [   AW_ROW_W-1:0] src_row = mode_merge ? merge_out_row : pv_out_row;
  wire    [   AW_ACC_W-1:0] src_data = mode_merge ? merge_out_data : pv_out_data;
  wire    [AW_ROW_FP_W-1:0] src_m = mode_merge ? merge_out_m : pv_out_m;
  wire    [AW_ROW_FP_W-1:0] src_l = mode_merge ? merge_out_l : pv_out_l;

  // ==========================================================================
  // Row constants: 1/l and log-sum-exp
  // ==========================================================================
  reg                       rows_started_q;
  reg     [ROW_COUNT_W-1:0] row_feed_q;
  reg     [ROW_COUNT_W-1:0] recip_rows_q;
  reg                       lse_done_q;
  reg     [AW_ROW_FP_W-1:0] row_m_q;
  reg     [AW_ROW_FP_W-1:0] row_l_q;
  reg     [AW_ROW_FP_W-1:0] recip_q;
  reg     [AW_ROW_FP_W-1:0] lse_q;
  reg     [    AW_ROWS-1:0] row_zero;

  wire                      rows_start = mode_norm && src_valid && !rows_started_q;
  wire                      row_feed = !row_feed_q[AW_ROW_W] && rows_started_q;
  wire    [   AW_ROW_W-1:0] feed_row = row_feed_q[AW_ROW_W-1:0];
  wire    [    AW_FP_W-1:0] feed_l = row_l_q[feed_row*AW_FP_W+:AW_FP_W];

  integer                   row;

  always @(*) begin
    for (row = 0; row < AW_ROWS; row = row + 1) begin
      row_zero[row] = ~|row_l_q[row*AW_FP_W+AW_FP32_FRAC_W+:AW_FP32_EXP_W];
    end
  end

  always @(posedge clk) begin
    if (rows_start) begin
      row_m_q <= src_m;
      row_l_q <= src_l;
    end
  end

  // ---- Row tags through log2, add and multiply ----
  reg [LSE_DEPTH:1] row_valid_q;
  reg [AW_ROW_W-1:0] row_tag_q[1:LSE_DEPTH];

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= {LSE_DEPTH{1'b0}};
    end else begin
      row_valid_q <= {row_valid_q[LSE_DEPTH-1:1], row_feed};
    end
  end

  always @(posedge clk) begin
    row_tag_q[1] <= feed_row;
    for (stage = 2; stage <= LSE_DEPTH; stage = stage + 1) begin
      row_tag_q[stage] <= row_tag_q[stage-1];
    end
  end

  wire [ AW_FP_W-1:0] recip_result;
  wire [ AW_FP_W-1:0] log2_result;
  wire [ AW_FP_W-1:0] lse_sum;
  wire [ AW_FP_W-1:0] lse_result;
  reg  [ AW_FP_W-1:0] lse_m_q;
  wire [AW_ROW_W-1:0] lse_row = row_tag_q[LSE_DEPTH];

  aw_fp_recip #(
      .SPLIT(1)
  ) u_recip (
      .clk   (clk),
      .x     (feed_l),
      .result(recip_result)
  );

  aw_fp_log2 u_log2 (
      .clk   (clk),
      .x     (feed_l),
      .result(log2_result)
  );

  // The row maximum is picked a cycle ahead of the log2 result, which keeps
  // the row select out of the adder's first stage.
  always @(posedge clk) begin
    lse_m_q <= row_m_q[row_tag_q[AW_LAT_LOG2-1]*AW_FP_W+:AW_FP_W];
  end

  aw_fp_add #(
      .SPLIT(1)
  ) u_lse_add (
      .clk(clk),
      .a  (lse_m_q),
      .b  (log2_result),
      .sum(lse_sum)
  );

  aw_fp_mul #(
      .SPLIT(1)
  ) u_lse_mul (
      .clk    (clk),
      .a      (lse_sum),
      .b      (AW_FP_LN2),
      .product(lse_result)
  );

  always @(posedge clk) begin
    if (row_valid_q[RECIP_DEPTH]) begin
      recip_q[row_tag_q[RECIP_DEPTH]*AW_FP_W+:AW_FP_W] <= recip_result;
    end
    if (row_valid_q[LSE_DEPTH]) begin
      lse_q[lse_row*AW_FP_W+:AW_FP_W] <= row_zero[lse_row] ? AW_FP_NEG_INF : lse_result;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_started_q <= 1'b0;
      row_feed_q     <= {ROW_COUNT_W{1'b0}};
      recip_rows_q   <= {ROW_COUNT_W{1'b0}};
      lse_done_q     <= 1'b0;
    end else begin
      if (ticket_take) begin
        rows_started_q <= 1'b0;
        row_feed_q     <= {ROW_COUNT_W{1'b0}};
        recip_rows_q   <= {ROW_COUNT_W{1'b0}};
        lse_done_q     <= 1'b0;
      end else begin
        if (rows_start) begin
          rows_started_q <= 1'b1;
        end
        if (row_feed) begin
          row_feed_q <= row_feed_q + 1'b1;
        end
        if (row_valid_q[RECIP_DEPTH]) begin
          recip_rows_q <= recip_rows_q + 1'b1;
        end
        if (row_valid_q[LSE_DEPTH] && (lse_row == {AW_ROW_W{1'b1}})) begin
          lse_done_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Result stream
  // ==========================================================================
  reg [COUNT_W-1:0] taken_q;
  reg [COUNT_W-1:0] pushed_q;
  reg [INFLIGHT_W-1:0] inflight_q;
  wire [RES_FIFO_ADDR_W:0] fifo_count;
  // verilator lint_off UNUSEDSIGNAL
  // The room check keeps the FIFO from filling; the bound checker reads this
  wire fifo_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire fifo_push;
  reg [AW_DATA_W-1:0] fifo_push_data;

  // A word is taken only with room reserved in the result FIFO for it and
  // for every word still in the multipliers, because they cannot stall.
  wire fifo_room = ({1'b0, fifo_count} + {{(RES_FIFO_ADDR_W + 2 - INFLIGHT_W) {1'b0}}, inflight_q}) < RES_FIFO_DEPTH[RES_FIFO_ADDR_W+1:0];
  wire stream_open = (taken_q < RESULT_WORDS);
  // The row field is unreset in the merge stage, so it is compared only while
  // valid is asserted.
  wire row_ready = src_valid && ({1'b0, src_row} < recip_rows_q);
  wire norm_ready = mode_norm && stream_open && fifo_room && row_ready;
  wire drop_ready = mode_drop && stream_open;
  wire src_ready = norm_ready || drop_ready;
  wire word_take = src_valid && src_ready;

  assign out_pv_ready    = src_ready && !mode_merge;
  assign out_merge_ready = src_ready && mode_merge;

  // ---- Normalization ----
  reg  [ NORM_DEPTH:1] norm_valid_q;
  reg  [ AW_ACC_W-1:0] norm_word_s1;
  reg  [  AW_FP_W-1:0] norm_scale_s1;
  reg  [ NORM_DEPTH:1] norm_zero_q;
  wire [ AW_ACC_W-1:0] norm_scaled;
  reg  [AW_DATA_W-1:0] norm_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= {NORM_DEPTH{1'b0}};
    end else begin
      norm_valid_q <= {norm_valid_q[NORM_DEPTH-1:1], word_take && mode_norm};
    end
  end

  always @(posedge clk) begin
    norm_word_s1  <= src_data;
    norm_scale_s1 <= recip_q[src_row*AW_FP_W+:AW_FP_W];
    norm_zero_q   <= {norm_zero_q[NORM_DEPTH-1:1], row_zero[src_row]};
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [AW_BF_W-1:0] rounded;

      aw_fp_mul #(
          .SPLIT(1)
      ) u_mul (
          .clk    (clk),
          .a      (norm_word_s1[lane*AW_FP_W+:AW_FP_W]),
          .b      (norm_scale_s1),
          .product(norm_scaled[lane*AW_FP_W+:AW_FP_W])
      );

      aw_fp_to_bf16 u_round (
          .value (norm_scaled[lane*AW_FP_W+:AW_FP_W]),
          .result(rounded)
      );

      always @(*) begin
        norm_beat[lane*AW_BF_W+:AW_BF_W] = norm_zero_q[NORM_DEPTH] ? {AW_BF_W{1'b0}} : rounded;
      end
    end
  endgenerate

  // ---- Zero results, log-sum-exp beat ----
  wire norm_push = norm_valid_q[NORM_DEPTH];
  wire lse_push = mode_norm && (pushed_q == RESULT_WORDS) && (inflight_q == {INFLIGHT_W{1'b0}}) && lse_done_q &&
                  fifo_room;
  wire zero_push = mode_zero && (pushed_q < RESULT_BEATS) && fifo_room;

  assign fifo_push = norm_push || lse_push || zero_push;

  always @(*) begin
    if (norm_push) begin
      fifo_push_data = norm_beat;
    end else if (lse_push) begin
      fifo_push_data = lse_q;
    end else if (pushed_q == RESULT_WORDS) begin
      fifo_push_data = {AW_ROWS{AW_FP_NEG_INF}};
    end else begin
      fifo_push_data = {AW_DATA_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q    <= {COUNT_W{1'b0}};
      pushed_q   <= {COUNT_W{1'b0}};
      inflight_q <= {INFLIGHT_W{1'b0}};
    end else begin
      if (ticket_take) begin
        taken_q  <= {COUNT_W{1'b0}};
        pushed_q <= {COUNT_W{1'b0}};
      end else begin
        if (word_take) begin
          taken_q <= taken_q + 1'b1;
        end
        if (fifo_push) begin
          pushed_q <= pushed_q + 1'b1;
        end
      end
      inflight_q <= inflight_q + {{(INFLIGHT_W - 1) {1'b0}}, word_take && mode_norm} -
          {{(INFLIGHT_W - 1) {1'b0}}, norm_push};
    end
  end

  wire                  res_wd_valid;
  wire                  res_wd_ready;
  wire [ AW_DATA_W-1:0] res_wd_data;

  // ---- Result FIFO ----
  // Built as four slices that move together, because synthesis builds no
  // single flop memory over 4,096 bits. Slice 0 gives valid and count.
  wire [RES_SLICES-1:0] slice_push_ready;

  assign fifo_push_ready = &slice_push_ready;

  aw_lib_fifo #(
      .WIDTH(RES_SLICE_W),
      .DEPTH(RES_FIFO_DEPTH)
  ) u_result_fifo_0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push),
      .push_ready(slice_push_ready[0]),
      .push_data (fifo_push_data[RES_SLICE_W-1:0]),
      .pop_valid (res_wd_valid),
      .pop_ready (res_wd_ready),
      .pop_data  (res_wd_data[RES_SLICE_W-1:0]),
      .count     (fifo_count)
  );

  genvar slice;
  generate
    for (slice = 1; slice < RES_SLICES; slice = slice + 1) begin : g_result_slice
      // verilator lint_off UNUSEDSIGNAL
      wire                     slice_pop_valid;
      wire [RES_FIFO_ADDR_W:0] slice_count;
      // verilator lint_on UNUSEDSIGNAL

      aw_lib_fifo #(
          .WIDTH(RES_SLICE_W),
          .DEPTH(RES_FIFO_DEPTH)
      ) u_result_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(fifo_push),
          .push_ready(slice_push_ready[slice]),
          .push_data (fifo_push_data[slice*RES_SLICE_W+:RES_SLICE_W]),
          .pop_valid (slice_pop_valid),
          .pop_ready (res_wd_ready),
          .pop_data  (res_wd_data[slice*RES_SLICE_W+:RES_SLICE_W]),
          .count     (slice_count)
      );
    end
  endgenerate

  // ==========================================================================
  // Result bursts
  // ==========================================================================
  // A burst is requested only once all of its beats are in the FIFO or in
  // the multipliers, which cannot stall. Beats still to come from the PV
  // stream are not counted, because a burst waiting on them would hold the
  // write channel.
  reg [AW_ADDR_W-1:0] burst_addr_q;
  reg [COUNT_W-1:0] assigned_q;

  wire [COUNT_W-1:0] beats_left = RESULT_BEATS - assigned_q;
  wire [COUNT_W-1:0] lines_to_boundary = BOUNDARY_LINES -
      {1'b0, burst_addr_q[BOUNDARY_LSB-1:AW_BEAT_SHIFT]};
  wire [COUNT_W-1:0] burst_cap = (beats_left < BURST_MAX) ? beats_left : BURST_MAX;
  wire [COUNT_W-1:0] burst_beats = (lines_to_boundary < burst_cap) ? lines_to_boundary : burst_cap;
  wire [COUNT_W-1:0] beats_ready = pushed_q - assigned_q + {{(COUNT_W - INFLIGHT_W) {1'b0}}, inflight_q};
  wire writes_results = mode_norm || mode_zero;
  wire burst_request = writes_results && (beats_left != {COUNT_W{1'b0}}) && (beats_ready >= burst_beats);

  // A burst ends at the latest on a 4 KiB boundary, so only the line field
  // adds the beats, and its carry selects the incremented page number.
  wire [BOUNDARY_LSB-AW_BEAT_SHIFT:0] line_next = {1'b0, burst_addr_q[BOUNDARY_LSB-1:AW_BEAT_SHIFT]} +
      burst_beats;
  wire [AW_ADDR_W-BOUNDARY_LSB-1:0] page_next = burst_addr_q[AW_ADDR_W-1:BOUNDARY_LSB] + 1'b1;
  wire [AW_ADDR_W-1:0] burst_next = {
    line_next[BOUNDARY_LSB-AW_BEAT_SHIFT] ? page_next : burst_addr_q[AW_ADDR_W-1:BOUNDARY_LSB],
    line_next[BOUNDARY_LSB-AW_BEAT_SHIFT-1:0],
    {AW_BEAT_SHIFT{1'b0}}
  };

  // ==========================================================================
  // Completion
  // ==========================================================================
  // One ticket waits for its record response at a time. A later record is
  // held until then, so records complete in ticket order even when one of
  // them has to be written again.
  reg done_wait_q;
  reg rewrite_q;
  reg result_err_q;
  reg [AW_CTX_W-1:0] done_ctx_q;
  reg [AW_ADDR_W-1:0] done_line_q;
  reg [REC_LANE_W-1:0] done_lane_q;
  reg [AW_REC_W-1:0] done_record_q;

  reg rec_done_q;
  reg [AW_CTX_W-1:0] rec_done_ctx_q;
  reg rec_done_err_q;
  reg rec_done_rewritten_q;

  wire                 stream_done = writes_results ? (assigned_q == RESULT_BEATS) :
                                     mode_drop ? (taken_q == RESULT_WORDS) : 1'b1;
  wire record_request = ticket_q && !burst_request && stream_done && !done_wait_q;

  wire res_aw_valid = rewrite_q || burst_request || record_request;
  wire res_aw_ready;
  wire [KIND_W-1:0] res_aw_kind = rewrite_q ? KIND_REWRITE : burst_request ? KIND_RESULT : KIND_RECORD;
  wire [AW_ADDR_W-1:0] record_line = {
    ticket_rec_addr_q[AW_ADDR_W-1:AW_BEAT_SHIFT], {AW_BEAT_SHIFT{1'b0}}
  };
  wire [AW_ADDR_W-1:0] res_aw_addr = rewrite_q     ? done_line_q :
                                     burst_request ? burst_addr_q : record_line;
  wire [AW_BEATS_W-1:0] res_aw_beats = (rewrite_q || !burst_request) ? {{(AW_BEATS_W - 1) {1'b0}}, 1'b1} :
                                                                       burst_beats[AW_BEATS_W-1:0];
  wire res_aw_fire = res_aw_valid && res_aw_ready;
  wire burst_fire = res_aw_fire && !rewrite_q && burst_request;
  wire rewrite_fire = res_aw_fire && rewrite_q;

  assign record_fire = res_aw_fire && !rewrite_q && !burst_request;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assigned_q <= {COUNT_W{1'b0}};
    end else if (ticket_take) begin
      assigned_q <= {COUNT_W{1'b0}};
    end else if (burst_fire) begin
      assigned_q <= assigned_q + burst_beats;
    end
  end

  always @(posedge clk) begin
    if (ticket_take) begin
      burst_addr_q <= csr_tkt_out_addr;
    end else if (burst_fire) begin
      burst_addr_q <= burst_next;
    end
    if (record_fire) begin
      done_ctx_q    <= ticket_ctx_q;
      done_line_q   <= record_line;
      done_lane_q   <= ticket_rec_addr_q[AW_BEAT_SHIFT-1:REC_LANE_LSB];
      done_record_q <= ticket_record_q;
    end
  end

  // ---- Responses on the result ID ----
  wire              res_b_valid;
  wire [KIND_W-1:0] res_b_kind;
  wire              res_b_err;

  wire              b_result = res_b_valid && (res_b_kind == KIND_RESULT);
  wire              b_record = res_b_valid && (res_b_kind == KIND_RECORD);
  wire              b_rewrite = res_b_valid && (res_b_kind == KIND_REWRITE);
  wire              record_final = (b_record && !result_err_q) || b_rewrite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q          <= 1'b0;
      rewrite_q            <= 1'b0;
      result_err_q         <= 1'b0;
      rec_done_q           <= 1'b0;
      rec_done_err_q       <= 1'b0;
      rec_done_rewritten_q <= 1'b0;
    end else begin
      if (record_fire) begin
        done_wait_q <= 1'b1;
      end else if (record_final) begin
        done_wait_q <= 1'b0;
      end

      if (b_record && result_err_q) begin
        rewrite_q <= 1'b1;
      end else if (rewrite_fire) begin
        rewrite_q <= 1'b0;
      end

      // Result responses of the next ticket can arrive before a rewrite's
      // response, so the error flag is taken and cleared at the record.
      if (b_result && res_b_err) begin
        result_err_q <= 1'b1;
      end else if (b_record) begin
        result_err_q <= 1'b0;
      end

      rec_done_q           <= record_final;
      rec_done_err_q       <= res_b_err;
      rec_done_rewritten_q <= b_rewrite;
    end
  end

  always @(posedge clk) begin
    rec_done_ctx_q <= done_ctx_q;
  end

  assign out_rec_done           = rec_done_q;
  assign out_rec_done_ctx       = rec_done_ctx_q;
  assign out_rec_done_err       = rec_done_err_q;
  assign out_rec_done_rewritten = rec_done_rewritten_q;

  // ==========================================================================
  // Write channels
  // ==========================================================================
  aw_out_wr u_wr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .res_aw_valid          (res_aw_valid),
      .res_aw_ready          (res_aw_ready),
      .res_aw_kind           (res_aw_kind),
      .res_aw_addr           (res_aw_addr),
      .res_aw_beats          (res_aw_beats),
      .res_wd_valid          (res_wd_valid),
      .res_wd_ready          (res_wd_ready),
      .res_wd_data           (res_wd_data),
      .rec_data              (done_record_q),
      .rec_lane              (done_lane_q),
      .res_b_valid           (res_b_valid),
      .res_b_kind            (res_b_kind),
      .res_b_err             (res_b_err),
      .append_wr_valid       (append_wr_valid),
      .out_append_wr_ready   (out_append_wr_ready),
      .append_wr_addr        (append_wr_addr),
      .append_wr_beats       (append_wr_beats),
      .append_wd_valid       (append_wd_valid),
      .out_append_wd_ready   (out_append_wd_ready),
      .append_wd_data        (append_wd_data),
      .append_wd_strb        (append_wd_strb),
      .out_append_bresp_valid(out_append_bresp_valid),
      .out_append_bresp_err  (out_append_bresp_err)
  );

endmodule
