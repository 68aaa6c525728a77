// ============================================================================
// aw_csr_ring.v : descriptor fetch, check, parking and start
// ============================================================================

module aw_csr_ring #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    regs_enable,
    regs_kv_heads,
    regs_uring_base,
    regs_uring_size,
    regs_uring_prod,
    regs_bring_base,
    regs_bring_size,
    regs_bring_prod,
    csr_rd_valid,
    fetch_rd_ready,
    csr_rd_addr,
    csr_rd_beats,
    csr_rd_ctx,
    csr_rd_urgent,
    csr_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_ctx,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_merge,
    csr_start_alone,
    csr_start_desc,
    csr_urgent_accept,
    cring_free,
    cring_free_ctx,
    ring_uring_cons,
    ring_bring_cons,
    ring_accept,
    ring_busy,
    ring_urgent,
    ring_parked,
    ring_end_valid,
    ring_end_ctx,
    ring_end_status,
    ring_ctx_tag,
    ring_ctx_merge,
    ring_ctx_index,
    ring_ctx_age,
    ring_ctx_out_addr
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"
  `include "aw_arith.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [AW_KV_HEADS_W-1:0] regs_kv_heads;
  input wire [AW_ADDR_W-1:0] regs_uring_base;
  input wire [AW_RING_SIZE_W-1:0] regs_uring_size;
  input wire [AW_RING_IDX_W-1:0] regs_uring_prod;
  input wire [AW_ADDR_W-1:0] regs_bring_base;
  input wire [AW_RING_SIZE_W-1:0] regs_bring_size;
  input wire [AW_RING_IDX_W-1:0] regs_bring_prod;
  output wire csr_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] csr_rd_addr;
  output wire [AW_BEATS_W-1:0] csr_rd_beats;
  output wire [AW_CTX_W-1:0] csr_rd_ctx;
  output wire csr_rd_urgent;
  output wire [AW_USER_W-1:0] csr_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  output wire csr_start_valid;
  output wire [AW_CTX_W-1:0] csr_start_ctx;
  output wire csr_start_urgent;
  output wire csr_start_merge;
  output wire csr_start_alone;
  output wire [AW_DATA_W-1:0] csr_start_desc;
  output wire [AW_CTX_NUM-1:0] csr_urgent_accept;
  input wire cring_free;
  input wire [AW_CTX_W-1:0] cring_free_ctx;
  output wire [AW_RING_IDX_W-1:0] ring_uring_cons;
  output wire [AW_RING_IDX_W-1:0] ring_bring_cons;
  output wire ring_accept;
  output wire [AW_CTX_NUM-1:0] ring_busy;
  output wire [AW_CTX_NUM-1:0] ring_urgent;
  output wire [AW_CTX_NUM-1:0] ring_parked;
  output wire ring_end_valid;
  output wire [AW_CTX_W-1:0] ring_end_ctx;
  output wire [AW_STATUS_W-1:0] ring_end_status;
  output wire [AW_CTX_NUM*AW_TAG_W-1:0] ring_ctx_tag;
  output wire [AW_CTX_NUM-1:0] ring_ctx_merge;
  output wire [AW_CTX_NUM*AW_RING_IDX_W-1:0] ring_ctx_index;
  output wire [AW_CTX_NUM*AW_CYCLES_W-1:0] ring_ctx_age;
  output wire [AW_CTX_NUM*AW_ADDR_W-1:0] ring_ctx_out_addr;

  // ---- Context states ----
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] CTX_IDLE = 3'd0;  // free
  localparam [STATE_W-1:0] CTX_FETCH = 3'd1;  // descriptor read issued
  localparam [STATE_W-1:0] CTX_CHECK = 3'd2;  // descriptor arrived, checks running
  localparam [STATE_W-1:0] CTX_WAIT = 3'd3;  // good descriptor, not started
  localparam [STATE_W-1:0] CTX_RUN = 3'd4;  // started or ended, until the record posts

  localparam DESC_SHIFT = $clog2(AW_DESC_BYTES);
  localparam DESC_OFFSET_W = AW_RING_IDX_W + DESC_SHIFT;
  localparam BULK_COUNT_W = AW_CTX_W + 1;

  // ---- Address alignment ----
  localparam HIGH_W = AW_DESC_ADDR_FIELD_W - AW_ADDR_W;
  localparam LOW_W = 7;
  localparam ALIGN_W = 3;
  localparam [ALIGN_W-1:0] LINE_ALIGN = 6;
  localparam [ALIGN_W-1:0] MASK_ALIGN = 7;
  localparam [AW_BEATS_W-1:0] ONE_BEAT = 1;
  localparam [AW_CTX_LEN_W-1:0] LEN_ZERO = {AW_CTX_LEN_W{1'b0}};
  localparam [AW_CTX_LEN_W-1:0] K_MAX = AW_MERGE_K_MAX;

  // ---- Ring slot offset ----
  function [DESC_OFFSET_W-1:0] desc_offset;
    input [AW_RING_IDX_W-1:0] index;
    input [AW_RING_SIZE_W-1:0] size;
    integer i;
    reg [AW_RING_IDX_W-1:0] wrapped;
    begin
      for (i = 0; i < AW_RING_IDX_W; i = i + 1) begin
        wrapped[i] = index[i] & (i < size);
      end
      desc_offset = {wrapped, {DESC_SHIFT{1'b0}}};
    end
  endfunction

  // ---- Address field legality ----
  function addr_bad;
    input [HIGH_W-1:0] high;
    input [LOW_W-1:0] low;
    input [ALIGN_W-1:0] align;
    begin
      addr_bad = (|high) | (|(low & (({{(LOW_W - 1) {1'b0}}, 1'b1} << align) - 1'b1)));
    end
  endfunction

  // ---- Context table ----
  reg [STATE_W-1:0] state_q[0:AW_CTX_NUM-1];
  reg [AW_CTX_NUM-1:0] urgent_q;
  reg [AW_CTX_NUM-1:0] desc_ok_q;
  reg [AW_CTX_NUM-1:0] older_q[0:AW_CTX_NUM-1];
  reg [AW_CTX_NUM-1:0] match_q[0:AW_CTX_NUM-1];
  reg [AW_RING_IDX_W-1:0] index_q[0:AW_CTX_NUM-1];
  reg [AW_CYCLES_W-1:0] age_q[0:AW_CTX_NUM-1];
  reg [AW_DATA_W-1:0] desc_q[0:AW_CTX_NUM-1];

  reg [AW_CTX_NUM-1:0] ctx_idle;
  reg [AW_CTX_NUM-1:0] ctx_unknown;
  reg [AW_CTX_NUM-1:0] ctx_known;
  reg [AW_CTX_NUM-1:0] ctx_wait;
  reg [BULK_COUNT_W-1:0] bulk_count;
  integer c;
  integer k;

  always @(*) begin
    bulk_count = {BULK_COUNT_W{1'b0}};
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      ctx_idle[c]    = (state_q[c] == CTX_IDLE);
      ctx_unknown[c] = (state_q[c] == CTX_FETCH) | (state_q[c] == CTX_CHECK);
      ctx_known[c]   = ((state_q[c] == CTX_WAIT) | (state_q[c] == CTX_RUN)) & desc_ok_q[c];
      ctx_wait[c]    = (state_q[c] == CTX_WAIT);
      bulk_count     = bulk_count + {{(BULK_COUNT_W - 1) {1'b0}}, ~ctx_idle[c] & ~urgent_q[c]};
    end
  end

  // ---- Issue decision ----
  reg req_valid_q;
  reg req_urgent_q;
  reg [AW_CTX_W-1:0] req_ctx_q;
  reg [AW_ADDR_W-1:0] req_addr_q;
  reg [AW_RING_IDX_W-1:0] req_index_q;
  reg [AW_RING_IDX_W-1:0] uring_read_index_q;
  reg [AW_RING_IDX_W-1:0] bring_read_index_q;
  reg [AW_CTX_W-1:0] free_ctx;

  always @(*) begin
    free_ctx = {AW_CTX_W{1'b0}};
    for (c = AW_CTX_NUM - 1; c >= 0; c = c - 1) begin
      if (ctx_idle[c]) begin
        free_ctx = c[AW_CTX_W-1:0];
      end
    end
  end

  reg read_gap_q;
  reg [AW_ADDR_W-1:0] uring_addr_q;
  reg [AW_ADDR_W-1:0] bring_addr_q;

  wire any_free = |ctx_idle;
  wire urgent_work = (regs_uring_prod != uring_read_index_q);
  wire bulk_work = (regs_bring_prod != bring_read_index_q);
  wire bulk_room = (bulk_count < AW_BULK_CTX_MAX[BULK_COUNT_W-1:0]);
  wire take_urgent = regs_enable & any_free & urgent_work;
  wire take_bulk = regs_enable & any_free & ~urgent_work & bulk_work & bulk_room;
  wire req_load = ~req_valid_q & ~read_gap_q & (take_urgent | take_bulk);
  wire rd_fire = req_valid_q & fetch_rd_ready;

  // ---- Slot addresses ----
  // Both slot addresses are registered, so the decision only selects one.
  // They trail the read index by a cycle, so no decision is made in the
  // cycle after a read is accepted. Their high part lags the base by two
  // cycles, which is never seen because the base changes only while the ring
  // is empty and disabled.
  localparam SLOT_HIGH_W = AW_ADDR_W - DESC_OFFSET_W;

  reg [SLOT_HIGH_W-1:0] uring_high_q;
  reg [SLOT_HIGH_W-1:0] uring_high_carry_q;
  reg [SLOT_HIGH_W-1:0] bring_high_q;
  reg [SLOT_HIGH_W-1:0] bring_high_carry_q;

  wire [DESC_OFFSET_W:0] uring_low = {1'b0, regs_uring_base[DESC_OFFSET_W-1:0]} +
      {1'b0, desc_offset(uring_read_index_q, regs_uring_size)};
  wire [DESC_OFFSET_W:0] bring_low = {1'b0, regs_bring_base[DESC_OFFSET_W-1:0]} +
      {1'b0, desc_offset(bring_read_index_q, regs_bring_size)};

  always @(posedge clk) begin
    uring_high_q       <= regs_uring_base[AW_ADDR_W-1:DESC_OFFSET_W];
    uring_high_carry_q <= regs_uring_base[AW_ADDR_W-1:DESC_OFFSET_W] + 1'b1;
    bring_high_q       <= regs_bring_base[AW_ADDR_W-1:DESC_OFFSET_W];
    bring_high_carry_q <= regs_bring_base[AW_ADDR_W-1:DESC_OFFSET_W] + 1'b1;
    uring_addr_q       <= {uring_low[DESC_OFFSET_W] ? uring_high_carry_q : uring_high_q,
                           uring_low[DESC_OFFSET_W-1:0]};
    bring_addr_q       <= {bring_low[DESC_OFFSET_W] ? bring_high_carry_q : bring_high_q,
                           bring_low[DESC_OFFSET_W-1:0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q        <= 1'b0;
      req_urgent_q       <= 1'b0;
      req_ctx_q          <= {AW_CTX_W{1'b0}};
      read_gap_q         <= 1'b0;
      uring_read_index_q <= {AW_RING_IDX_W{1'b0}};
      bring_read_index_q <= {AW_RING_IDX_W{1'b0}};
    end else begin
      read_gap_q <= rd_fire;
      if (req_load) begin
        req_valid_q  <= 1'b1;
        req_urgent_q <= take_urgent;
        req_ctx_q    <= free_ctx;
      end else if (rd_fire) begin
        req_valid_q <= 1'b0;
      end
      if (rd_fire && req_urgent_q) begin
        uring_read_index_q <= uring_read_index_q + 1'b1;
      end
      if (rd_fire && !req_urgent_q) begin
        bring_read_index_q <= bring_read_index_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (req_load) begin
      req_addr_q  <= take_urgent ? uring_addr_q : bring_addr_q;
      req_index_q <= take_urgent ? uring_read_index_q : bring_read_index_q;
    end
  end

  // ---- Consumer indices ----
  // A ring's consumer index stops at its oldest context still awaiting a
  // beat, so software never refills a slot whose read is unanswered. The
  // reads of a ring are accepted in index order, so age gives the lowest
  // index across the 16-bit wrap as well.
  reg [AW_RING_IDX_W-1:0] uring_cons_q;
  reg [AW_RING_IDX_W-1:0] bring_cons_q;
  reg [AW_CTX_NUM-1:0] fetch_urgent;
  reg [AW_CTX_NUM-1:0] fetch_bulk;
  reg [AW_RING_IDX_W-1:0] uring_oldest_index;
  reg [AW_RING_IDX_W-1:0] bring_oldest_index;

  always @(*) begin
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      fetch_urgent[c] = (state_q[c] == CTX_FETCH) & urgent_q[c];
      fetch_bulk[c]   = (state_q[c] == CTX_FETCH) & ~urgent_q[c];
    end
    uring_oldest_index = {AW_RING_IDX_W{1'b0}};
    bring_oldest_index = {AW_RING_IDX_W{1'b0}};
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      uring_oldest_index = uring_oldest_index |
          ({AW_RING_IDX_W{fetch_urgent[c] & ~(|(older_q[c] & fetch_urgent))}} & index_q[c]);
      bring_oldest_index = bring_oldest_index |
          ({AW_RING_IDX_W{fetch_bulk[c] & ~(|(older_q[c] & fetch_bulk))}} & index_q[c]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uring_cons_q <= {AW_RING_IDX_W{1'b0}};
      bring_cons_q <= {AW_RING_IDX_W{1'b0}};
    end else begin
      uring_cons_q <= (|fetch_urgent) ? uring_oldest_index : uring_read_index_q;
      bring_cons_q <= (|fetch_bulk) ? bring_oldest_index : bring_read_index_q;
    end
  end

  // ---- Descriptor check ----
  // The returned beat is stored first, and the checks run on the stored copy
  // in the next cycle.
  reg chk_valid_q;
  reg chk_err_q;
  reg [AW_CTX_W-1:0] chk_ctx_q;

  wire [AW_DATA_W-1:0] chk_desc = desc_q[chk_ctx_q];
  wire [AW_CTX_LEN_W-1:0] chk_len = chk_desc[AW_DESC_LEN_LSB+:AW_CTX_LEN_W];
  wire chk_append = chk_desc[AW_DESC_APPEND_BIT];
  wire chk_merge = chk_desc[AW_DESC_KIND_BIT];
  wire chk_tree = chk_desc[AW_DESC_TREE_BIT];
  wire [AW_HEAD_W-1:0] chk_head = chk_desc[AW_DESC_HEAD_LSB+:AW_HEAD_W];
  wire [AW_FP32_EXP_W-1:0] chk_scale_exp = chk_desc[AW_DESC_SCALE_LSB+AW_FP32_FRAC_W+:AW_FP32_EXP_W];

  wire bad_len = chk_len[AW_CTX_LEN_W-1] & (|chk_len[AW_CTX_LEN_W-2:0]);
  wire bad_empty_append = (chk_len == LEN_ZERO) & chk_append;
  wire bad_empty_tree = (chk_len == LEN_ZERO) & chk_tree;
  wire bad_count = (chk_len == LEN_ZERO) | (chk_len > K_MAX);
  wire bad_merge_flags = chk_append | chk_tree;
  wire bad_head = ({1'b0, chk_head} >= regs_kv_heads);
  wire bad_scale = &chk_scale_exp;
  wire bad_qaddr = addr_bad(
      chk_desc[AW_DESC_QADDR_LSB+AW_ADDR_W+:HIGH_W], chk_desc[AW_DESC_QADDR_LSB+:LOW_W], LINE_ALIGN
  );
  wire bad_btaddr = addr_bad(
      chk_desc[AW_DESC_BTADDR_LSB+AW_ADDR_W+:HIGH_W],
      chk_desc[AW_DESC_BTADDR_LSB+:LOW_W],
      LINE_ALIGN
  );
  wire bad_maskaddr = addr_bad(
      chk_desc[AW_DESC_MASKADDR_LSB+AW_ADDR_W+:HIGH_W],
      chk_desc[AW_DESC_MASKADDR_LSB+:LOW_W],
      MASK_ALIGN
  );
  wire bad_outaddr = addr_bad(
      chk_desc[AW_DESC_OUTADDR_LSB+AW_ADDR_W+:HIGH_W],
      chk_desc[AW_DESC_OUTADDR_LSB+:LOW_W],
      LINE_ALIGN
  );
  wire bad_scaddr = (VARIANT != AW_VARIANT_B16) & addr_bad(
      chk_desc[AW_DESC_SCADDR_LSB+AW_ADDR_W+:HIGH_W],
      chk_desc[AW_DESC_SCADDR_LSB+:LOW_W],
      LINE_ALIGN
  );
  wire bad_apaddr = chk_append & addr_bad(
      chk_desc[AW_DESC_APADDR_LSB+AW_ADDR_W+:HIGH_W],
      chk_desc[AW_DESC_APADDR_LSB+:LOW_W],
      LINE_ALIGN
  );
  // A merge job uses LEN as K and QADDR as its list address, and leaves
  // SCALE, BTADDR, SCADDR, MASKADDR and APADDR unchecked.
  wire attention_bad = bad_len | bad_empty_append | bad_empty_tree | bad_head | bad_scale |
      bad_qaddr | bad_btaddr | bad_maskaddr | bad_outaddr | bad_scaddr | bad_apaddr;
  wire merge_bad = bad_count | bad_merge_flags | bad_head | bad_qaddr | bad_outaddr;
  wire chk_bad = chk_merge ? merge_bad : attention_bad;

  reg end_valid_q;
  reg [AW_CTX_W-1:0] end_ctx_q;
  reg [AW_STATUS_W-1:0] end_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q  <= 1'b0;
      chk_err_q    <= 1'b0;
      chk_ctx_q    <= {AW_CTX_W{1'b0}};
      end_valid_q  <= 1'b0;
      end_ctx_q    <= {AW_CTX_W{1'b0}};
      end_status_q <= AW_ST_OK;
    end else begin
      chk_valid_q <= fetch_rd_valid;
      if (fetch_rd_valid) begin
        chk_err_q <= fetch_rd_err;
        chk_ctx_q <= fetch_rd_ctx;
      end
      end_valid_q <= chk_valid_q & (chk_err_q | chk_bad);
      if (chk_valid_q) begin
        end_ctx_q    <= chk_ctx_q;
        end_status_q <= chk_err_q ? AW_ST_BUSERR : AW_ST_BADDESC;
      end
    end
  end

  // ---- Dependence ----
  // Jobs on the same sequence and head are ordered when either appends. The
  // pair table is registered, and a context leaves CTX_CHECK one cycle after
  // its fields are stored, so an entry is valid before any context that it
  // concerns reaches CTX_WAIT.
  wire [AW_SEQ_W-1:0] seq_field[0:AW_CTX_NUM-1];
  wire [AW_HEAD_W-1:0] head_field[0:AW_CTX_NUM-1];
  wire [AW_CTX_NUM-1:0] append_field;

  genvar g;
  generate
    for (g = 0; g < AW_CTX_NUM; g = g + 1) begin : g_fields
      assign seq_field[g]    = desc_q[g][AW_DESC_SEQ_LSB+:AW_SEQ_W];
      assign head_field[g]   = desc_q[g][AW_DESC_HEAD_LSB+:AW_HEAD_W];
      assign append_field[g] = desc_q[g][AW_DESC_APPEND_BIT];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
        match_q[c] <= {AW_CTX_NUM{1'b0}};
      end
    end else begin
      for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
        for (k = 0; k < AW_CTX_NUM; k = k + 1) begin
          match_q[c][k] <= (c != k) & (seq_field[c] == seq_field[k]) &
              (head_field[c] == head_field[k]) & (append_field[c] | append_field[k]);
        end
      end
    end
  end

  // ---- Start selection ----
  // A waiting job starts once no older job is still unread or is a known
  // dependent. Urgent jobs go first, then the oldest.
  reg [AW_CTX_NUM-1:0] blocked;
  reg [AW_CTX_NUM-1:0] parked;
  reg [AW_CTX_NUM-1:0] ready;
  reg [AW_CTX_NUM-1:0] win;

  always @(*) begin
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      parked[c]  = ctx_wait[c] & (|(older_q[c] & ctx_known & match_q[c]));
      blocked[c] = |(older_q[c] & (ctx_unknown | (ctx_known & match_q[c])));
      ready[c]   = ctx_wait[c] & ~blocked[c];
    end
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      win[c] = ready[c] & ~(|(ready & urgent_q & ~{AW_CTX_NUM{urgent_q[c]}})) &
          ~(|(ready & older_q[c] & ~(urgent_q ^ {AW_CTX_NUM{urgent_q[c]}})));
    end
  end

  reg start_valid_q;
  reg [AW_CTX_W-1:0] start_ctx_q;
  reg [AW_CTX_W-1:0] win_ctx;

  always @(*) begin
    win_ctx = {AW_CTX_W{1'b0}};
    for (c = AW_CTX_NUM - 1; c >= 0; c = c - 1) begin
      if (win[c]) begin
        win_ctx = c[AW_CTX_W-1:0];
      end
    end
  end

  // ---- Start alone ----
  // No other context holds a job when this one starts
  reg start_alone_q;
  reg win_alone;

  always @(*) begin
    win_alone = 1'b1;
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      if (!ctx_idle[c] && (c[AW_CTX_W-1:0] != win_ctx)) begin
        win_alone = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
      start_ctx_q   <= {AW_CTX_W{1'b0}};
      start_alone_q <= 1'b0;
    end else begin
      start_valid_q <= |win;
      if (|win) begin
        start_ctx_q   <= win_ctx;
        start_alone_q <= win_alone;
      end
    end
  end

  // ---- Urgent acceptance ----
  // Held from an urgent descriptor read until the start pulse or an end
  // without start. A parked job is masked out, because the job that it
  // waits for may need the bulk KV bursts that aw_sched would pause. A
  // merge job drops it at its check, because it has no KV burst to wait for.
  reg [AW_CTX_NUM-1:0] urgent_accept_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_accept_q <= {AW_CTX_NUM{1'b0}};
    end else begin
      for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
        if (rd_fire && req_urgent_q && (req_ctx_q == c[AW_CTX_W-1:0])) begin
          urgent_accept_q[c] <= 1'b1;
        end else if ((start_valid_q && (start_ctx_q == c[AW_CTX_W-1:0])) ||
                     (chk_valid_q && (chk_ctx_q == c[AW_CTX_W-1:0]) &&
                      (chk_err_q | chk_bad | chk_merge))) begin
          urgent_accept_q[c] <= 1'b0;
        end
      end
    end
  end

  // ---- Context state ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q  <= {AW_CTX_NUM{1'b0}};
      desc_ok_q <= {AW_CTX_NUM{1'b0}};
      for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
        state_q[c] <= CTX_IDLE;
        older_q[c] <= {AW_CTX_NUM{1'b0}};
      end
    end else begin
      for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
        if (rd_fire && (req_ctx_q == c[AW_CTX_W-1:0])) begin
          state_q[c]  <= CTX_FETCH;
          urgent_q[c] <= req_urgent_q;
          older_q[c]  <= ~ctx_idle;
        end else if (fetch_rd_valid && (fetch_rd_ctx == c[AW_CTX_W-1:0])) begin
          state_q[c]   <= CTX_CHECK;
          desc_ok_q[c] <= ~fetch_rd_err;
        end else if (chk_valid_q && (chk_ctx_q == c[AW_CTX_W-1:0])) begin
          state_q[c] <= (chk_err_q | chk_bad) ? CTX_RUN : CTX_WAIT;
        end else if (win[c]) begin
          state_q[c] <= CTX_RUN;
        end else if (cring_free && (cring_free_ctx == c[AW_CTX_W-1:0])) begin
          state_q[c]  <= CTX_IDLE;
          urgent_q[c] <= 1'b0;
        end
        if (rd_fire) begin
          older_q[c][req_ctx_q] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      if (rd_fire && (req_ctx_q == c[AW_CTX_W-1:0])) begin
        index_q[c] <= req_index_q;
      end
      if (fetch_rd_valid && (fetch_rd_ctx == c[AW_CTX_W-1:0])) begin
        desc_q[c] <= fetch_rd_data;
      end
    end
  end

  // ---- Job age ----
  // Each context counts the cycles since its descriptor read was accepted,
  // so the ticket takes the record's CYCLES without a subtraction.
  always @(posedge clk) begin
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      if (rd_fire && (req_ctx_q == c[AW_CTX_W-1:0])) begin
        age_q[c] <= {{(AW_CYCLES_W - 1) {1'b0}}, 1'b1};
      end else begin
        age_q[c] <= age_q[c] + 1'b1;
      end
    end
  end

  // ---- Outputs ----
  assign csr_rd_valid = req_valid_q;
  assign csr_rd_addr = req_addr_q;
  assign csr_rd_beats = ONE_BEAT;
  assign csr_rd_ctx = req_ctx_q;
  assign csr_rd_urgent = req_urgent_q;
  assign csr_rd_user = {AW_USER_W{1'b0}};

  assign csr_start_valid = start_valid_q;
  assign csr_start_ctx = start_ctx_q;
  assign csr_start_urgent = urgent_q[start_ctx_q];
  assign csr_start_merge = desc_q[start_ctx_q][AW_DESC_KIND_BIT];
  assign csr_start_alone = start_alone_q;
  assign csr_start_desc = desc_q[start_ctx_q];
  assign csr_urgent_accept = urgent_accept_q & ~parked;

  assign ring_uring_cons = uring_cons_q;
  assign ring_bring_cons = bring_cons_q;
  assign ring_accept = rd_fire;
  assign ring_busy = ~ctx_idle;
  assign ring_urgent = urgent_q;
  assign ring_parked = parked;
  assign ring_end_valid = end_valid_q;
  assign ring_end_ctx = end_ctx_q;
  assign ring_end_status = end_status_q;

  generate
    for (g = 0; g < AW_CTX_NUM; g = g + 1) begin : g_ctx_out
      assign ring_ctx_tag[g*AW_TAG_W+:AW_TAG_W] =
          desc_ok_q[g] ? desc_q[g][AW_DESC_TAG_LSB+:AW_TAG_W] : {AW_TAG_W{1'b0}};
      assign ring_ctx_merge[g] = desc_ok_q[g] & desc_q[g][AW_DESC_KIND_BIT];
      assign ring_ctx_index[g*AW_RING_IDX_W+:AW_RING_IDX_W] = index_q[g];
      assign ring_ctx_age[g*AW_CYCLES_W+:AW_CYCLES_W] = age_q[g];
      assign ring_ctx_out_addr[g*AW_ADDR_W+:AW_ADDR_W] = desc_q[g][AW_DESC_OUTADDR_LSB+:AW_ADDR_W];
    end
  endgenerate

endmodule
