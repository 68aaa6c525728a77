// ============================================================================
// aw_append.v : new-token append into the tail page
// ============================================================================

module aw_append #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_desc,
    append_rd_valid,
    fetch_rd_ready,
    append_rd_addr,
    append_rd_beats,
    append_rd_ctx,
    append_rd_urgent,
    append_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_last,
    fetch_rd_ctx,
    fetch_rd_user,
    fetch_rd_beat,
    ptw_tail_valid,
    ptw_tail_ctx,
    ptw_tail_idx,
    ptw_tail_addr,
    ptw_tail_kscale,
    ptw_tail_vscale,
    mask_setup_done,
    sched_q_done,
    sched_abort,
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
    out_append_bresp_err,
    append_ok,
    append_fail,
    append_src_done,
    append_err_valid,
    append_err_ctx,
    append_err_code,
    append_err_rank,
    append_ctx_busy,
    append_sat_count
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire csr_start_valid;
  input wire [AW_CTX_W-1:0] csr_start_ctx;
  input wire csr_start_urgent;
  input wire [AW_DATA_W-1:0] csr_start_desc;
  output wire append_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] append_rd_addr;
  output wire [AW_BEATS_W-1:0] append_rd_beats;
  output wire [AW_CTX_W-1:0] append_rd_ctx;
  output wire append_rd_urgent;
  output wire [AW_USER_W-1:0] append_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  input wire ptw_tail_valid;
  input wire [AW_CTX_W-1:0] ptw_tail_ctx;
  input wire [AW_IDX_W-1:0] ptw_tail_idx;
  input wire [AW_ADDR_W-1:0] ptw_tail_addr;
  input wire [AW_FP_W-1:0] ptw_tail_kscale;
  input wire [AW_FP_W-1:0] ptw_tail_vscale;
  input wire [AW_CTX_NUM-1:0] mask_setup_done;
  input wire [AW_CTX_NUM-1:0] sched_q_done;
  input wire [AW_CTX_NUM-1:0] sched_abort;
  output wire append_wr_valid;
  input wire out_append_wr_ready;
  output wire [AW_CTX_W-1:0] append_wr_ctx;
  output wire [AW_ADDR_W-1:0] append_wr_addr;
  output wire [AW_BEATS_W-1:0] append_wr_beats;
  output wire append_wd_valid;
  input wire out_append_wd_ready;
  output wire [AW_DATA_W-1:0] append_wd_data;
  output wire [AW_STRB_W-1:0] append_wd_strb;
  output wire append_wd_last;
  input wire out_append_bresp_valid;
  input wire out_append_bresp_err;
  output wire [AW_CTX_NUM-1:0] append_ok;
  output wire [AW_CTX_NUM-1:0] append_fail;
  output wire [AW_CTX_NUM-1:0] append_src_done;
  output wire append_err_valid;
  output wire [AW_CTX_W-1:0] append_err_ctx;
  output wire [AW_STATUS_W-1:0] append_err_code;
  output wire [AW_RANK_W-1:0] append_err_rank;
  output wire [AW_CTX_NUM-1:0] append_ctx_busy;
  output wire [AW_CTX_NUM*AW_SAT_W-1:0] append_sat_count;

  // ---- Source and counter widths ----
  localparam SRC_BEAT_W = 3;
  localparam SRC_COUNT_W = 4;
  localparam PARTS_W = 2;
  localparam WR_COUNT_W = 2;
  localparam WD_DEPTH = 4;
  localparam WD_COUNT_W = 3;
  localparam [WD_COUNT_W:0] WD_ROOM = WD_DEPTH - 1;
  localparam BUF_ADDR_W = AW_CTX_W + SRC_BEAT_W + 1;
  localparam BUF_DEPTH = 1 << BUF_ADDR_W;
  localparam QUANT_BEAT_W = 2;

  // ---- 4 KiB boundary ----
  localparam BOUNDARY_SHIFT = 12;
  localparam LINE_W = BOUNDARY_SHIFT - AW_BEAT_SHIFT;
  localparam [LINE_W-1:0] SPLIT_LINE = (1 << LINE_W) - AW_APSRC_BEATS;

  // ---- Variant shape ----
  localparam EIGHT_BIT = (VARIANT != AW_VARIANT_B16);
  localparam [AW_BEATS_W-1:0] ROW_BEATS = EIGHT_BIT ? 2 : 4;
  localparam [SRC_COUNT_W-1:0] SRC_BEATS = AW_APSRC_BEATS;
  localparam [SRC_COUNT_W-1:0] WR_BEATS = EIGHT_BIT ? 4 : 8;
  localparam [AW_ADDR_W-1:0] V_OFFSET = EIGHT_BIT ? AW_HALF_BEATS_I8 * AW_BEAT_BYTES : AW_HALF_BEATS_B16 * AW_BEAT_BYTES;
  localparam ROW_SHIFT = EIGHT_BIT ? 7 : 8;

  // RAM half that the write engine reads
  localparam [0:0] ROW_AREA = EIGHT_BIT ? 1'b1 : 1'b0;

  // ---- Context states ----
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_READ = 3'd1;
  localparam [ST_W-1:0] ST_WAIT = 3'd2;
  localparam [ST_W-1:0] ST_QUEUED = 3'd3;
  localparam [ST_W-1:0] ST_WRITE = 3'd4;
  localparam [ST_W-1:0] ST_OK = 3'd5;
  localparam [ST_W-1:0] ST_FAIL = 3'd6;

  localparam [AW_RANK_W-1:0] RANK_APPSRC = {AW_PH_APPSRC, {(AW_IDX_W + AW_STEP_W) {1'b0}}};

  integer pi;
  integer qi;
  integer ui;
  integer ri;
  integer ei;
  integer si;
  integer fi;
  integer li;

  // ---- Run enable ----
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ==========================================================================
  // ---- Context table ----
  // ==========================================================================
  reg [ST_W-1:0] state_q[0:AW_CTX_NUM-1];
  reg [AW_CTX_NUM-1:0] urgent_q;
  reg [AW_CTX_NUM-1:0] src_done_q;
  reg [AW_CTX_NUM-1:0] src_err_q;
  reg [AW_CTX_NUM-1:0] tail_seen_q;
  reg [AW_CTX_NUM-1:0] err_src_pend_q;
  reg [AW_CTX_NUM-1:0] err_wr_pend_q;
  reg [PARTS_W-1:0] parts_left_q[0:AW_CTX_NUM-1];
  reg [PARTS_W-1:0] parts_out_q[0:AW_CTX_NUM-1];
  reg [SRC_COUNT_W-1:0] beats_got_q[0:AW_CTX_NUM-1];
  reg [AW_ADDR_W-1:0] part_addr_q[0:AW_CTX_NUM-1];
  reg [SRC_COUNT_W-1:0] part_beats_q[0:AW_CTX_NUM-1];
  reg [SRC_BEAT_W-1:0] part_start_q[0:AW_CTX_NUM-1];
  reg [AW_TOKEN_W-1:0] token_q[0:AW_CTX_NUM-1];
  reg [AW_ADDR_W-1:0] tail_addr_q[0:AW_CTX_NUM-1];
  reg [AW_IDX_W-1:0] tail_idx_q[0:AW_CTX_NUM-1];

  // ---- Start fields ----
  wire start_append = csr_start_desc[AW_DESC_APPEND_BIT];
  wire [AW_ADDR_W-1:0] start_src = csr_start_desc[AW_DESC_APADDR_LSB+:AW_ADDR_W];
  wire [AW_TOKEN_W-1:0] start_len_low = csr_start_desc[AW_DESC_LEN_LSB+:AW_TOKEN_W];
  wire [AW_TOKEN_W-1:0] start_token = start_len_low - 1'b1;

  // The source is split where it meets a 4 KiB boundary.
  wire [LINE_W-1:0] start_line = start_src[BOUNDARY_SHIFT-1:AW_BEAT_SHIFT];
  wire start_split = (start_line > SPLIT_LINE);
  wire [SRC_COUNT_W-1:0] start_first = start_split ? ({SRC_COUNT_W{1'b0}} - start_line[SRC_COUNT_W-1:0]) : SRC_BEATS;

  // ==========================================================================
  // ---- Source read ----
  // ==========================================================================
  reg rd_valid_q;
  reg [AW_ADDR_W-1:0] rd_addr_q;
  reg [AW_BEATS_W-1:0] rd_beats_q;
  reg [AW_CTX_W-1:0] rd_ctx_q;
  reg rd_urgent_q;
  reg [SRC_BEAT_W-1:0] rd_start_q;

  reg [AW_CTX_NUM-1:0] part_want;
  reg [AW_CTX_W-1:0] part_ctx;

  always @(*) begin
    part_ctx = {AW_CTX_W{1'b0}};
    for (pi = AW_CTX_NUM - 1; pi >= 0; pi = pi - 1) begin
      part_want[pi] = (parts_left_q[pi] != 2'd0);
      if (part_want[pi]) begin
        part_ctx = pi[AW_CTX_W-1:0];
      end
    end
  end

  wire part_load = run_q && !rd_valid_q && (|part_want);
  wire rd_fire = rd_valid_q && fetch_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (part_load) begin
      rd_valid_q <= 1'b1;
    end else if (fetch_rd_ready) begin
      rd_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (part_load) begin
      rd_addr_q   <= part_addr_q[part_ctx];
      rd_beats_q  <= {1'b0, part_beats_q[part_ctx]};
      rd_ctx_q    <= part_ctx;
      rd_urgent_q <= urgent_q[part_ctx];
      rd_start_q  <= part_start_q[part_ctx];
    end
  end

  assign append_rd_valid  = rd_valid_q;
  assign append_rd_addr   = rd_addr_q;
  assign append_rd_beats  = rd_beats_q;
  assign append_rd_ctx    = rd_ctx_q;
  assign append_rd_urgent = rd_urgent_q;
  assign append_rd_user   = {{(AW_USER_W - SRC_BEAT_W) {1'b0}}, rd_start_q};

  // ---- Returned beats ----
  wire beat_in = fetch_rd_valid;
  wire [SRC_BEAT_W-1:0] beat_line = fetch_rd_user[SRC_BEAT_W-1:0] + fetch_rd_beat[SRC_BEAT_W-1:0];
  wire [BUF_ADDR_W-1:0] beat_addr = {1'b0, fetch_rd_ctx, beat_line};

  // ==========================================================================
  // ---- Source buffer ----
  // ==========================================================================
  // One 64-word RAM holds the four sources in its lower half (word
  // {0, ctx, beat}) and, in the 8-bit variants, their quantized rows in the
  // upper half (word {1, ctx, 0, beat}). Returned beats take the port first,
  // then the write engine's reads, then the quantizer's writes and reads.
  reg eng_active_q;
  reg [AW_CTX_W-1:0] eng_ctx_q;
  reg [SRC_COUNT_W-1:0] eng_rd_q;
  reg [WR_COUNT_W-1:0] eng_wr_q;
  reg [SRC_COUNT_W-1:0] eng_wd_q;
  reg buf_rd_pend_q;
  reg buf_rd_last_q;

  reg quant_active_q;
  reg [AW_CTX_W-1:0] quant_ctx_q;
  reg [SRC_COUNT_W-1:0] quant_rd_count_q;
  reg [QUANT_BEAT_W-1:0] quant_wr_count_q;
  reg quant_rd_pend_q;

  wire [WD_COUNT_W-1:0] wd_count;
  wire wd_push_ready;
  wire wd_pop_valid;
  wire [AW_DATA_W:0] wd_pop_data;
  wire [AW_DATA_W-1:0] buf_rdata;

  wire quant_src_ready;
  wire quant_out_valid;
  wire [AW_DATA_W-1:0] quant_out_data;

  // Four entries let the rows read one beat a cycle, since room is judged
  // without the pop of the same cycle.
  wire read_room = (({1'b0, wd_count} + {{WD_COUNT_W{1'b0}}, buf_rd_pend_q}) < WD_ROOM);
  wire buf_rd = eng_active_q && !beat_in && (eng_rd_q != WR_BEATS) && read_room;
  wire buf_rd_last = (eng_rd_q == ROW_BEATS[SRC_COUNT_W-1:0] - 1'b1) || (eng_rd_q == WR_BEATS - 1'b1);
  wire [BUF_ADDR_W-1:0] buf_rd_addr = {ROW_AREA, eng_ctx_q, eng_rd_q[SRC_BEAT_W-1:0]};

  // ---- Quantizer port use ----
  wire quant_wr = quant_out_valid && !beat_in && !buf_rd;
  wire quant_rd = quant_active_q && (quant_rd_count_q != SRC_BEATS) && quant_src_ready && !beat_in && !buf_rd &&
      !quant_wr;
  wire [BUF_ADDR_W-1:0] quant_wr_addr = {1'b1, quant_ctx_q, 1'b0, quant_wr_count_q};
  wire [BUF_ADDR_W-1:0] quant_rd_addr = {1'b0, quant_ctx_q, quant_rd_count_q[SRC_BEAT_W-1:0]};

  wire buf_we = beat_in || quant_wr;
  wire [BUF_ADDR_W-1:0] buf_addr = beat_in ? beat_addr : buf_rd ? buf_rd_addr : quant_wr ? quant_wr_addr : quant_rd_addr;
  wire [AW_DATA_W-1:0] buf_wdata = (EIGHT_BIT && !beat_in) ? quant_out_data : fetch_rd_data;

  aw_lib_ram_sp #(
      .WIDTH(AW_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_source (
      .clk  (clk),
      .en   (buf_we || buf_rd || quant_rd),
      .we   (buf_we),
      .addr (buf_addr),
      .wdata(buf_wdata),
      .rdata(buf_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_pend_q <= 1'b0;
      buf_rd_last_q <= 1'b0;
    end else begin
      buf_rd_pend_q <= buf_rd;
      if (buf_rd) begin
        buf_rd_last_q <= buf_rd_last;
      end
    end
  end

  // ---- Write data queue ----
  // A row's data is offered only after its address has been taken, so the
  // write arbiter never sees data ahead of its burst.
  wire [SRC_COUNT_W-1:0] wd_allowed = (eng_wr_q == 2'd0) ? {SRC_COUNT_W{1'b0}} :
      (eng_wr_q == 2'd1) ? ROW_BEATS[SRC_COUNT_W-1:0] : WR_BEATS;
  wire wd_open = eng_active_q && (eng_wd_q < wd_allowed);

  aw_lib_fifo #(
      .WIDTH(AW_DATA_W + 1),
      .DEPTH(WD_DEPTH)
  ) u_write_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(buf_rd_pend_q),
      .push_ready(wd_push_ready),
      .push_data ({buf_rd_last_q, buf_rdata}),
      .pop_valid (wd_pop_valid),
      .pop_ready (out_append_wd_ready && wd_open),
      .pop_data  (wd_pop_data),
      .count     (wd_count)
  );

  wire wd_fire = wd_pop_valid && wd_open && out_append_wd_ready;

  assign append_wd_valid = wd_pop_valid && wd_open;
  assign append_wd_data  = wd_pop_data[AW_DATA_W-1:0];
  assign append_wd_strb  = {AW_STRB_W{1'b1}};
  assign append_wd_last  = wd_pop_data[AW_DATA_W];

  // ==========================================================================
  // ---- Write engine ----
  // ==========================================================================
  // ---- Write conditions ----
  // 8-bit rows must also have been quantized for the current tail.
  reg [AW_CTX_NUM-1:0] quant_done_q;
  reg [AW_CTX_NUM-1:0] ready_to_write;

  always @(*) begin
    for (ri = 0; ri < AW_CTX_NUM; ri = ri + 1) begin
      ready_to_write[ri] = tail_seen_q[ri] && mask_setup_done[ri] && sched_q_done[ri] &&
          (quant_done_q[ri] || !EIGHT_BIT);
    end
  end

  reg [AW_CTX_NUM-1:0] queued;
  reg [  AW_CTX_W-1:0] queued_ctx;

  always @(*) begin
    queued_ctx = {AW_CTX_W{1'b0}};
    for (qi = AW_CTX_NUM - 1; qi >= 0; qi = qi - 1) begin
      queued[qi] = ((state_q[qi] == ST_QUEUED) || ((state_q[qi] == ST_WAIT) && ready_to_write[qi])) &&
          !sched_abort[qi];
      if (queued[qi]) begin
        queued_ctx = qi[AW_CTX_W-1:0];
      end
    end
  end

  wire resp_push_ready;
  wire eng_start = !eng_active_q && (|queued) && resp_push_ready;
  wire eng_end = eng_active_q && (eng_wr_q == 2'd2) && (eng_wd_q == WR_BEATS);

  // ---- Row addresses ----
  wire [AW_ADDR_W-1:0] row_offset = {
    {(AW_ADDR_W - AW_TOKEN_W - ROW_SHIFT) {1'b0}}, token_q[queued_ctx], {ROW_SHIFT{1'b0}}
  };
  wire [AW_ADDR_W-1:0] k_row_addr = tail_addr_q[queued_ctx] + row_offset;

  reg wr_valid_q;
  reg [AW_ADDR_W-1:0] wr_addr_q;
  reg [AW_ADDR_W-1:0] wr_next_addr_q;
  wire wr_fire = wr_valid_q && out_append_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_active_q <= 1'b0;
      eng_ctx_q    <= {AW_CTX_W{1'b0}};
      eng_rd_q     <= {SRC_COUNT_W{1'b0}};
      eng_wr_q     <= {WR_COUNT_W{1'b0}};
      eng_wd_q     <= {SRC_COUNT_W{1'b0}};
      wr_valid_q   <= 1'b0;
    end else begin
      if (eng_start) begin
        eng_active_q <= 1'b1;
        eng_ctx_q    <= queued_ctx;
        eng_rd_q     <= {SRC_COUNT_W{1'b0}};
        eng_wr_q     <= {WR_COUNT_W{1'b0}};
        eng_wd_q     <= {SRC_COUNT_W{1'b0}};
        wr_valid_q   <= 1'b1;
      end else begin
        if (buf_rd) begin
          eng_rd_q <= eng_rd_q + 1'b1;
        end
        if (wr_fire) begin
          eng_wr_q   <= eng_wr_q + 1'b1;
          wr_valid_q <= (eng_wr_q == 2'd0);
        end
        if (wd_fire) begin
          eng_wd_q <= eng_wd_q + 1'b1;
        end
        if (eng_end) begin
          eng_active_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (eng_start) begin
      wr_addr_q      <= k_row_addr;
      wr_next_addr_q <= k_row_addr + V_OFFSET;
    end else if (wr_fire) begin
      wr_addr_q <= wr_next_addr_q;
    end
  end

  assign append_wr_valid = wr_valid_q;
  assign append_wr_ctx   = eng_ctx_q;
  assign append_wr_addr  = wr_addr_q;
  assign append_wr_beats = ROW_BEATS;

  // ==========================================================================
  // ---- 8-bit quantizer ----
  // ==========================================================================
  // A context is quantized once its source is complete and the reciprocals
  // of its tail page's scales are ready, ahead of the other write
  // conditions. A new start or tail for the context being quantized drops
  // the run, and either one clears the context's done flag.
  wire [AW_CTX_NUM-1:0] quant_scale_ready;
  wire quant_run_done;
  wire [AW_SAT_W-1:0] quant_run_sat;

  reg [AW_CTX_NUM-1:0] renewed;
  reg [AW_CTX_NUM-1:0] quant_want;
  reg [AW_CTX_W-1:0] quant_pick_ctx;

  always @(*) begin
    quant_pick_ctx = {AW_CTX_W{1'b0}};
    for (ui = AW_CTX_NUM - 1; ui >= 0; ui = ui - 1) begin
      renewed[ui] = (csr_start_valid && (csr_start_ctx == ui[AW_CTX_W-1:0])) ||
          (ptw_tail_valid && (ptw_tail_ctx == ui[AW_CTX_W-1:0]));
      quant_want[ui] = (state_q[ui] == ST_WAIT) && quant_scale_ready[ui] && !quant_done_q[ui] && !renewed[ui];
      if (quant_want[ui]) begin
        quant_pick_ctx = ui[AW_CTX_W-1:0];
      end
    end
  end

  wire quant_pick = EIGHT_BIT && run_q && !quant_active_q && (|quant_want);
  wire quant_abort = quant_active_q && renewed[quant_ctx_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_active_q   <= 1'b0;
      quant_ctx_q      <= {AW_CTX_W{1'b0}};
      quant_rd_count_q <= {SRC_COUNT_W{1'b0}};
      quant_wr_count_q <= {QUANT_BEAT_W{1'b0}};
      quant_rd_pend_q  <= 1'b0;
    end else begin
      quant_rd_pend_q <= quant_rd && !quant_abort;
      if (quant_pick) begin
        quant_active_q   <= 1'b1;
        quant_ctx_q      <= quant_pick_ctx;
        quant_rd_count_q <= {SRC_COUNT_W{1'b0}};
        quant_wr_count_q <= {QUANT_BEAT_W{1'b0}};
      end else begin
        if (quant_abort || quant_run_done) begin
          quant_active_q <= 1'b0;
        end
        if (quant_rd) begin
          quant_rd_count_q <= quant_rd_count_q + 1'b1;
        end
        if (quant_wr) begin
          quant_wr_count_q <= quant_wr_count_q + 1'b1;
        end
      end
    end
  end

  generate
    if (EIGHT_BIT) begin : g_quant
      aw_append_quant #(
          .VARIANT(VARIANT)
      ) u_quant (
          .clk            (clk),
          .rst_n          (rst_n),
          .csr_start_valid(csr_start_valid),
          .csr_start_ctx  (csr_start_ctx),
          .ptw_tail_valid (ptw_tail_valid),
          .ptw_tail_ctx   (ptw_tail_ctx),
          .ptw_tail_kscale(ptw_tail_kscale),
          .ptw_tail_vscale(ptw_tail_vscale),
          .scale_ready    (quant_scale_ready),
          .run_start      (quant_pick),
          .run_ctx        (quant_pick_ctx),
          .run_abort      (quant_abort),
          .src_ready      (quant_src_ready),
          .src_valid      (quant_rd_pend_q),
          .src_data       (buf_rdata),
          .out_valid      (quant_out_valid),
          .out_ready      (quant_wr),
          .out_data       (quant_out_data),
          .run_done       (quant_run_done),
          .run_sat        (quant_run_sat)
      );
    end else begin : g_copy
      assign quant_scale_ready = {AW_CTX_NUM{1'b0}};
      assign quant_src_ready   = 1'b0;
      assign quant_out_valid   = 1'b0;
      assign quant_out_data    = {AW_DATA_W{1'b0}};
      assign quant_run_done    = 1'b0;
      assign quant_run_sat     = {AW_SAT_W{1'b0}};
    end
  endgenerate

  // ---- Quantized rows and saturations ----
  // A context's count is shown from the cycle its writes are started until
  // its next start, so an append that is never written reports 0.
  reg [  AW_SAT_W-1:0] quant_sat_q [0:AW_CTX_NUM-1];
  reg [AW_CTX_NUM-1:0] sat_shown_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_done_q <= {AW_CTX_NUM{1'b0}};
      sat_shown_q  <= {AW_CTX_NUM{1'b0}};
    end else begin
      for (ui = 0; ui < AW_CTX_NUM; ui = ui + 1) begin
        if (quant_run_done && (quant_ctx_q == ui[AW_CTX_W-1:0])) begin
          quant_done_q[ui] <= 1'b1;
        end
        if (renewed[ui]) begin
          quant_done_q[ui] <= 1'b0;
        end
        if (eng_start && (queued_ctx == ui[AW_CTX_W-1:0])) begin
          sat_shown_q[ui] <= 1'b1;
        end
        if (csr_start_valid && (csr_start_ctx == ui[AW_CTX_W-1:0])) begin
          sat_shown_q[ui] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (ui = 0; ui < AW_CTX_NUM; ui = ui + 1) begin
      if (quant_run_done && (quant_ctx_q == ui[AW_CTX_W-1:0])) begin
        quant_sat_q[ui] <= quant_run_sat;
      end
    end
  end

  reg [AW_CTX_NUM*AW_SAT_W-1:0] sat_level;

  always @(*) begin
    for (ui = 0; ui < AW_CTX_NUM; ui = ui + 1) begin
      sat_level[ui*AW_SAT_W+:AW_SAT_W] = (EIGHT_BIT && sat_shown_q[ui]) ? quant_sat_q[ui] : {AW_SAT_W{1'b0}};
    end
  end

  // ---- Response order ----
  wire resp_pop_valid;
  wire [AW_CTX_W-1:0] resp_ctx;
  wire [AW_CTX_W:0] resp_count;
  reg resp_second_q;
  reg resp_err_q;
  wire resp_done = out_append_bresp_valid && resp_second_q;

  aw_lib_fifo #(
      .WIDTH(AW_CTX_W),
      .DEPTH(AW_CTX_NUM)
  ) u_response_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(eng_start),
      .push_ready(resp_push_ready),
      .push_data (queued_ctx),
      .pop_valid (resp_pop_valid),
      .pop_ready (resp_done),
      .pop_data  (resp_ctx),
      .count     (resp_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_second_q <= 1'b0;
      resp_err_q    <= 1'b0;
    end else if (out_append_bresp_valid) begin
      resp_second_q <= !resp_second_q;
      resp_err_q    <= !resp_second_q && out_append_bresp_err;
    end
  end

  wire resp_fail = resp_done && (resp_err_q || out_append_bresp_err);

  // ==========================================================================
  // ---- Context state ----
  // ==========================================================================
  // ---- Error report ----
  reg [AW_CTX_W-1:0] err_ctx;
  reg err_is_src;

  always @(*) begin
    err_ctx    = {AW_CTX_W{1'b0}};
    err_is_src = 1'b0;
    for (ei = AW_CTX_NUM - 1; ei >= 0; ei = ei - 1) begin
      if (err_src_pend_q[ei] || err_wr_pend_q[ei]) begin
        err_ctx    = ei[AW_CTX_W-1:0];
        err_is_src = err_src_pend_q[ei];
      end
    end
  end

  wire err_any = |(err_src_pend_q | err_wr_pend_q);

  reg err_valid_q;
  reg [AW_CTX_W-1:0] err_ctx_q;
  reg [AW_RANK_W-1:0] err_rank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_ctx_q   <= {AW_CTX_W{1'b0}};
      err_rank_q  <= {AW_RANK_W{1'b0}};
    end else begin
      err_valid_q <= err_any;
      if (err_any) begin
        err_ctx_q  <= err_ctx;
        err_rank_q <= err_is_src ? RANK_APPSRC : {AW_PH_PAGE, tail_idx_q[err_ctx], AW_STEP_APPEND};
      end
    end
  end

  assign append_err_valid = err_valid_q;
  assign append_err_ctx   = err_ctx_q;
  assign append_err_code  = AW_ST_BUSERR;
  assign append_err_rank  = err_rank_q;

  // ---- State update ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q       <= {AW_CTX_NUM{1'b0}};
      src_done_q     <= {AW_CTX_NUM{1'b0}};
      src_err_q      <= {AW_CTX_NUM{1'b0}};
      tail_seen_q    <= {AW_CTX_NUM{1'b0}};
      err_src_pend_q <= {AW_CTX_NUM{1'b0}};
      err_wr_pend_q  <= {AW_CTX_NUM{1'b0}};
      for (si = 0; si < AW_CTX_NUM; si = si + 1) begin
        state_q[si]      <= ST_IDLE;
        parts_left_q[si] <= {PARTS_W{1'b0}};
        parts_out_q[si]  <= {PARTS_W{1'b0}};
        beats_got_q[si]  <= {SRC_COUNT_W{1'b0}};
      end
    end else begin
      for (si = 0; si < AW_CTX_NUM; si = si + 1) begin

        // source parts
        if (part_load && (part_ctx == si[AW_CTX_W-1:0])) begin
          parts_left_q[si] <= parts_left_q[si] - 1'b1;
        end
        if (beat_in && (fetch_rd_ctx == si[AW_CTX_W-1:0])) begin
          beats_got_q[si] <= beats_got_q[si] + 1'b1;
          if (fetch_rd_err) begin
            src_err_q[si] <= 1'b1;
          end
        end
        parts_out_q[si] <= parts_out_q[si] + {1'b0, rd_fire && (rd_ctx_q == si[AW_CTX_W-1:0])} -
            {1'b0, beat_in && fetch_rd_last && (fetch_rd_ctx == si[AW_CTX_W-1:0])};

        // tail translated
        if (ptw_tail_valid && (ptw_tail_ctx == si[AW_CTX_W-1:0])) begin
          tail_seen_q[si] <= 1'b1;
        end

        // error reported
        if (err_any && (err_ctx == si[AW_CTX_W-1:0])) begin
          err_src_pend_q[si] <= 1'b0;
          err_wr_pend_q[si]  <= 1'b0;
        end

        case (state_q[si])
          ST_READ: begin
            if (beats_got_q[si] == SRC_BEATS) begin
              if (src_err_q[si]) begin
                state_q[si]        <= ST_FAIL;
                err_src_pend_q[si] <= 1'b1;
              end else if (sched_abort[si]) begin
                state_q[si]    <= ST_FAIL;
                src_done_q[si] <= 1'b1;
              end else begin
                state_q[si]    <= ST_WAIT;
                src_done_q[si] <= 1'b1;
              end
            end
          end
          ST_WAIT: begin
            if (sched_abort[si]) begin
              state_q[si] <= ST_FAIL;
            end else if (eng_start && (queued_ctx == si[AW_CTX_W-1:0])) begin
              state_q[si] <= ST_WRITE;
            end else if (ready_to_write[si]) begin
              state_q[si] <= ST_QUEUED;
            end
          end
          ST_QUEUED: begin
            if (eng_start && (queued_ctx == si[AW_CTX_W-1:0])) begin
              state_q[si] <= ST_WRITE;
            end else if (sched_abort[si]) begin
              state_q[si] <= ST_FAIL;
            end
          end
          ST_WRITE: begin
            if (resp_done && (resp_ctx == si[AW_CTX_W-1:0])) begin
              state_q[si] <= resp_fail ? ST_FAIL : ST_OK;
              if (resp_fail) begin
                err_wr_pend_q[si] <= 1'b1;
              end
            end
          end
          default: begin
          end
        endcase

        // new job
        if (csr_start_valid && (csr_start_ctx == si[AW_CTX_W-1:0])) begin
          urgent_q[si]       <= csr_start_urgent;
          src_err_q[si]      <= 1'b0;
          tail_seen_q[si]    <= 1'b0;
          err_src_pend_q[si] <= 1'b0;
          err_wr_pend_q[si]  <= 1'b0;
          beats_got_q[si]    <= {SRC_COUNT_W{1'b0}};
          if (start_append) begin
            state_q[si]      <= ST_READ;
            src_done_q[si]   <= 1'b0;
            parts_left_q[si] <= start_split ? 2'd2 : 2'd1;
          end else begin
            state_q[si]      <= ST_IDLE;
            src_done_q[si]   <= 1'b1;
            parts_left_q[si] <= 2'd0;
          end
        end
      end
    end
  end

  // ---- Context fields ----
  always @(posedge clk) begin
    for (fi = 0; fi < AW_CTX_NUM; fi = fi + 1) begin
      if (csr_start_valid && (csr_start_ctx == fi[AW_CTX_W-1:0])) begin
        part_addr_q[fi]  <= start_src;
        part_beats_q[fi] <= start_first;
        part_start_q[fi] <= {SRC_BEAT_W{1'b0}};
        token_q[fi]      <= start_token;
      end else if (part_load && (part_ctx == fi[AW_CTX_W-1:0])) begin
        part_addr_q[fi] <= {
          part_addr_q[fi][AW_ADDR_W-1:BOUNDARY_SHIFT] + 1'b1, {BOUNDARY_SHIFT{1'b0}}
        };
        part_beats_q[fi] <= SRC_BEATS - part_beats_q[fi];
        part_start_q[fi] <= part_beats_q[fi][SRC_BEAT_W-1:0];
      end
      if (ptw_tail_valid && (ptw_tail_ctx == fi[AW_CTX_W-1:0])) begin
        tail_addr_q[fi] <= ptw_tail_addr;
        tail_idx_q[fi]  <= ptw_tail_idx;
      end
    end
  end

  // ==========================================================================
  // ---- Context outputs ----
  // ==========================================================================
  reg [AW_CTX_NUM-1:0] ok_level;
  reg [AW_CTX_NUM-1:0] fail_level;
  reg [AW_CTX_NUM-1:0] busy_level;

  always @(*) begin
    for (li = 0; li < AW_CTX_NUM; li = li + 1) begin
      // The second response already counts, so the page's first KV burst
      // can be picked in the cycle it arrives.
      ok_level[li] = (state_q[li] == ST_OK) ||
          ((state_q[li] == ST_WRITE) && resp_done && !resp_fail && (resp_ctx == li[AW_CTX_W-1:0]));
      fail_level[li] = (state_q[li] == ST_FAIL);
      busy_level[li] = !((state_q[li] == ST_IDLE) || (state_q[li] == ST_OK) || (state_q[li] == ST_FAIL)) ||
          (parts_out_q[li] != 2'd0) || (parts_left_q[li] != 2'd0) || err_src_pend_q[li] ||
          err_wr_pend_q[li] || (rd_valid_q && (rd_ctx_q == li[AW_CTX_W-1:0]));
    end
  end

  assign append_ok        = ok_level;
  assign append_fail      = fail_level;
  assign append_src_done  = src_done_q;
  assign append_ctx_busy  = busy_level;
  assign append_sat_count = sat_level;

  // ---- Unused inputs ----
  // Only the 8-bit quantizer reads the scales.
  wire unused_inputs = &{1'b0, ptw_tail_kscale, ptw_tail_vscale, fetch_rd_user[AW_USER_W-1:SRC_BEAT_W],
                         fetch_rd_beat[AW_BEAT_IDX_W-1:SRC_BEAT_W], resp_pop_valid, resp_count, wd_push_ready,
                         quant_rd_pend_q};

endmodule
