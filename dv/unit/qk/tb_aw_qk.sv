// ============================================================================
// tb_aw_qk.sv : Score array scores, tree masks, releases and page period
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_qk #(
    parameter VARIANT = 0
);

  `include "aw_params.vh"

  localparam bit I8 = (VARIANT == AW_VARIANT_I8);
  localparam int K_BEATS = I8 ? 128 : 256;
  localparam int QTR_WORDS = K_BEATS / AW_PARTS;
  localparam int QTR_BIT = I8 ? AW_QTR_BIT_I8 : AW_QTR_BIT_B16;
  localparam int PAGE_PERIOD = 256;
  localparam int PERIOD_PAGES = 12;
  localparam int RANDOM_JOBS = 100;
  localparam int BANKS = AW_SCORE_BANKS;
  localparam int SKIP_PAGES_MIN = 10;
  localparam int DROP_WAIT_MAX = 6;
  localparam int J0_NONE = -64;
  localparam real LOG2E = 1.4426950408889634;

  // Quarter owner states of the buffer model
  localparam int Q_FREE = 0;
  localparam int Q_FILLING = 1;
  localparam int Q_COMPUTING = 2;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // ---- DUT ----
  // ==========================================================================
  // Reset falls before the first clock edge, so every asynchronous reset
  // sees an edge whatever the simulator's start values.
  logic rst_n = 1'b1;
  initial #0.5 rst_n = 1'b0;
  logic sched_slot_valid = 1'b0;
  logic qk_slot_ready;
  logic [AW_SLOT_W-1:0] sched_slot_id;
  logic [AW_CTX_W-1:0] sched_slot_ctx;
  logic sched_slot_first;
  logic sched_slot_last;
  logic [AW_COUNT_W-1:0] sched_slot_count;
  logic [AW_TREE_J0_W-1:0] sched_slot_j0;
  logic sched_slot_block_only;
  logic [AW_FP_W-1:0] sched_slot_scale;
  logic [AW_FP_W-1:0] sched_slot_kscale;
  logic [AW_FP_W-1:0] sched_slot_vscale;
  logic [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_ready = '0;
  logic [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_err = '0;
  logic [AW_CTX_NUM-1:0] sched_ctx_err;
  logic mask_tree_valid = 1'b0;
  logic [AW_CTX_W-1:0] mask_tree_ctx = '0;
  logic [AW_TREE_ROWS_W-1:0] mask_tree_rows = '0;
  logic qk_buf_rd_en;
  logic [AW_SLOT_W-1:0] qk_buf_rd_slot;
  logic [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  logic [AW_DATA_W-1:0] kvbuf_k_rdata;
  logic qk_k_release;
  logic [AW_SLOT_W-1:0] qk_k_release_slot;
  logic [AW_PARTS-1:0] qk_k_release_part;
  logic qk_k_release_drop;
  logic qk_q_rd_en;
  logic [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  logic sched_q_rd_gnt;
  logic sched_q_rd_valid;
  logic [AW_DATA_W-1:0] sched_q_rd_data;
  logic qk_sc_wr_en;
  logic [AW_SCORE_BANK_W-1:0] qk_sc_wr_bank;
  logic [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  logic [AW_ROW_FP_W-1:0] qk_sc_wr_data;
  logic qk_page_valid;
  logic smax_page_ready = 1'b0;
  logic [AW_SCORE_BANK_W-1:0] qk_page_bank;
  logic qk_page_skip;
  logic [AW_SLOT_W-1:0] qk_page_slot;
  logic [AW_CTX_W-1:0] qk_page_ctx;
  logic qk_page_first;
  logic qk_page_last;
  logic [AW_COUNT_W-1:0] qk_page_count;
  logic [AW_FP_W-1:0] qk_page_vscale;
  logic [AW_TREE_ROWS_W-1:0] qk_page_tree_rows;
  logic [AW_TREE_J0_W-1:0] qk_page_j0;
  logic qk_page_block_only;
  logic [AW_ROW_FP_W-1:0] qk_page_max;
  logic smax_bank_free = 1'b0;
  logic [AW_SCORE_BANK_W-1:0] smax_bank_free_id = '0;

  aw_qk #(
      .VARIANT(VARIANT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_slot_valid (sched_slot_valid),
      .qk_slot_ready    (qk_slot_ready),
      .sched_slot_id    (sched_slot_id),
      .sched_slot_ctx   (sched_slot_ctx),
      .sched_slot_first (sched_slot_first),
      .sched_slot_last  (sched_slot_last),
      .sched_slot_count (sched_slot_count),
      .sched_slot_j0    (sched_slot_j0),
      .sched_slot_block_only(sched_slot_block_only),
      .sched_slot_scale (sched_slot_scale),
      .sched_slot_kscale(sched_slot_kscale),
      .sched_slot_vscale(sched_slot_vscale),
      .kvbuf_k_ready    (kvbuf_k_ready),
      .kvbuf_k_err      (kvbuf_k_err),
      .sched_ctx_err    (sched_ctx_err),
      .mask_tree_valid  (mask_tree_valid),
      .mask_tree_ctx    (mask_tree_ctx),
      .mask_tree_rows   (mask_tree_rows),
      .qk_buf_rd_en     (qk_buf_rd_en),
      .qk_buf_rd_slot   (qk_buf_rd_slot),
      .qk_buf_rd_addr   (qk_buf_rd_addr),
      .kvbuf_k_rdata    (kvbuf_k_rdata),
      .qk_k_release     (qk_k_release),
      .qk_k_release_slot(qk_k_release_slot),
      .qk_k_release_part(qk_k_release_part),
      .qk_k_release_drop(qk_k_release_drop),
      .qk_q_rd_en       (qk_q_rd_en),
      .qk_q_rd_addr     (qk_q_rd_addr),
      .sched_q_rd_gnt   (sched_q_rd_gnt),
      .sched_q_rd_valid (sched_q_rd_valid),
      .sched_q_rd_data  (sched_q_rd_data),
      .qk_sc_wr_en      (qk_sc_wr_en),
      .qk_sc_wr_bank    (qk_sc_wr_bank),
      .qk_sc_wr_addr    (qk_sc_wr_addr),
      .qk_sc_wr_data    (qk_sc_wr_data),
      .qk_page_valid    (qk_page_valid),
      .smax_page_ready  (smax_page_ready),
      .qk_page_bank     (qk_page_bank),
      .qk_page_skip     (qk_page_skip),
      .qk_page_slot     (qk_page_slot),
      .qk_page_ctx      (qk_page_ctx),
      .qk_page_first    (qk_page_first),
      .qk_page_last     (qk_page_last),
      .qk_page_count    (qk_page_count),
      .qk_page_vscale   (qk_page_vscale),
      .qk_page_tree_rows(qk_page_tree_rows),
      .qk_page_j0       (qk_page_j0),
      .qk_page_block_only(qk_page_block_only),
      .qk_page_max      (qk_page_max),
      .smax_bank_free   (smax_bank_free),
      .smax_bank_free_id(smax_bank_free_id)
  );

  // ==========================================================================
  // ---- Settings of the current phase ----
  // ==========================================================================
  int grant_pct = 100;
  int take_pct = 100;
  int offer_pct = 100;
  int k0_delay_max = 0;
  int k1_lag_min = 0;
  int k1_lag_max = 0;
  int k1_early_pct = 0;
  int k1_take_pct = 0;
  int k1_take_lag_min = 0;
  int k1_take_lag_max = 0;
  int hold_min = 4;
  int hold_max = 4;
  int error_pct = 0;
  int k1_error_pct = 0;
  int hold_error_pct = 0;
  int wait_error_pct = 0;
  int slow_error_pct = 0;
  int early_k1_pct = 0;
  int wait_k1_pct = 0;
  int job_error_pct = 0;
  int late_error_pct = 0;
  int late_error_max = 0;
  int subnormal_pct = 0;
  int tree_pct = 0;
  int zero_word_pct = 20;
  int block_only_pct = 50;
  int errors = 0;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR: %0d %s", cycle, text);
  endfunction

  // ==========================================================================
  // ---- Q store ----
  // ==========================================================================
  logic [AW_DATA_W-1:0] q_store[AW_CTX_NUM][AW_ROWS*4];

  // Q words return two cycles after their grant, in order
  logic [AW_QSTORE_ADDR_W-1:0] q_addr_d1;
  logic [AW_QSTORE_ADDR_W-1:0] q_addr_d2;
  logic q_take_d1 = 1'b0;
  logic q_take_d2 = 1'b0;

  always @(posedge clk) sched_q_rd_gnt <= rst_n && chance(grant_pct);

  always @(posedge clk) begin
    q_take_d1 <= qk_q_rd_en && sched_q_rd_gnt;
    q_addr_d1 <= qk_q_rd_addr;
    q_take_d2 <= q_take_d1;
    q_addr_d2 <= q_addr_d1;
  end

  assign sched_q_rd_valid = q_take_d2;
  assign sched_q_rd_data  = q_store[q_addr_d2[7:6]][q_addr_d2[5:0]];

  // ==========================================================================
  // ---- K quarter buffers ----
  // ==========================================================================
  // Each slot holds K0 and K1 with an owner state, a planned close cycle and
  // error, the error flag once closed and the drop flag. The stimulus task
  // allocates a slot when both its quarters are free, and the clocked model
  // below closes and releases quarters. Ready and error outputs change in
  // the cycle after the event, as in aw_kvbuf.
  logic [AW_DATA_W-1:0] k_buf[AW_SLOTS][256];
  int qtr_state[AW_SLOTS][AW_PARTS] = '{default: Q_FREE};
  bit qtr_drop[AW_SLOTS][AW_PARTS];
  bit qtr_err_plan[AW_SLOTS][AW_PARTS];
  bit qtr_err[AW_SLOTS][AW_PARTS];
  bit qtr_released[AW_SLOTS][AW_PARTS];
  longint close_at[AW_SLOTS][AW_PARTS];
  int slot_page[AW_SLOTS] = '{default: -1};
  logic [AW_CTX_W-1:0] slot_ctx[AW_SLOTS];
  int slot_gen[AW_SLOTS];
  int slot_err_delay[AW_SLOTS];
  bit drop_allowed[AW_SLOTS];

  // Job error of each context: set at once, at a planned cycle, or after a
  // quarter of its current job closes with an error, within 2 cycles or, for
  // a slow job, within 300 (never for a lone K1 error of the directed run).
  // A late close of a dropped quarter from an earlier job leaves the context
  // alone.
  bit ctx_err[AW_CTX_NUM] = '{default: 1'b0};
  longint ctx_err_at[AW_CTX_NUM] = '{default: -1};
  int ctx_gen[AW_CTX_NUM] = '{default: 0};

  for (genvar c = 0; c < AW_CTX_NUM; c++) begin : g_ctx_err
    assign sched_ctx_err[c] = ctx_err[c];
  end

  function automatic bit slot_free(int slot);
    return (qtr_state[slot][0] == Q_FREE) && (qtr_state[slot][1] == Q_FREE);
  endfunction

  // K reads return AW_KVBUF_RD_LAT (two) cycles after the enable
  logic [AW_SLOT_W-1:0] k_slot_d1;
  logic [AW_BUF_ADDR_W-1:0] k_addr_d1;

  always @(posedge clk) begin
    k_slot_d1     <= qk_buf_rd_slot;
    k_addr_d1     <= qk_buf_rd_addr;
    kvbuf_k_rdata <= k_buf[k_slot_d1][k_addr_d1];
  end

  // ==========================================================================
  // ---- Page records ----
  // ==========================================================================
  typedef struct {
    int slot;
    logic [AW_CTX_W-1:0] ctx;
    bit first;
    bit handed;
    bit skipped;
    bit taken;
    bit finished;
    int reads[AW_PARTS];
    int releases;
    bit [AW_PARTS-1:0] plain_parts;
    bit [AW_PARTS-1:0] drop_parts;
    longint k0_wait_from;
    longint k0_read_at;
    longint k1_read_at;
    bit k1_late;
    bit hold_error;
    bit wait_error;
    bit wait_k1;
    longint take_at;
    int drop_wait;
  } track_t;

  track_t track[int];
  int next_id = 0;
  int check_from = 0;

  // Counts of the cases the random phase must reach
  int early_starts = 0;
  int k1_holds = 0;
  int drops_take = 0;
  int drops_k0_wait = 0;
  int drops_clean_job = 0;
  int drops_k1 = 0;
  int drops_k1_err_wait = 0;
  int drops_job = 0;
  int drops_job_k1 = 0;
  int drops_filling = 0;

  function automatic track_t new_track(int slot, logic [AW_CTX_W-1:0] ctx, bit first);
    track_t record;
    record.slot         = slot;
    record.ctx          = ctx;
    record.first        = first;
    record.handed       = 1'b0;
    record.skipped      = 1'b0;
    record.taken        = 1'b0;
    record.finished     = 1'b0;
    record.reads[0]     = 0;
    record.reads[1]     = 0;
    record.releases     = 0;
    record.plain_parts  = '0;
    record.drop_parts   = '0;
    record.k0_wait_from = -1;
    record.k0_read_at   = -1;
    record.k1_read_at   = -1;
    record.k1_late      = 1'b0;
    record.hold_error   = 1'b0;
    record.wait_error   = 1'b0;
    record.wait_k1      = 1'b0;
    record.take_at      = -1;
    record.drop_wait    = 0;
    return record;
  endfunction

  // ==========================================================================
  // ---- Buffer model and release checks ----
  // ==========================================================================
  int fe_order[$];
  bit q_loaded = 1'b0;
  logic [AW_CTX_W-1:0] q_ctx;
  int loading_id = -1;
  int q_returns = 0;

  task automatic check_read();
    int slot;
    int part;
    int word;
    int id;
    slot = int'(qk_buf_rd_slot);
    part = int'(qk_buf_rd_addr[QTR_BIT]);
    word = int'(qk_buf_rd_addr) % QTR_WORDS;
    id   = slot_page[slot];
    if (qtr_state[slot][part] != Q_COMPUTING)
      fail($sformatf("K read of slot %0d part %0d, which is not computing", slot, part));
    if (qtr_err[slot][part])
      fail($sformatf("K read of slot %0d part %0d, closed with an error", slot, part));
    if ((id < 0) || !track[id].taken) begin
      fail($sformatf("K read of slot %0d, whose page was not taken", slot));
      return;
    end
    if ((fe_order.size() == 0) || (fe_order[0] != id))
      fail($sformatf("K read of slot %0d out of page order", slot));
    if (track[id].reads[part] != word)
      fail($sformatf("K read of slot %0d word %0d out of order", slot, qk_buf_rd_addr));
    if (track[id].drop_parts != '0) fail($sformatf("K read of slot %0d after its drop", slot));
    if ((part == 0) && (word == 0) && (qtr_state[slot][1] != Q_COMPUTING)) early_starts++;
    if ((part == 1) && (word == 0) && (cycle - track[id].k0_read_at > (I8 ? 2 : 1))) k1_holds++;
    track[id].reads[part]++;
    if ((part == 0) && (track[id].reads[0] == QTR_WORDS)) begin
      track[id].k0_read_at = cycle;
      track[id].k1_late = (qtr_state[slot][1] == Q_FILLING);
      // a planned job error while aw_qk holds for K1
      if (track[id].hold_error && track[id].k1_late && (slot_gen[slot] == ctx_gen[slot_ctx[slot]]))
        ctx_err_at[slot_ctx[slot]] = cycle + $urandom_range(40, 1);
    end
    if ((part == 1) && (track[id].reads[1] == QTR_WORDS)) begin
      track[id].k1_read_at = cycle;
      track[id].finished   = 1'b1;
    end
  endtask

  task automatic check_release();
    int slot;
    int id;
    bit any_err;
    slot = int'(qk_k_release_slot);
    id   = slot_page[slot];
    if ((id < 0) || !track[id].taken) begin
      fail($sformatf("K release of slot %0d, whose page was not taken", slot));
      return;
    end
    if (qk_k_release_part == '0) fail($sformatf("K release of slot %0d with no part", slot));
    any_err = qtr_err[slot][0] || qtr_err[slot][1];
    for (int part = 0; part < AW_PARTS; part++) begin
      if (!qk_k_release_part[part]) continue;
      if (qtr_released[slot][part])
        fail($sformatf("K quarter %0d of slot %0d released twice", part, slot));
      qtr_released[slot][part] = 1'b1;
      if (qtr_state[slot][part] == Q_FREE)
        fail($sformatf("K quarter %0d of slot %0d released while free", part, slot));
      if (!qk_k_release_drop) begin
        if (qtr_state[slot][part] != Q_COMPUTING)
          fail($sformatf("plain release of K quarter %0d of slot %0d before it closed", part, slot));
        if (track[id].reads[part] != QTR_WORDS)
          fail($sformatf("plain release of K quarter %0d of slot %0d after %0d reads", part, slot,
                         track[id].reads[part]));
        else if (cycle - ((part == 0) ? track[id].k0_read_at : track[id].k1_read_at) < AW_KVBUF_RD_LAT)
          fail($sformatf("plain release of K quarter %0d of slot %0d ahead of its read data", part,
                         slot));
        qtr_state[slot][part] = Q_FREE;
      end else begin
        if (track[id].reads[part] != 0)
          fail($sformatf("drop release of K quarter %0d of slot %0d after reads", part, slot));
        if (qtr_state[slot][part] == Q_COMPUTING) begin
          qtr_state[slot][part] = Q_FREE;
        end else if (qtr_state[slot][part] == Q_FILLING) begin
          qtr_drop[slot][part] = 1'b1;
          drops_filling++;
        end
      end
    end
    track[id].releases++;
    if (qk_k_release_drop) begin
      track[id].drop_parts |= qk_k_release_part;
      track[id].finished = 1'b1;
      if (!drop_allowed[slot])
        fail($sformatf("drop release of slot %0d with neither a job nor a quarter error", slot));
      if (qk_k_release_part == 2'b11) drops_take++;
      if ((qk_k_release_part == 2'b11) && (cycle - track[id].take_at > 8)) drops_k0_wait++;
      if (qk_k_release_part == 2'b10) drops_k1++;
      if ((qk_k_release_part == 2'b10) && qtr_err[slot][1] && track[id].k1_late)
        drops_k1_err_wait++;
      if (!any_err) drops_job++;
      if (!sched_ctx_err[track[id].ctx]) drops_clean_job++;
      if (!any_err && (qk_k_release_part == 2'b10)) drops_job_k1++;
    end else begin
      track[id].plain_parts |= qk_k_release_part;
    end
  endtask

  // The page in the front end must be dropped within DROP_WAIT_MAX cycles
  // once its drop condition holds while it waits for K0 (after its Q load)
  // or for K1.
  task automatic check_drop_wait();
    int id;
    int slot;
    bit k0_wait;
    bit k1_wait;
    bit drop_k0;
    bit drop_k1;
    if (fe_order.size() == 0) return;
    id = fe_order[0];
    slot = track[id].slot;
    k0_wait = (track[id].reads[0] == 0) && (track[id].k0_wait_from >= 0) &&
        (cycle > track[id].k0_wait_from);
    k1_wait = (track[id].reads[0] == QTR_WORDS) && (track[id].reads[1] == 0);
    drop_k0 = sched_ctx_err[track[id].ctx] || (|kvbuf_k_err[slot*AW_PARTS+:AW_PARTS]);
    drop_k1 = sched_ctx_err[track[id].ctx] || kvbuf_k_err[slot*AW_PARTS+1];
    if ((k0_wait && drop_k0) || (k1_wait && drop_k1)) track[id].drop_wait++;
    else track[id].drop_wait = 0;
    if (track[id].drop_wait > DROP_WAIT_MAX)
      fail($sformatf("page of slot %0d kept waiting for a quarter after its drop condition", slot));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // a drop is allowed once its condition was seen at the ports
      for (int s = 0; s < AW_SLOTS; s++) begin
        if ((slot_page[s] >= 0) &&
            (sched_ctx_err[slot_ctx[s]] || (|kvbuf_k_err[s*AW_PARTS+:AW_PARTS])))
          drop_allowed[s] = 1'b1;
      end

      if (qk_k_release) check_release();
      while ((fe_order.size() != 0) && track[fe_order[0]].finished) void'(fe_order.pop_front());
      if (qk_buf_rd_en) check_read();

      // slot take and Q load, by the reload rule of the specification
      if (sched_slot_valid && qk_slot_ready) begin
        int id;
        bit drop_now;
        id = slot_page[sched_slot_id];
        drop_now = sched_ctx_err[sched_slot_ctx] ||
            (|kvbuf_k_err[sched_slot_id*AW_PARTS+:AW_PARTS]);
        track[id].taken = 1'b1;
        track[id].take_at = cycle;
        track[id].k0_wait_from = cycle;
        // a planned job error or K1 error while aw_qk waits for a late K0
        if (track[id].wait_error || track[id].wait_k1) begin
          close_at[sched_slot_id][0] = cycle + $urandom_range(600, 300);
          close_at[sched_slot_id][1] = close_at[sched_slot_id][0];
        end
        if (track[id].wait_error) ctx_err_at[sched_slot_ctx] = cycle + $urandom_range(200, 80);
        if (track[id].wait_k1) close_at[sched_slot_id][1] = cycle + $urandom_range(200, 80);
        fe_order.push_back(id);
        if (chance(k1_take_pct) && (qtr_state[sched_slot_id][1] == Q_FILLING))
          close_at[sched_slot_id][1] = cycle + $urandom_range(k1_take_lag_max, k1_take_lag_min);
        if (!drop_now && (sched_slot_first || !q_loaded || (sched_slot_ctx != q_ctx))) begin
          q_loaded = 1'b0;
          loading_id = id;
          q_returns = 0;
          track[id].k0_wait_from = -1;
        end
      end
      if (sched_q_rd_valid) begin
        q_returns++;
        if ((q_returns == AW_ROWS * 4) && (loading_id >= 0)) begin
          q_loaded = 1'b1;
          q_ctx = track[loading_id].ctx;
          track[loading_id].k0_wait_from = cycle;
          loading_id = -1;
        end
      end
      while ((fe_order.size() != 0) && track[fe_order[0]].finished) void'(fe_order.pop_front());
      check_drop_wait();

      // closes
      for (int s = 0; s < AW_SLOTS; s++) begin
        for (int p = 0; p < AW_PARTS; p++) begin
          if ((qtr_state[s][p] == Q_FILLING) && (cycle >= close_at[s][p])) begin
            if (qtr_drop[s][p]) begin
              qtr_state[s][p] = Q_FREE;
            end else begin
              qtr_state[s][p] = Q_COMPUTING;
              qtr_err[s][p]   = qtr_err_plan[s][p];
            end
            if (qtr_err_plan[s][p] && (slot_gen[s] == ctx_gen[slot_ctx[s]]) &&
                (slot_err_delay[s] >= 0)) begin
              longint at = cycle + $urandom_range(slot_err_delay[s]);
              if ((ctx_err_at[slot_ctx[s]] < 0) || (ctx_err_at[slot_ctx[s]] > at))
                ctx_err_at[slot_ctx[s]] = at;
            end
          end
        end
      end
      for (int c = 0; c < AW_CTX_NUM; c++) begin
        if ((ctx_err_at[c] >= 0) && (cycle >= ctx_err_at[c])) ctx_err[c] <= 1'b1;
      end
    end

    for (int s = 0; s < AW_SLOTS; s++) begin
      for (int p = 0; p < AW_PARTS; p++) begin
        kvbuf_k_ready[s*AW_PARTS+p] <= (qtr_state[s][p] == Q_COMPUTING);
        kvbuf_k_err[s*AW_PARTS+p]   <= (qtr_state[s][p] == Q_COMPUTING) && qtr_err[s][p];
      end
    end
  end

  // ==========================================================================
  // ---- Reference model ----
  // ==========================================================================
  typedef struct {
    int                    id;
    logic [AW_SLOT_W-1:0]  slot;
    logic [AW_CTX_W-1:0]   ctx;
    bit                    first;
    bit                    last;
    logic [AW_COUNT_W-1:0] count;
    logic [AW_FP_W-1:0]    scale;
    logic [AW_FP_W-1:0]    kscale;
    logic [AW_FP_W-1:0]    vscale;
    bit                    tree;
    int                    j0;
    bit                    block_only;
    bit                    visible[AW_PAGE_TOKENS][AW_ROWS];
    bit                    skip;
    bit                    may_skip;
    real                   score[AW_PAGE_TOKENS][AW_ROWS];
    real                   bound[AW_PAGE_TOKENS][AW_ROWS];
  } page_t;

  page_t entries [$];
  page_t expected[$];

  function automatic real fp32_real(logic [31:0] bits);
    return real'($bitstoshortreal(bits));
  endfunction

  function automatic real bf16_real(logic [15:0] bits);
    return fp32_real({bits, 16'h0000});
  endfunction

  function automatic logic [15:0] random_bf16();
    return {1'($urandom), 8'($urandom_range(130, 120)), 7'($urandom)};
  endfunction

  function automatic real q_value(logic [AW_CTX_W-1:0] ctx, int row, int dim);
    return bf16_real(q_store[ctx][row*4+dim/32][(dim%32)*16+:16]);
  endfunction

  function automatic real k_value(int slot, int token, int dim);
    if (I8) return real'($signed(k_buf[slot][token*2+dim/64][(dim%64)*8+:8]));
    return bf16_real(k_buf[slot][token*4+dim/32][(dim%32)*16+:16]);
  endfunction

  // The bound covers FP32 rounding in the products' tree, the chunk sums and
  // the page constant, whose exact value is also rounded to FP32.
  function automatic void predict(ref page_t page);
    real c;
    real sum;
    real magnitude;
    real product;
    c = fp32_real(page.scale) * LOG2E;
    // A subnormal K scale is read as zero
    if (I8) c = (page.kscale[30:23] == 8'd0) ? 0.0 : c * fp32_real(page.kscale);
    for (int t = 0; t < AW_PAGE_TOKENS; t++) begin
      for (int r = 0; r < AW_ROWS; r++) begin
        sum = 0.0;
        magnitude = 0.0;
        for (int d = 0; d < 128; d++) begin
          product = q_value(page.ctx, r, d) * k_value(page.slot, t, d);
          sum += product;
          magnitude += (product < 0.0) ? -product : product;
        end
        page.score[t][r] = c * sum;
        page.bound[t][r] = ((c < 0.0) ? -c : c) * magnitude * (2.0 ** -19) + 1.0e-30;
      end
    end
  endfunction

  // ==========================================================================
  // ---- Tree masks ----
  // ==========================================================================
  // Row words that the DUT holds for each context, as last sent with
  // mask_tree_valid (zero from reset)
  logic [AW_TREE_ROWS_W-1:0] tree_rows[AW_CTX_NUM] = '{default: '0};

  // Row r sees token t of a page when t is below the count and either bit
  // t + j0 of its row word is set or, before the block, the page is not
  // visited for the block alone.
  function automatic void visibility(ref page_t page);
    int node;
    for (int t = 0; t < AW_PAGE_TOKENS; t++) begin
      node = t + page.j0;
      for (int r = 0; r < AW_ROWS; r++) begin
        if (t >= page.count) page.visible[t][r] = 1'b0;
        else if (node >= 0) page.visible[t][r] = tree_rows[page.ctx][16*r+node];
        else page.visible[t][r] = !page.block_only;
      end
    end
  endfunction

  // Row words of a tree job, some rows zero, sent while no page of the
  // context is in the DUT
  task automatic send_rows(logic [AW_CTX_W-1:0] ctx, int t_size, bit [AW_ROWS-1:0] zero_rows);
    logic [AW_TREE_ROWS_W-1:0] rows;
    for (int r = 0; r < AW_ROWS; r++) begin
      rows[16*r+:16] = zero_rows[r] ? 16'h0000 : 16'($urandom);
      // bits at or above T must never be selected
      if (chance(50)) rows[16*r+:16] |= ~((17'h1 << t_size) - 1);
    end
    mask_tree_valid = 1'b1;
    mask_tree_ctx   = ctx;
    mask_tree_rows  = rows;
    @(negedge clk);
    mask_tree_valid = 1'b0;
    mask_tree_rows  = 'x;
    tree_rows[ctx]  = rows;
  endtask

  // ==========================================================================
  // ---- Slot queue driver ----
  // ==========================================================================
  always @(posedge clk) begin
    if (sched_slot_valid && qk_slot_ready) begin
      void'(entries.pop_front());
      sched_slot_valid <= 1'b0;
    end else if (!sched_slot_valid && (entries.size() > 0) && chance(offer_pct)) begin
      sched_slot_valid  <= 1'b1;
      sched_slot_id     <= entries[0].slot;
      sched_slot_ctx    <= entries[0].ctx;
      sched_slot_first  <= entries[0].first;
      sched_slot_last   <= entries[0].last;
      sched_slot_count  <= entries[0].count;
      sched_slot_j0     <= AW_TREE_J0_W'(entries[0].j0);
      sched_slot_block_only <= entries[0].block_only;
      sched_slot_scale  <= entries[0].scale;
      sched_slot_kscale <= entries[0].kscale;
      sched_slot_vscale <= entries[0].vscale;
    end
  end

  // ==========================================================================
  // ---- Score banks and page consumer ----
  // ==========================================================================
  logic [AW_ROW_FP_W-1:0] bank_mem[BANKS][AW_PAGE_TOKENS];
  longint free_at[BANKS] = '{default: -1};
  int pages_done = 0;
  int pages_skipped = 0;
  int subnormal_pages = 0;
  int tree_pages = 0;
  int block_only_pages = 0;
  int hidden_scores = 0;
  int blind_rows = 0;

  always @(posedge clk) begin
    if (qk_sc_wr_en) bank_mem[qk_sc_wr_bank][qk_sc_wr_addr] <= qk_sc_wr_data;
  end

  always @(posedge clk) smax_page_ready <= rst_n && chance(take_pct);

  // One bank is returned a cycle at most, as aw_smax does
  always @(posedge clk) begin
    bit returned;
    returned = 1'b0;
    if (qk_page_valid && smax_page_ready) begin
      check_page(qk_page_bank);
      free_at[qk_page_bank] = cycle + $urandom_range(hold_max, hold_min);
    end
    for (int b = 0; b < BANKS; b++) begin
      if ((free_at[b] >= 0) && (cycle >= free_at[b]) && !returned) begin
        returned = 1'b1;
        smax_bank_free_id <= AW_SCORE_BANK_W'(b);
        free_at[b] = -1;
      end
    end
    smax_bank_free <= returned;
  end

  task automatic check_page(logic [AW_SCORE_BANK_W-1:0] bank);
    page_t page;
    logic [31:0] got;
    real value;
    real diff;
    if (expected.size() == 0) begin
      fail("page offered with none expected");
      return;
    end
    page = expected.pop_front();
    pages_done++;
    track[page.id].handed  = 1'b1;
    track[page.id].skipped = qk_page_skip;
    if ((qk_page_slot != page.slot) || (qk_page_ctx != page.ctx) ||
        (qk_page_first != page.first) || (qk_page_last != page.last) ||
        (qk_page_count != page.count) || (qk_page_vscale != page.vscale))
      fail($sformatf("page fields of slot %0d differ", page.slot));
    if ((qk_page_j0 != AW_TREE_J0_W'(page.j0)) || (qk_page_block_only != page.block_only) ||
        (qk_page_tree_rows != tree_rows[page.ctx]))
      fail($sformatf("tree fields of slot %0d differ", page.slot));
    if ((qk_page_skip && !page.may_skip) || (!qk_page_skip && page.skip))
      fail(
          $sformatf(
          "page of slot %0d offered with skip %0b, expected %0b", page.slot, qk_page_skip, page.skip
          ));
    if (qk_page_skip) begin
      pages_skipped++;
      return;
    end
    if (page.kscale[30:23] == 8'd0) subnormal_pages++;
    if (page.tree) tree_pages++;
    if (page.tree && page.block_only) block_only_pages++;
    for (int t = 0; t < AW_PAGE_TOKENS; t++) begin
      for (int r = 0; r < AW_ROWS; r++) begin
        got = bank_mem[bank][t][r*32+:32];
        if (!page.visible[t][r]) begin
          if (got != AW_FP_NEG_INF)
            fail($sformatf("token %0d row %0d, hidden (count %0d, j0 %0d), holds %h", t, r,
                           page.count, page.j0, got));
          if (t < page.count) hidden_scores++;
        end else begin
          value = fp32_real(got);
          diff  = value - page.score[t][r];
          if (diff < 0.0) diff = -diff;
          if (!(diff <= page.bound[t][r]))
            fail($sformatf("token %0d row %0d: %g, not %g", t, r, value, page.score[t][r]));
        end
      end
    end

    // Row maxima over the visible tokens alone, negative infinity for a row
    // that sees none of them
    for (int r = 0; r < AW_ROWS; r++) begin
      bit seen = 1'b0;
      real best = 0.0;
      real bound = 0.0;
      got = qk_page_max[r*32+:32];
      for (int t = 0; t < AW_PAGE_TOKENS; t++) begin
        if (!page.visible[t][r]) continue;
        if (!seen || (page.score[t][r] > best)) best = page.score[t][r];
        if (page.bound[t][r] > bound) bound = page.bound[t][r];
        seen = 1'b1;
      end
      if (!seen) begin
        blind_rows++;
        if (got != AW_FP_NEG_INF)
          fail($sformatf("row %0d of slot %0d sees no token, page maximum %h", r, page.slot, got));
      end else begin
        diff = fp32_real(got) - best;
        if (diff < 0.0) diff = -diff;
        if (!(diff <= bound))
          fail($sformatf("row %0d of slot %0d: page maximum %g, not %g", r, page.slot,
                         fp32_real(got), best));
      end
    end
  endtask

  // ==========================================================================
  // ---- Page period ----
  // ==========================================================================
  // A page starts with its first K read. Pages after the first of a job are
  // measured against the page before them. A page dropped at its take is
  // never read and leaves the queue with its drop release, which comes
  // before the first read of any later page.
  longint last_start = -1;
  longint period_sum = 0;
  int period_count = 0;
  int period_worst = 0;
  int period_best = 0;
  bit next_first[$];

  always @(posedge clk) begin
    if (sched_slot_valid && qk_slot_ready) next_first.push_back(sched_slot_first);
    if (qk_k_release && qk_k_release_drop && (qk_k_release_part == 2'b11)) begin
      if (next_first.size() == 0) fail("drop release of a page that was never popped");
      else void'(next_first.pop_front());
    end
    if (qk_buf_rd_en && (qk_buf_rd_addr == '0)) begin
      if (next_first.size() == 0) begin
        fail("K read of a page that was never popped");
      end else if (!next_first.pop_front() && (last_start >= 0)) begin
        period_sum += cycle - last_start;
        period_count++;
        if (cycle - last_start > period_worst) period_worst = int'(cycle - last_start);
        if ((period_best == 0) || (cycle - last_start < period_best))
          period_best = int'(cycle - last_start);
      end
      last_start = cycle;
    end
  end

  task automatic period_reset();
    period_sum   = 0;
    period_count = 0;
    period_worst = 0;
    period_best  = 0;
    last_start   = -1;
  endtask

  // ==========================================================================
  // ---- Stimulus ----
  // ==========================================================================
  int pending[AW_CTX_NUM] = '{default: 0};
  int next_slot = 0;

  always @(posedge clk) begin
    if (qk_page_valid && smax_page_ready) pending[qk_page_ctx]--;
  end

  // A job in error from its start skips every page. Otherwise a page with
  // a K quarter closed with an error is skipped, and so is every later page
  // of its job unless the job's error is slow, because the job is in error
  // before aw_qk takes them. Any page of a job with an error may be skipped,
  // because the error can come before aw_qk reaches it.
  //
  // A tree job of T nodes (tree_size, or at random with tree_pct) ends its
  // context on the last page, which is the query page. Its row words are
  // sent first, with the rows of zero_rows cleared, and each block page is
  // visited for the block alone by bit p of block_pattern for the page p
  // places below the query page (at random when it is negative).
  task automatic run_job(logic [AW_CTX_W-1:0] ctx, int pages, int last_count, bit subnormal = 1'b0,
                         int tree_size = -1, bit [AW_ROWS-1:0] zero_rows = '0,
                         int block_pattern = -1);
    page_t page;
    bit tree;
    int t_size;
    int jq;
    logic [AW_FP_W-1:0] scale;
    logic [AW_FP_W-1:0] kscale;
    bit job_error;
    bit slow_error;
    bit qtr_error[$];
    bit hold_error[$];
    bit wait_error[$];
    bit early_k1[$];
    bit wait_k1[$];
    bit any_error;
    longint k0_close;
    longint k1_close;

    // The context's Q changes only while none of its pages is in flight.
    // Shared state is written on the falling edge, away from the clocked
    // model and the DUT.
    do @(negedge clk); while (pending[ctx] != 0);
    ctx_gen[ctx]++;
    ctx_err[ctx] = 1'b0;
    ctx_err_at[ctx] = -1;
    job_error = chance(job_error_pct);
    slow_error = chance(slow_error_pct);
    for (int w = 0; w < AW_ROWS * 4; w++) begin
      for (int d = 0; d < 32; d++) q_store[ctx][w][d*16+:16] = random_bf16();
    end
    scale  = {1'b0, 8'($urandom_range(124, 121)), 23'($urandom)};
    kscale = {1'b0, 8'($urandom_range(122, 118)), 23'($urandom)};
    if (subnormal || chance(subnormal_pct)) kscale = {1'($urandom), 8'd0, 23'($urandom)};
    tree = (tree_size > 0) || ((tree_size < 0) && chance(tree_pct));
    t_size = 0;
    jq = 0;
    if (tree) begin
      t_size = (tree_size > 0) ? tree_size : $urandom_range(AW_TREE_T_MAX, 1);
      // a block that starts below the query page needs the page before it
      if ((pages == 1) && (t_size > last_count)) t_size = last_count;
      jq = t_size - last_count;
      if (tree_size < 0) begin
        for (int r = 0; r < AW_ROWS; r++) zero_rows[r] = chance(zero_word_pct);
      end
      send_rows(ctx, t_size, zero_rows);
    end
    if (job_error) ctx_err[ctx] = 1'b1;
    any_error = job_error;
    if (chance(late_error_pct)) begin
      ctx_err_at[ctx] = cycle + $urandom_range(late_error_max);
      any_error = 1'b1;
    end
    for (int q = 0; q < pages * AW_PARTS; q++) begin
      qtr_error.push_back(chance(error_pct) || ((q % AW_PARTS == 1) && chance(k1_error_pct)));
      any_error |= qtr_error[q];
    end
    for (int p = 0; p < pages; p++) begin
      hold_error.push_back(chance(hold_error_pct));
      wait_error.push_back(chance(wait_error_pct));
      early_k1.push_back(chance(early_k1_pct));
      wait_k1.push_back(chance(wait_k1_pct));
      if (early_k1[p] || wait_k1[p]) qtr_error[2*p+1] = 1'b1;
      any_error |= hold_error[p] || wait_error[p] || early_k1[p] || wait_k1[p];
    end

    for (int p = 0; p < pages; p++) begin
      while (!slot_free(next_slot)) @(negedge clk);
      for (int b = 0; b < K_BEATS; b++) begin
        for (int d = 0; d < AW_DATA_W / 16; d++) begin
          k_buf[next_slot][b][d*16+:16] = I8 ? 16'($urandom) : random_bf16();
        end
      end
      page.id       = next_id;
      page.slot     = AW_SLOT_W'(next_slot);
      page.ctx      = ctx;
      page.first    = (p == 0);
      page.last     = (p == pages - 1);
      page.count    = (p == pages - 1) ? AW_COUNT_W'(last_count) : AW_COUNT_W'(AW_PAGE_TOKENS);
      page.scale    = scale;
      page.kscale   = I8 ? kscale : 32'h3F80_0000;
      page.vscale   = {1'b0, 8'($urandom_range(126, 110)), 23'($urandom)};
      page.tree     = tree;
      page.j0       = J0_NONE;
      if (tree && (p == pages - 1)) page.j0 = jq;
      if (tree && (p == pages - 2) && (jq > 0)) page.j0 = jq - AW_PAGE_TOKENS;
      page.block_only = 1'b0;
      if (page.j0 != J0_NONE)
        page.block_only = (block_pattern < 0) ? chance(block_only_pct) : block_pattern[pages-1-p];
      visibility(page);
      page.skip     = job_error || qtr_error[2*p] || qtr_error[2*p+1];
      page.may_skip = any_error;
      if (!slow_error) job_error = page.skip;
      if (!page.skip) predict(page);

      // K1 mostly closes after K0, sometimes before it
      k0_close = cycle + $urandom_range(k0_delay_max);
      k1_close = chance(k1_early_pct) ? cycle + $urandom_range(k0_delay_max) :
          k0_close + $urandom_range(k1_lag_max, k1_lag_min);
      // A page with an error in its K0 wait closes only after its take. A
      // page with an early K1 error has both quarters closed at once.
      if (wait_error[p] || wait_k1[p]) begin
        k0_close = cycle + 1000000;
        k1_close = k0_close;
      end
      if (early_k1[p]) begin
        k0_close = cycle;
        k1_close = cycle;
      end
      for (int part = 0; part < AW_PARTS; part++) begin
        qtr_state[next_slot][part]    = Q_FILLING;
        qtr_drop[next_slot][part]     = 1'b0;
        qtr_err[next_slot][part]      = 1'b0;
        qtr_released[next_slot][part] = 1'b0;
        qtr_err_plan[next_slot][part] = qtr_error[2*p+part];
      end
      close_at[next_slot][0] = k0_close;
      close_at[next_slot][1] = k1_close;
      track[next_id] = new_track(next_slot, ctx, p == 0);
      track[next_id].hold_error = hold_error[p];
      track[next_id].wait_error = wait_error[p];
      track[next_id].wait_k1    = wait_k1[p];
      slot_page[next_slot] = next_id;
      slot_ctx[next_slot] = ctx;
      slot_gen[next_slot] = ctx_gen[ctx];
      slot_err_delay[next_slot] = slow_error ? 300 : 2;
      // the job of a lone K1 error stays clean
      if (early_k1[p] || wait_k1[p]) slot_err_delay[next_slot] = -1;
      drop_allowed[next_slot] = 1'b0;
      next_id++;
      pending[ctx]++;
      entries.push_back(page);
      expected.push_back(page);
      next_slot = (next_slot + 1) % AW_SLOTS;
    end
  endtask

  // Every page handed over and every quarter free, then the releases of each
  // page are checked: plain K0 and K1 for a computed page, one drop of both
  // or plain K0 and a dropped K1 for a skipped one.
  task automatic drain();
    bit busy;
    longint limit = cycle + 40000;
    do begin
      @(posedge clk);
      busy = (expected.size() != 0) || (free_at[0] >= 0) || (free_at[1] >= 0) ||
          (free_at[2] >= 0);
      for (int s = 0; s < AW_SLOTS; s++) busy |= !slot_free(s);
    end while (busy && (cycle < limit));
    if (expected.size() != 0) fail($sformatf("%0d pages never offered", expected.size()));
    for (int s = 0; s < AW_SLOTS; s++) begin
      if (!slot_free(s)) fail($sformatf("K quarters of slot %0d never freed", s));
    end
    repeat (8) @(posedge clk);
    for (int id = check_from; id < next_id; id++) begin
      if (!track[id].handed) continue;
      if (!track[id].skipped) begin
        if ((track[id].plain_parts != 2'b11) || (track[id].drop_parts != 2'b00) ||
            (track[id].releases != 2))
          fail($sformatf("computed page %0d released %0d times, plain %b, drop %b", id,
                         track[id].releases, track[id].plain_parts, track[id].drop_parts));
      end else if (!(((track[id].drop_parts == 2'b11) && (track[id].plain_parts == 2'b00) &&
                      (track[id].releases == 1)) || ((track[id].drop_parts == 2'b10) &&
                      (track[id].plain_parts == 2'b01) && (track[id].releases == 2)))) begin
        fail($sformatf("skipped page %0d released %0d times, plain %b, drop %b", id,
                       track[id].releases, track[id].plain_parts, track[id].drop_parts));
      end
    end
    check_from = next_id;
  endtask

  task automatic report_period(string name);
    $display("%s: %0d pages measured, period %0.1f cycles (best %0d, worst %0d)", name,
             period_count, (period_count == 0) ? 0.0 : real'(period_sum) / period_count,
             period_best, period_worst);
  endtask

  // ==========================================================================
  // ---- Main ----
  // ==========================================================================
  initial begin
    int starts_before;
    int holds_before;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Back-to-back pages of one job, banks returned at once
    period_reset();
    run_job(2'd1, PERIOD_PAGES, 64);
    drain();
    report_period("prompt bank return");
    if (period_count != PERIOD_PAGES - 1) fail("page starts of the period run missing");
    if (period_worst > PAGE_PERIOD)
      fail($sformatf("page period %0d above %0d cycles", period_worst, PAGE_PERIOD));

    // The same with each bank held as long as the softmax unit holds it
    hold_min = 257;
    hold_max = 257;
    period_reset();
    run_job(2'd2, PERIOD_PAGES, 64);
    drain();
    report_period("bank held 257 cycles");
    if (period_count != PERIOD_PAGES - 1) fail("page starts of the held-bank run missing");
    if (period_worst > PAGE_PERIOD)
      fail($sformatf("page period %0d above %0d cycles with banks held", period_worst, PAGE_PERIOD
           ));

    // K1 closes well after the take, so every page starts early and holds
    // at token 32 with its scores intact
    hold_min        = 4;
    hold_max        = 4;
    k1_lag_min      = 2000;
    k1_lag_max      = 2000;
    k1_take_pct     = 100;
    k1_take_lag_min = 200;
    k1_take_lag_max = 500;
    starts_before = early_starts;
    holds_before = k1_holds;
    run_job(2'd0, PERIOD_PAGES, 64);
    drain();
    $display("late K1: %0d of %0d pages started before K1, %0d held at token 32",
             early_starts - starts_before, PERIOD_PAGES, k1_holds - holds_before);
    if (early_starts - starts_before != PERIOD_PAGES) fail("page waited for K1 before its start");
    if (k1_holds - holds_before != PERIOD_PAGES) fail("page with a late K1 did not hold");

    // One-page jobs in turn: held at token 32 with a K1 closed with an
    // error, a job error or neither while aw_qk waits, a job error or a K1
    // error while aw_qk waits for a late K0, and a K1 error at the take. The
    // last two keep the job clean, so the quarter flag alone drops the page.
    k1_take_lag_min = 300;
    k1_take_lag_max = 600;
    for (int j = 0; j < 30; j++) begin
      k1_error_pct   = (j % 6 == 0) ? 100 : 0;
      hold_error_pct = (j % 6 == 1) ? 100 : 0;
      wait_error_pct = (j % 6 == 3) ? 100 : 0;
      wait_k1_pct    = (j % 6 == 4) ? 100 : 0;
      early_k1_pct   = (j % 6 == 5) ? 100 : 0;
      run_job(AW_CTX_W'($urandom), 1, 64);
    end
    drain();
    k1_error_pct   = 0;
    hold_error_pct = 0;
    wait_error_pct = 0;
    wait_k1_pct    = 0;
    early_k1_pct   = 0;

    // One job with a subnormal K scale, whose scores are all zero
    k1_lag_min  = 0;
    k1_lag_max  = 0;
    k1_take_pct = 0;
    run_job(2'd3, 2, 40, 1'b1);
    drain();

    // Tree jobs: T = 16 across a page boundary with a zero row word, the
    // same block start with T = 5 and T = 16, the whole context as the
    // block on a page that the mask does not select, a block-only page that
    // no row sees, and a job without TREE on stale row words
    run_job(2'd1, 2, 5, 1'b0, 16, 16'h0001, 2'b10);
    run_job(2'd2, 3, 5, 1'b0, 16, 16'h8000, 2'b11);
    run_job(2'd3, 1, 5, 1'b0, 5, 16'h0000, 2'b00);
    run_job(2'd0, 1, 7, 1'b0, 7, 16'h00F0, 2'b01);
    run_job(2'd1, 1, 40, 1'b0, 3, 16'hFFFF, 2'b01);
    run_job(2'd2, 2, 64, 1'b0, 0);
    drain();
    if (tree_pages != 8) fail($sformatf("%0d tree pages in the directed run, not 8", tree_pages));

    // Random contexts, counts, grants, close times, errors, stalls and trees
    tree_pct       = 40;
    grant_pct      = 60;
    take_pct       = 50;
    offer_pct      = 70;
    k0_delay_max   = 600;
    k1_lag_min     = 0;
    k1_lag_max     = 500;
    k1_early_pct   = 20;
    k1_take_pct    = 30;
    k1_take_lag_min = 0;
    k1_take_lag_max = 400;
    hold_min       = 1;
    hold_max       = 300;
    error_pct      = 6;
    job_error_pct  = 8;
    late_error_pct = 12;
    late_error_max = 1500;
    slow_error_pct = 30;
    subnormal_pct  = 5;
    for (int j = 0; j < RANDOM_JOBS; j++) begin
      run_job(AW_CTX_W'($urandom), $urandom_range(4, 1), $urandom_range(64, 1));
    end
    drain();

    $display("pages %0d, of them %0d skipped and %0d with a subnormal K scale", pages_done,
             pages_skipped, subnormal_pages);
    $display("early starts %0d, holds at token 32 %0d", early_starts, k1_holds);
    $display("drops at the take %0d (after a wait for K0 %0d), at token 32 %0d (K1 error while held %0d)",
             drops_take, drops_k0_wait, drops_k1, drops_k1_err_wait);
    $display("drops for the job %0d (at token 32 %0d), with the job clean %0d, of FILLING quarters %0d",
             drops_job, drops_job_k1, drops_clean_job, drops_filling);
    if (pages_done < 3 * PERIOD_PAGES + RANDOM_JOBS) fail("too few pages checked");
    if (pages_skipped < SKIP_PAGES_MIN) fail("too few skipped pages");
    if (I8 && (subnormal_pages < 2)) fail("too few pages with a subnormal K scale");
    $display("tree pages %0d, of them %0d for the block alone, %0d hidden scores, %0d rows seeing no token",
             tree_pages, block_only_pages, hidden_scores, blind_rows);
    if ((tree_pages < 40) || (block_only_pages < 10) || (blind_rows < 40))
      fail("too few tree pages, block-only pages or rows that see no token");
    if ((drops_take < 5) || (drops_k0_wait < 6) || (drops_k1 < 10) || (drops_k1_err_wait < 5) ||
        (drops_job_k1 < 5) || (drops_clean_job < 10) || (drops_filling < 5))
      fail("a drop case was not reached");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_aw_qk failed");
    end
    $finish;
  end

  initial begin
    #(64'd4_000_000);
    $display("TEST FAILED (timeout)");
    $fatal(1, "tb_aw_qk timeout");
  end

endmodule
