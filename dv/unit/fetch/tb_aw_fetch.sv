// ============================================================================
// tb_aw_fetch.sv : Random test of read issue, routing and KV fill
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_fetch #(
    parameter VARIANT = 0
);

  `include "aw_params.vh"
  `include "aw_codes.vh"

  // ---- Shape ----
  localparam int HALF_BURSTS = (VARIANT == AW_VARIANT_I8) ? AW_HALF_BURSTS_I8 : AW_HALF_BURSTS_B16;
  localparam int QTR_BURSTS = (VARIANT == AW_VARIANT_I8) ? AW_QTR_BURSTS_I8 : AW_QTR_BURSTS_B16;
  localparam int PAGE_BURSTS = 2 * HALF_BURSTS;
  localparam longint CTL_REGION = 64'h0000_0100_0000_0000;
  localparam longint KV_REGION = 64'h0000_0200_0000_0000;
  localparam longint MERGE_REGION = 64'h0000_0300_0000_0000;
  localparam int BEAT_DEADLINE = 4;
  localparam int QTR_DEADLINE = 40;
  localparam int DRAIN_LIMIT = 40000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // ---- DUT ----
  // ==========================================================================
  logic rst_n = 1'b0;

  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AW_ID_W-1:0] m_axi_arid;
  logic [AW_ADDR_W-1:0] m_axi_araddr;
  logic [AW_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AW_ID_W-1:0] m_axi_rid;
  logic [AW_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [AW_KV_INFLIGHT_W-1:0] csr_kv_inflight;

  logic [AW_CLIENTS-1:0] cl_valid;
  logic [AW_ADDR_W-1:0] cl_addr[AW_CLIENTS];
  logic [AW_BEATS_W-1:0] cl_beats[AW_CLIENTS];
  logic [AW_CTX_W-1:0] cl_ctx[AW_CLIENTS];
  logic [AW_CLIENTS-1:0] cl_urgent;
  logic [AW_USER_W-1:0] cl_user[AW_CLIENTS];
  logic mask_ahead;

  logic [AW_CLIENTS-1:0] fetch_rd_ready;
  logic [AW_CLIENTS-1:0] fetch_rd_valid;
  logic [AW_DATA_W-1:0] fetch_rd_data;
  logic fetch_rd_err;
  logic fetch_rd_last;
  logic [AW_CTX_W-1:0] fetch_rd_ctx;
  logic [AW_USER_W-1:0] fetch_rd_user;
  logic [AW_BEAT_IDX_W-1:0] fetch_rd_beat;

  logic sched_kv_valid;
  logic fetch_kv_ready;
  logic [AW_SLOT_W-1:0] sched_kv_slot;
  logic [AW_CTX_W-1:0] sched_kv_ctx;
  logic [AW_ADDR_W-1:0] sched_kv_addr;
  logic sched_kv_urgent;
  logic sched_kv_hold;
  logic sched_bulk_pause;
  logic [AW_CTX_NUM-1:0] append_ok;
  logic [AW_CTX_NUM-1:0] append_fail;
  logic fetch_kv_issue;
  logic [AW_CTX_W-1:0] fetch_kv_issue_ctx;
  logic fetch_buf_wr_en;
  logic [AW_SLOT_W-1:0] fetch_buf_wr_slot;
  logic fetch_buf_wr_half;
  logic [AW_BUF_ADDR_W-1:0] fetch_buf_wr_addr;
  logic [AW_DATA_W-1:0] fetch_buf_wr_data;
  logic fetch_qtr_done;
  logic [AW_SLOT_W-1:0] fetch_qtr_slot;
  logic [AW_QTR_W-1:0] fetch_qtr_sel;
  logic fetch_qtr_err;
  logic [AW_CTX_NUM-1:0] fetch_ctx_busy;

  logic merge_dr_valid;
  logic fetch_dr_ready;
  logic [AW_ADDR_W-1:0] merge_dr_addr;
  logic [AW_BEATS_W-1:0] merge_dr_beats;
  logic [AW_CTX_W-1:0] merge_dr_ctx;
  logic merge_dr_urgent;
  logic [AW_MERGE_BUF_W-1:0] merge_dr_buf;
  logic [AW_MERGE_BUF_ADDR_W-1:0] merge_dr_offset;
  logic fetch_mbuf_wr_en;
  logic [AW_MERGE_BUF_W-1:0] fetch_mbuf_wr_buf;
  logic [AW_MERGE_BUF_ADDR_W-1:0] fetch_mbuf_wr_addr;
  logic [AW_DATA_W-1:0] fetch_mbuf_wr_data;
  logic fetch_mbuf_wr_err;

  aw_fetch #(
      .VARIANT(VARIANT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .csr_kv_inflight   (csr_kv_inflight),
      .csr_rd_valid      (cl_valid[AW_CL_CSR]),
      .csr_rd_addr       (cl_addr[AW_CL_CSR]),
      .csr_rd_beats      (cl_beats[AW_CL_CSR]),
      .csr_rd_ctx        (cl_ctx[AW_CL_CSR]),
      .csr_rd_urgent     (cl_urgent[AW_CL_CSR]),
      .csr_rd_user       (cl_user[AW_CL_CSR]),
      .mask_rd_valid     (cl_valid[AW_CL_MASK]),
      .mask_rd_addr      (cl_addr[AW_CL_MASK]),
      .mask_rd_beats     (cl_beats[AW_CL_MASK]),
      .mask_rd_ctx       (cl_ctx[AW_CL_MASK]),
      .mask_rd_urgent    (cl_urgent[AW_CL_MASK]),
      .mask_rd_user      (cl_user[AW_CL_MASK]),
      .mask_rd_ahead     (mask_ahead),
      .ptw_rd_valid      (cl_valid[AW_CL_PTW]),
      .ptw_rd_addr       (cl_addr[AW_CL_PTW]),
      .ptw_rd_beats      (cl_beats[AW_CL_PTW]),
      .ptw_rd_ctx        (cl_ctx[AW_CL_PTW]),
      .ptw_rd_urgent     (cl_urgent[AW_CL_PTW]),
      .ptw_rd_user       (cl_user[AW_CL_PTW]),
      .append_rd_valid   (cl_valid[AW_CL_APPEND]),
      .append_rd_addr    (cl_addr[AW_CL_APPEND]),
      .append_rd_beats   (cl_beats[AW_CL_APPEND]),
      .append_rd_ctx     (cl_ctx[AW_CL_APPEND]),
      .append_rd_urgent  (cl_urgent[AW_CL_APPEND]),
      .append_rd_user    (cl_user[AW_CL_APPEND]),
      .sched_rd_valid    (cl_valid[AW_CL_SCHED]),
      .sched_rd_addr     (cl_addr[AW_CL_SCHED]),
      .sched_rd_beats    (cl_beats[AW_CL_SCHED]),
      .sched_rd_ctx      (cl_ctx[AW_CL_SCHED]),
      .sched_rd_urgent   (cl_urgent[AW_CL_SCHED]),
      .sched_rd_user     (cl_user[AW_CL_SCHED]),
      .merge_rd_valid    (cl_valid[AW_CL_MERGE]),
      .merge_rd_addr     (cl_addr[AW_CL_MERGE]),
      .merge_rd_beats    (cl_beats[AW_CL_MERGE]),
      .merge_rd_ctx      (cl_ctx[AW_CL_MERGE]),
      .merge_rd_urgent   (cl_urgent[AW_CL_MERGE]),
      .merge_rd_user     (cl_user[AW_CL_MERGE]),
      .fetch_rd_ready    (fetch_rd_ready),
      .fetch_rd_valid    (fetch_rd_valid),
      .fetch_rd_data     (fetch_rd_data),
      .fetch_rd_err      (fetch_rd_err),
      .fetch_rd_last     (fetch_rd_last),
      .fetch_rd_ctx      (fetch_rd_ctx),
      .fetch_rd_user     (fetch_rd_user),
      .fetch_rd_beat     (fetch_rd_beat),
      .sched_kv_valid    (sched_kv_valid),
      .fetch_kv_ready    (fetch_kv_ready),
      .sched_kv_slot     (sched_kv_slot),
      .sched_kv_ctx      (sched_kv_ctx),
      .sched_kv_addr     (sched_kv_addr),
      .sched_kv_urgent   (sched_kv_urgent),
      .sched_kv_hold     (sched_kv_hold),
      .sched_bulk_pause  (sched_bulk_pause),
      .append_ok         (append_ok),
      .append_fail       (append_fail),
      .fetch_kv_issue    (fetch_kv_issue),
      .fetch_kv_issue_ctx(fetch_kv_issue_ctx),
      .merge_dr_valid    (merge_dr_valid),
      .fetch_dr_ready    (fetch_dr_ready),
      .merge_dr_addr     (merge_dr_addr),
      .merge_dr_beats    (merge_dr_beats),
      .merge_dr_ctx      (merge_dr_ctx),
      .merge_dr_urgent   (merge_dr_urgent),
      .merge_dr_buf      (merge_dr_buf),
      .merge_dr_offset   (merge_dr_offset),
      .fetch_buf_wr_en   (fetch_buf_wr_en),
      .fetch_buf_wr_slot (fetch_buf_wr_slot),
      .fetch_buf_wr_half (fetch_buf_wr_half),
      .fetch_buf_wr_addr (fetch_buf_wr_addr),
      .fetch_buf_wr_data (fetch_buf_wr_data),
      .fetch_qtr_done    (fetch_qtr_done),
      .fetch_qtr_slot    (fetch_qtr_slot),
      .fetch_qtr_sel     (fetch_qtr_sel),
      .fetch_qtr_err     (fetch_qtr_err),
      .fetch_mbuf_wr_en  (fetch_mbuf_wr_en),
      .fetch_mbuf_wr_buf (fetch_mbuf_wr_buf),
      .fetch_mbuf_wr_addr(fetch_mbuf_wr_addr),
      .fetch_mbuf_wr_data(fetch_mbuf_wr_data),
      .fetch_mbuf_wr_err (fetch_mbuf_wr_err),
      .fetch_ctx_busy    (fetch_ctx_busy)
  );

  // ==========================================================================
  // ---- Helpers ----
  // ==========================================================================
  int errors = 0;
  longint now = 0;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Every beat carries a pattern derived from its own address.
  function automatic logic [AW_DATA_W-1:0] pattern(longint addr);
    logic [AW_DATA_W-1:0] data;
    for (int w = 0; w < AW_DATA_W / 32; w++) begin
      data[32*w+:32] = addr[31:0] ^ {addr[47:32], 16'h0} ^ (32'h9E37_79B9 * (w + 1));
    end
    return data;
  endfunction

  // ---- Address regions: control, KV, merge results ----
  function automatic bit is_kv(longint addr);
    return addr >= KV_REGION && addr < MERGE_REGION;
  endfunction

  function automatic bit is_result(longint addr);
    return addr >= MERGE_REGION;
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("%0t ERROR: %s", $time, text);
  endtask

  // ==========================================================================
  // ---- Model state ----
  // ==========================================================================
  typedef struct {
    int client;
    int ctx;
    bit urgent;
    int user;
    int beats;
    bit accepted;
    bit issued;
  } ctl_req_t;

  typedef struct {
    int ctx;
    bit urgent;
    int buffer;
    int offset;
    int beats;
    bit granted;
    bit issued;
  } result_req_t;

  typedef struct {
    bit kv;
    bit result;
    int buffer;
    int offset;
    longint addr;
    int id;
    int len;
    int beat;
    longint ready_at;
    longint order;
    int client;
    int ctx;
    int user;
    int slot;
    int half;
    int qtr;
    int burst;
    bit [15:0] err_mask;
    bit [15:0] dec_mask;
  } burst_t;

  typedef struct {
    bit kv;
    bit result;
    int buffer;
    int word;
    int client;
    int ctx;
    int user;
    int beat;
    bit last;
    bit err;
    logic [AW_DATA_W-1:0] data;
    int slot;
    int half;
    int qtr;
    int buf_addr;
    longint t;
  } beat_t;

  ctl_req_t ctl_reqs[longint];
  burst_t bursts[$];
  beat_t expq[$];
  bit id_busy[AW_RD_TAGS * 2];
  longint ar_order = 0;
  int ctl_seq = 0;
  int page_seq = 0;
  int ctx_ctl_pend[AW_CTX_NUM];
  int ctx_idle_edges[AW_CTX_NUM];
  int kv_out = 0;

  // ---- Merge result bursts ----
  result_req_t result_reqs[longint];
  int result_seq = 0;
  int ctx_result_pend[AW_CTX_NUM];
  bit last_data_result = 1;

  // ---- Slots ----
  bit sl_active[AW_SLOTS];
  longint sl_base[AW_SLOTS];
  int sl_ctx[AW_SLOTS];
  bit sl_urgent[AW_SLOTS];
  bit sl_hold[AW_SLOTS];
  int sl_next[AW_SLOTS];
  int sl_ret[AW_SLOTS][AW_QTRS];
  bit sl_err[AW_SLOTS][AW_QTRS];
  bit sl_done[AW_SLOTS][AW_QTRS];
  bit sl_closed[AW_SLOTS][AW_QTRS];
  longint sl_ready_t[AW_SLOTS][AW_QTRS];
  longint sl_accept_t[AW_SLOTS];

  // ---- Append per context ----
  int ap_state[AW_CTX_NUM];  // 0 idle, 1 waiting, 2 ok, 3 failed
  bit ap_outcome_ok[AW_CTX_NUM];
  longint ap_due[AW_CTX_NUM];
  longint ap_fail_t[AW_CTX_NUM];

  // ---- Selection state of the last cycle ----
  bit elig_now[AW_SLOTS];
  int kv_out_now;
  bit r_last_sent = 0;
  bit r_last_data = 0;
  int r_last_id = 0;

  // ---- Previous edge samples ----
  bit prev_arvalid = 0;
  bit prev_ar_fire = 0;
  bit prev_pause = 0;
  logic [AW_CLIENTS-1:0] prev_cl_valid = '0;
  bit prev_dr_valid = 0;
  bit prev_dr_urgent = 0;
  logic [AW_CTX_NUM-1:0] prev_append_ok = '0;
  int prev_limit = 16;
  int prev_kv_out = 0;
  bit prev_elig[AW_SLOTS];

  // ---- Stimulus knobs ----
  int lat_min = 20;
  int lat_max = 300;
  int req_pct = 30;
  int cmd_pct = 10;
  int err_pct = 2;
  int hold_pct = 35;
  int urgent_pct = 15;
  int gap_pct = 10;
  int arready_pct = 80;
  int pause_pct = 0;
  int result_pct = 20;
  bit traffic = 1;

  // ---- Coverage ----
  int max_out = 0;
  int full_cycles = 0;
  int cov_ctl_err = 0;
  int cov_kv_err = 0;
  int cov_dec = 0;
  int cov_append_fail = 0;
  int cov_append_ok = 0;
  int cov_paused_wait = 0;
  int cov_out_of_order = 0;
  int cov_interleave = 0;
  int cov_limit_wait = 0;
  int cov_quarters = 0;
  int cov_contended = 0;
  int cov_ctl_beats = 0;
  int cov_resets = 0;
  int cov_urgent_first = 0;
  int cov_mask_later = 0;
  int cov_results = 0;
  int cov_result_err = 0;
  int cov_result_turns = 0;
  int cov_result_urgent = 0;
  int cov_result_paused = 0;
  int last_burst_id = -1;

  // ---- Reset of the model ----
  task automatic model_reset();
    ctl_reqs.delete();
    result_reqs.delete();
    last_data_result = 1;
    bursts.delete();
    expq.delete();
    for (int i = 0; i < AW_RD_TAGS * 2; i++) id_busy[i] = 0;
    for (int c = 0; c < AW_CTX_NUM; c++) begin
      ctx_ctl_pend[c] = 0;
      ctx_result_pend[c] = 0;
      ctx_idle_edges[c] = 0;
      ap_state[c] = 0;
    end
    for (int s = 0; s < AW_SLOTS; s++) begin
      sl_active[s] = 0;
      prev_elig[s] = 0;
    end
    kv_out = 0;
    prev_kv_out = 0;
    prev_arvalid = 0;
    prev_ar_fire = 0;
    last_burst_id = -1;
  endtask

  // ---- Control client order ----
  // A mask burst that does not start at line 0 (user field above 0) ranks
  // after aw_ptw and aw_append and ahead of aw_sched and aw_merge, or with
  // mask_rd_ahead low after every other control client.
  function automatic int client_rank(int c);
    if (c == AW_CL_MASK && cl_user[c] != '0) return mask_ahead ? 2 * AW_CL_APPEND + 1 : 2 * AW_CLIENTS;
    return 2 * c;
  endfunction

  // ---- Slot eligibility as the design sees it ----
  function automatic bit slot_elig(int s, logic [AW_CTX_NUM-1:0] ok, bit pause);
    return sl_active[s] && (sl_next[s] < PAGE_BURSTS) && (ap_state[sl_ctx[s]] != 3 || !sl_hold[s]) &&
        (!sl_hold[s] || ok[sl_ctx[s]]) && (sl_urgent[s] || !pause);
  endfunction

  // ==========================================================================
  // ---- Per-edge model ----
  // ==========================================================================
  int cycles;
  int reset_at;
  bit in_reset = 1;
  int reset_left = 8;
  bit finished = 0;

  always @(posedge clk) begin
    bit ar_fire;
    bit new_ar;
    now++;

    // ---- Reset window ----
    if (in_reset) begin
      if (rst_n === 1'b0 && now > 2) begin
        if (m_axi_arvalid !== 1'b0 || m_axi_rready !== 1'b0 || fetch_rd_ready !== '0 ||
            fetch_kv_ready !== 1'b0 || fetch_rd_valid !== '0 || fetch_buf_wr_en !== 1'b0 ||
            fetch_qtr_done !== 1'b0 || fetch_kv_issue !== 1'b0 || fetch_dr_ready !== 1'b0 ||
            fetch_mbuf_wr_en !== 1'b0)
          fail("port active in reset");
      end
      reset_left--;
      rst_n <= 1'b0;
      model_reset();
      cl_valid <= '0;
      mask_ahead <= 1'b1;
      sched_kv_valid <= 1'b0;
      merge_dr_valid <= 1'b0;
      append_ok <= '0;
      append_fail <= '0;
      m_axi_rvalid <= 1'b0;
      m_axi_arready <= 1'b0;
      if (reset_left == 0) begin
        in_reset = 0;
        reset_at = int'(now);
        rst_n <= 1'b1;
        // an access in the first cycle after reset
        issue_request(AW_CL_CSR);
      end
    end else begin
      ar_fire = m_axi_arvalid && m_axi_arready;
      new_ar  = m_axi_arvalid && (!prev_arvalid || prev_ar_fire);

      // ---- Context busy, against the state after the last edge ----
      for (int c = 0; c < AW_CTX_NUM; c++) begin
        bit pend;
        pend = (ctx_ctl_pend[c] > 0) || (ctx_result_pend[c] > 0);
        for (int s = 0; s < AW_SLOTS; s++) if (sl_active[s] && sl_ctx[s] == c) pend = 1;
        if (pend && !fetch_ctx_busy[c]) begin
          fail($sformatf("context %0d busy low with work pending (%0d control)", c, ctx_ctl_pend[c]
               ));
          if (errors < 3) $display("busy %b tags %h", fetch_ctx_busy, u_dut.tag_busy_q);
        end
        if (!pend && ctx_idle_edges[c] >= 2 && fetch_ctx_busy[c])
          fail($sformatf("context %0d busy with nothing pending", c));
        ctx_idle_edges[c] = pend ? 0 : ctx_idle_edges[c] + 1;
      end

      // ---- Fixed checks ----
      if (m_axi_rready !== 1'b1) fail("rready low outside reset");
      if ($countones(fetch_rd_valid) + fetch_buf_wr_en + fetch_mbuf_wr_en > 1)
        fail("return bus not one-hot");
      if ($countones(fetch_rd_ready) > 1) fail("more than one client granted");
      if (fetch_kv_issue && !(ar_fire && is_kv(longint'(m_axi_araddr))))
        fail("fetch_kv_issue without a KV address handshake");

      // ---- Client grants ----
      for (int c = 0; c < AW_CLIENTS; c++) begin
        if (cl_valid[c] && fetch_rd_ready[c]) begin
          for (int o = 0; o < AW_CLIENTS; o++) begin
            if (o != c && cl_valid[o] && ((cl_urgent[o] && !cl_urgent[c]) ||
                (cl_urgent[o] == cl_urgent[c] && client_rank(
                    o
                ) < client_rank(
                    c
                ))))
              fail($sformatf("client %0d granted ahead of client %0d", c, o));
            if (o != c && cl_valid[o] && cl_urgent[c] && !cl_urgent[o]) cov_urgent_first++;
            if (o == AW_CL_MASK && cl_valid[o] && cl_urgent[o] == cl_urgent[c] && c > o)
              cov_mask_later++;
          end
          ctl_reqs[longint'(cl_addr[c])].accepted = 1;
          ctx_ctl_pend[cl_ctx[c]]++;
        end
      end

      // ---- Result burst grant ----
      if (fetch_dr_ready && !merge_dr_valid) fail("result burst granted without a request");
      if (merge_dr_valid && fetch_dr_ready) begin
        result_reqs[longint'(merge_dr_addr)].granted = 1;
        ctx_result_pend[merge_dr_ctx]++;
      end

      // ---- New address ----
      if (new_ar) check_ar();
      if (ar_fire) take_ar();

      // ---- Return bus ----
      if (|fetch_rd_valid || fetch_buf_wr_en || fetch_mbuf_wr_en) check_beat();
      if (expq.size() > 0 && now - expq[0].t > BEAT_DEADLINE) begin
        fail("read beat not delivered");
        void'(expq.pop_front());
      end

      // ---- Quarter close ----
      if (fetch_qtr_done) check_qtr();
      check_qtr_deadline();

      // ---- Selection state seen by the design in the last cycle ----
      for (int s = 0; s < AW_SLOTS; s++) elig_now[s] = slot_elig(s, append_ok, sched_bulk_pause);
      kv_out_now = kv_out;

      // ---- Last beat transferred ----
      if (r_last_sent) begin
        id_busy[r_last_id] = 0;
        if (r_last_data) kv_out--;
      end

      // ---- KV command accept ----
      if (sched_kv_valid && fetch_kv_ready) accept_cmd();
      else if (sched_kv_valid && now > reset_at + 2)
        fail($sformatf("free slot %0d refused", sched_kv_slot));

      // ---- Slave returns ----
      drive_r();
      m_axi_arready <= chance(arready_pct);

      // ---- Occupancy ----
      begin
        if (bursts.size() > max_out) max_out = bursts.size();
        if (bursts.size() == AW_RD_TAGS) full_cycles++;
      end

      // ---- Append outcomes ----
      for (int c = 0; c < AW_CTX_NUM; c++) begin
        if (ap_state[c] == 1 && now >= ap_due[c]) begin
          ap_state[c] = ap_outcome_ok[c] ? 2 : 3;
          if (ap_outcome_ok[c]) append_ok[c] <= 1'b1;
          else begin
            append_fail[c] <= 1'b1;
            ap_fail_t[c] = now;
            for (int s = 0; s < AW_SLOTS; s++) begin
              if (sl_active[s] && sl_hold[s] && sl_ctx[s] == c && sl_next[s] == 0) begin
                for (int q = 0; q < AW_QTRS; q++) begin
                  sl_closed[s][q]  = 1;
                  sl_ready_t[s][q] = now + 1;
                end
              end
            end
          end
        end
      end

      // ---- Snapshot for the next edge ----
      prev_arvalid = m_axi_arvalid;
      prev_ar_fire = ar_fire;
      prev_pause = sched_bulk_pause;
      prev_cl_valid = cl_valid;
      prev_dr_valid = merge_dr_valid;
      prev_dr_urgent = merge_dr_urgent;
      prev_append_ok = append_ok;
      prev_limit = csr_kv_inflight;
      prev_kv_out = kv_out_now;
      for (int s = 0; s < AW_SLOTS; s++) prev_elig[s] = elig_now[s];

      // ---- Stimulus ----
      drive_clients();
      drive_cmd();
      drive_result();
    end
  end

  // ---- Slot candidates as the design saw them in the last cycle ----
  function automatic bit prev_slot_any(bit urgent_only);
    for (int j = 0; j < AW_SLOTS; j++) if (prev_elig[j] && (sl_urgent[j] || !urgent_only)) return 1;
    return 0;
  endfunction


  // ---- Address checks at presentation ----
  task automatic check_ar();
    longint addr = longint'(m_axi_araddr);
    if (m_axi_arid[AW_ID_W-1]) fail("ARID upper bit set");
    if (m_axi_arsize != 3'd6 || m_axi_arburst != 2'b01 || m_axi_arcache != 4'b0011 ||
        m_axi_arprot != 3'd0 || m_axi_arlock != 1'b0 || m_axi_arqos != 4'd0)
      fail("fixed read attributes wrong");
    if ((addr >> 12) != ((addr + (longint'(m_axi_arlen) + 1) * 64 - 1) >> 12))
      fail($sformatf("burst at %h crosses 4 KiB", addr));
    if (id_busy[m_axi_arid]) fail($sformatf("ARID %0d reused while outstanding", m_axi_arid));
    if (is_result(addr)) begin
      bit any_slot = prev_slot_any(0);
      bit urgent_slot = prev_slot_any(1);
      if (!result_reqs.exists(addr)) begin
        fail($sformatf("result burst at %h was never requested", addr));
        return;
      end
      if (!result_reqs[addr].granted || result_reqs[addr].issued)
        fail($sformatf("result burst at %h issued twice or without a grant", addr));
      if (m_axi_arlen != result_reqs[addr].beats - 1) fail("result burst length wrong");
      if (prev_cl_valid != '0) fail("result burst issued while a control read waited");
      if (!result_reqs[addr].urgent && prev_pause) fail("bulk result burst issued in pause");
      if (prev_kv_out + 1 > prev_limit)
        fail($sformatf("result burst over the limit (%0d out, limit %0d)", prev_kv_out, prev_limit
             ));
      if (!result_reqs[addr].urgent && urgent_slot)
        fail("bulk result burst issued ahead of an urgent KV burst");
      if (any_slot && urgent_slot == result_reqs[addr].urgent) begin
        cov_result_turns++;
        if (last_data_result) fail("result burst issued twice in a row while a slot waited");
      end
      if (result_reqs[addr].urgent && any_slot && !urgent_slot) cov_result_urgent++;
      last_data_result = 1;
      result_reqs[addr].issued = 1;
      cov_results++;
      kv_out++;
    end else if (is_kv(addr)) begin
      int s = -1;
      int n;
      for (int i = 0; i < AW_SLOTS; i++)
      if (sl_active[i] && addr >= sl_base[i] && addr < sl_base[i] + 32768) s = i;
      if (s < 0) begin
        fail($sformatf("KV burst at %h matches no command", addr));
        return;
      end
      n = int'((addr - sl_base[s]) >> 10);
      if (m_axi_arlen != 8'd15) fail("KV burst length not 16");
      if (n != sl_next[s])
        fail($sformatf("slot %0d burst %0d issued, %0d expected", s, n, sl_next[s]));
      if (n >= PAGE_BURSTS) fail("KV burst beyond the page");
      if (prev_cl_valid != '0) fail("KV burst issued while a control read waited");
      if (!sl_urgent[s] && prev_pause) fail("bulk KV burst issued in pause");
      if (sl_hold[s] && !prev_append_ok[sl_ctx[s]]) fail("hold page read before append_ok");
      if (prev_dr_valid && (prev_dr_urgent || !prev_pause)) begin
        if (prev_dr_urgent && !sl_urgent[s])
          fail("bulk KV burst issued ahead of an urgent result burst");
        if (prev_dr_urgent == sl_urgent[s] && !last_data_result)
          fail("KV burst issued twice in a row while a result burst waited");
      end
      last_data_result = 0;
      if (prev_kv_out + 1 > prev_limit)
        fail($sformatf("KV burst over the limit (%0d out, limit %0d)", prev_kv_out, prev_limit));
      for (int j = 0; j < AW_SLOTS; j++) begin
        if (j != s && prev_elig[j] && ((sl_urgent[j] && !sl_urgent[s]) ||
            (sl_urgent[j] == sl_urgent[s] && sl_accept_t[j] < sl_accept_t[s])))
          fail($sformatf("slot %0d issued ahead of slot %0d", s, j));
      end
      sl_next[s] = n + 1;
      kv_out++;
    end else begin
      if (!ctl_reqs.exists(addr)) begin
        fail($sformatf("control burst at %h was never requested", addr));
        return;
      end
      if (!ctl_reqs[addr].accepted || ctl_reqs[addr].issued)
        fail($sformatf("control burst at %h issued twice or early", addr));
      if (m_axi_arlen != ctl_reqs[addr].beats - 1) fail("control burst length wrong");
      ctl_reqs[addr].issued = 1;
    end
  endtask

  // ---- Address handshake: the slave takes the burst ----
  task automatic take_ar();
    burst_t b;
    longint addr = longint'(m_axi_araddr);
    b.addr = addr;
    b.id = m_axi_arid;
    b.len = m_axi_arlen;
    b.beat = 0;
    b.ready_at = now + rnd(lat_min, lat_max);
    b.order = ar_order++;
    b.err_mask = '0;
    b.dec_mask = '0;
    for (int e = 0; e <= b.len; e++) begin
      if (chance(err_pct)) begin
        b.err_mask[e] = 1'b1;
        b.dec_mask[e] = chance(50);
      end
    end
    b.kv = is_kv(addr);
    b.result = is_result(addr);
    if (b.result) begin
      if (result_reqs.exists(addr)) begin
        b.ctx    = result_reqs[addr].ctx;
        b.buffer = result_reqs[addr].buffer;
        b.offset = result_reqs[addr].offset;
      end
      if (fetch_kv_issue) fail("fetch_kv_issue at a result burst handshake");
    end else if (b.kv) begin
      int s = -1;
      for (int i = 0; i < AW_SLOTS; i++)
      if (sl_active[i] && addr >= sl_base[i] && addr < sl_base[i] + 32768) s = i;
      b.slot  = (s < 0) ? 0 : s;
      b.ctx   = (s < 0) ? 0 : sl_ctx[s];
      b.half  = int'((addr - sl_base[b.slot]) >> 10) / HALF_BURSTS;
      b.qtr   = int'((addr - sl_base[b.slot]) >> 10) / QTR_BURSTS;
      b.burst = int'((addr - sl_base[b.slot]) >> 10) % HALF_BURSTS;
      if (!fetch_kv_issue || fetch_kv_issue_ctx != b.ctx)
        fail("fetch_kv_issue missing at KV handshake");
    end else if (ctl_reqs.exists(addr)) begin
      b.client = ctl_reqs[addr].client;
      b.ctx = ctl_reqs[addr].ctx;
      b.user = ctl_reqs[addr].user;
    end
    id_busy[b.id] = 1;
    bursts.push_back(b);
  endtask

  // ---- Read data channel ----
  task automatic drive_r();
    int ready[$];
    int k;
    beat_t x;
    burst_t b;
    bit err;
    m_axi_rvalid <= 1'b0;
    r_last_sent = 0;
    for (int i = 0; i < bursts.size(); i++) if (bursts[i].ready_at <= now) ready.push_back(i);
    if (ready.size() == 0 || chance(gap_pct)) return;
    k   = ready[rnd(0, ready.size()-1)];
    b   = bursts[k];
    err = b.err_mask[b.beat];
    m_axi_rvalid <= 1'b1;
    m_axi_rid <= AW_ID_W'(b.id);
    m_axi_rdata <= pattern(b.addr + 64 * b.beat);
    m_axi_rresp <= err ? (b.dec_mask[b.beat] ? AW_RESP_DECERR : AW_RESP_SLVERR) : AW_RESP_OKAY;
    m_axi_rlast <= (b.beat == b.len);
    if (err && b.dec_mask[b.beat]) cov_dec++;
    if (err && b.kv) cov_kv_err++;
    if (err && b.result) cov_result_err++;
    if (err && !b.kv && !b.result) cov_ctl_err++;
    if (last_burst_id != b.id && last_burst_id >= 0 && b.beat != 0) cov_interleave++;
    last_burst_id = b.id;
    x.kv = b.kv;
    x.result = b.result;
    x.buffer = b.buffer;
    x.word = b.offset + b.beat;
    x.client = b.client;
    x.ctx = b.ctx;
    x.user = b.user;
    x.beat = b.beat;
    x.last = (b.beat == b.len);
    x.err = err;
    x.data = pattern(b.addr + 64 * b.beat);
    x.slot = b.slot;
    x.half = b.half;
    x.qtr = b.qtr;
    x.buf_addr = 16 * b.burst + b.beat;
    x.t = now + 1;
    expq.push_back(x);
    if (x.last) begin
      for (int i = 0; i < bursts.size(); i++) if (bursts[i].order < b.order) cov_out_of_order++;
      r_last_sent = 1;
      r_last_data = b.kv || b.result;
      r_last_id   = b.id;
      bursts.delete(k);
    end else begin
      bursts[k].beat++;
    end
  endtask

  // ---- Beat delivered to a client or to the buffer ----
  task automatic check_beat();
    beat_t x;
    if (expq.size() == 0) begin
      fail("beat delivered that was never returned");
      return;
    end
    x = expq.pop_front();
    if (x.result) begin
      if (!fetch_mbuf_wr_en) fail("result beat not routed to the partial buffers");
      else begin
        if (fetch_mbuf_wr_buf != x.buffer || fetch_mbuf_wr_addr != x.word)
          fail($sformatf(
               "result beat at buffer %0d word %0d, expected %0d %0d",
               fetch_mbuf_wr_buf,
               fetch_mbuf_wr_addr,
               x.buffer,
               x.word
               ));
        if (fetch_mbuf_wr_data !== x.data) fail("result beat data wrong");
        if (fetch_mbuf_wr_err != x.err) fail("result beat error flag wrong");
      end
      if (x.last) ctx_result_pend[x.ctx]--;
    end else if (x.kv) begin
      if (!fetch_buf_wr_en) fail("KV beat routed to a client");
      if (fetch_buf_wr_slot != x.slot || fetch_buf_wr_half != x.half || fetch_buf_wr_addr != x.buf_addr)
        fail($sformatf(
             "buffer write at slot %0d half %0d addr %0d, expected %0d %0d %0d",
             fetch_buf_wr_slot,
             fetch_buf_wr_half,
             fetch_buf_wr_addr,
             x.slot,
             x.half,
             x.buf_addr
             ));
      if (fetch_buf_wr_data !== x.data) fail("buffer write data wrong");
      if (x.err) sl_err[x.slot][x.qtr] = 1;
      if (x.last) begin
        sl_ret[x.slot][x.qtr]++;
        if (sl_ret[x.slot][x.qtr] == QTR_BURSTS) begin
          sl_closed[x.slot][x.qtr]  = 1;
          sl_ready_t[x.slot][x.qtr] = now;
        end
      end
    end else begin
      cov_ctl_beats++;
      if (fetch_rd_valid != (1 << x.client))
        fail($sformatf("beat for client %0d routed to %b", x.client, fetch_rd_valid));
      if (fetch_rd_data !== x.data) fail("control beat data wrong");
      if (fetch_rd_err != x.err) fail("control beat error flag wrong");
      if (fetch_rd_last != x.last) fail("control beat last flag wrong");
      if (fetch_rd_ctx != x.ctx || fetch_rd_user != x.user || fetch_rd_beat != x.beat)
        fail($sformatf(
             "control beat ctx/user/beat %0d/%0d/%0d, expected %0d/%0d/%0d",
             fetch_rd_ctx,
             fetch_rd_user,
             fetch_rd_beat,
             x.ctx,
             x.user,
             x.beat
             ));
      if (x.last) ctx_ctl_pend[x.ctx]--;
    end
  endtask

  // ---- Quarter close pulse ----
  // A quarter closes when its last burst is back, or at once with an error
  // when the append of its hold page failed before any burst. Closed
  // quarters are reported lowest index {slot, quarter} first.
  task automatic check_qtr();
    int s = fetch_qtr_slot;
    int q = fetch_qtr_sel;
    bit failed = sl_hold[s] && ap_state[sl_ctx[s]] == 3 && sl_next[s] == 0;
    bit contended;
    if (!sl_active[s] || sl_done[s][q]) begin
      fail($sformatf("close of slot %0d quarter %0d twice or unused", s, q));
      return;
    end
    if (!failed && sl_ret[s][q] != QTR_BURSTS)
      fail($sformatf("slot %0d quarter %0d closed early", s, q));
    if (failed && sl_ret[s][q] != 0)
      fail($sformatf("cancelled quarter %0d of slot %0d was read", q, s));
    if (fetch_qtr_err != (failed || sl_err[s][q]))
      fail($sformatf(
           "slot %0d quarter %0d error %0d, expected %0d",
           s,
           q,
           fetch_qtr_err,
           failed || sl_err[s][q]
           ));
    contended = 0;
    for (int t = 0; t < AW_SLOTS * AW_QTRS; t++) begin
      int ts = t / AW_QTRS;
      int tq = t % AW_QTRS;
      if (t == s * AW_QTRS + q || !sl_active[ts] || !sl_closed[ts][tq] || sl_done[ts][tq]) continue;
      if (t < s * AW_QTRS + q && now - sl_ready_t[ts][tq] >= 2)
        fail($sformatf("slot %0d quarter %0d reported ahead of slot %0d quarter %0d", s, q, ts, tq
             ));
      contended = 1;
    end
    cov_contended += contended;
    if (failed) cov_append_fail++;
    sl_done[s][q] = 1;
    cov_quarters++;
    if (sl_done[s][0] && sl_done[s][1] && sl_done[s][2] && sl_done[s][3]) begin
      sl_active[s] = 0;
      if (sl_hold[s]) begin
        if (ap_state[sl_ctx[s]] == 2) cov_append_ok++;
        ap_state[sl_ctx[s]] = 0;
        append_ok[sl_ctx[s]]   <= 1'b0;
        append_fail[sl_ctx[s]] <= 1'b0;
      end
    end
  endtask

  task automatic check_qtr_deadline();
    for (int s = 0; s < AW_SLOTS; s++) begin
      for (int q = 0; q < AW_QTRS; q++) begin
        if (sl_active[s] && !sl_done[s][q] && sl_ret[s][q] == QTR_BURSTS &&
            now - sl_ready_t[s][q] > QTR_DEADLINE)
          fail($sformatf("slot %0d quarter %0d never reported", s, q));
      end
      if (sl_active[s] && sl_hold[s] && ap_state[sl_ctx[s]] == 3 && sl_next[s] == 0 &&
          !(sl_done[s][0] && sl_done[s][1] && sl_done[s][2] && sl_done[s][3]) &&
          now - ap_fail_t[sl_ctx[s]] > QTR_DEADLINE)
        fail($sformatf("slot %0d not closed after append_fail", s));
    end
  endtask

  // ---- Command accepted ----
  task automatic accept_cmd();
    int s = sched_kv_slot;
    if (sl_active[s]) fail("command accepted for a busy slot");
    sl_active[s] = 1;
    sl_base[s] = longint'(sched_kv_addr);
    sl_ctx[s] = sched_kv_ctx;
    sl_urgent[s] = sched_kv_urgent;
    sl_hold[s] = sched_kv_hold;
    sl_next[s] = 0;
    sl_accept_t[s] = now;
    for (int q = 0; q < AW_QTRS; q++) begin
      sl_ret[s][q]    = 0;
      sl_err[s][q]    = 0;
      sl_done[s][q]   = 0;
      sl_closed[s][q] = 0;
    end
    if (sched_kv_hold) begin
      ap_state[sched_kv_ctx] = 1;
      ap_outcome_ok[sched_kv_ctx] = chance(60);
      ap_due[sched_kv_ctx] = now + (chance(20) ? 0 : rnd(1, 400));
    end
    sched_kv_valid <= 1'b0;
  endtask

  // ==========================================================================
  // ---- Stimulus ----
  // ==========================================================================
  task automatic issue_request(int c);
    longint addr;
    ctl_req_t r;
    int offset = rnd(0, 63);
    int beats = rnd(1, 16);
    if (offset + beats > 64) offset = 64 - beats;
    addr = CTL_REGION | (longint'(ctl_seq++) << 12) | (longint'(offset) << 6);
    r.client = c;
    r.ctx = rnd(0, AW_CTX_NUM - 1);
    r.urgent = chance(urgent_pct);
    r.user = (c == AW_CL_MASK && chance(50)) ? 0 : rnd(0, 255);
    r.beats = beats;
    r.accepted = 0;
    r.issued = 0;
    ctl_reqs[addr] = r;
    cl_valid[c] <= 1'b1;
    cl_addr[c] <= addr[AW_ADDR_W-1:0];
    cl_beats[c] <= AW_BEATS_W'(beats);
    cl_ctx[c] <= AW_CTX_W'(r.ctx);
    cl_urgent[c] <= r.urgent;
    cl_user[c] <= AW_USER_W'(r.user);
    if (c == AW_CL_MASK) mask_ahead <= chance(50);
  endtask

  task automatic drive_clients();
    for (int c = 0; c < AW_CLIENTS; c++) begin
      if (cl_valid[c] && fetch_rd_ready[c]) begin
        cl_valid[c] <= 1'b0;
      end
      if (cl_valid[c] && !fetch_rd_ready[c]) continue;
      if (traffic && chance(req_pct)) issue_request(c);
    end
  endtask

  // ---- Merge result bursts ----
  // Every request stays inside one 4 KiB line of its own, as aw_merge splits
  // its bursts there.
  task automatic issue_result();
    result_req_t r;
    longint addr;
    int beats = rnd(1, 16);
    int offset = rnd(0, 64 - beats);
    addr = MERGE_REGION | (longint'(result_seq++) << 12) | (longint'(offset) << 6);
    r.ctx = rnd(0, AW_CTX_NUM - 1);
    r.urgent = chance(urgent_pct);
    r.buffer = rnd(0, AW_MERGE_BUFS - 1);
    r.offset = offset;
    r.beats = beats;
    r.granted = 0;
    r.issued = 0;
    result_reqs[addr] = r;
    merge_dr_valid <= 1'b1;
    merge_dr_addr <= addr[AW_ADDR_W-1:0];
    merge_dr_beats <= AW_BEATS_W'(beats);
    merge_dr_ctx <= AW_CTX_W'(r.ctx);
    merge_dr_urgent <= r.urgent;
    merge_dr_buf <= AW_MERGE_BUF_W'(r.buffer);
    merge_dr_offset <= AW_MERGE_BUF_ADDR_W'(offset);
  endtask

  task automatic drive_result();
    if (merge_dr_valid && fetch_dr_ready) merge_dr_valid <= 1'b0;
    else if (merge_dr_valid) return;
    if (traffic && chance(result_pct)) issue_result();
  endtask

  task automatic drive_cmd();
    int free [$];
    int s;
    int c;
    bit hold;
    if (sched_kv_valid && !fetch_kv_ready) return;
    if (!traffic || !chance(cmd_pct)) return;
    for (int i = 0; i < AW_SLOTS; i++) if (!sl_active[i]) free.push_back(i);
    if (free.size() == 0) return;
    s = free[rnd(0, free.size()-1)];
    c = rnd(0, AW_CTX_NUM - 1);
    hold = chance(hold_pct) && ap_state[c] == 0;
    for (int i = 0; i < AW_SLOTS; i++) if (sl_active[i] && sl_hold[i] && sl_ctx[i] == c) hold = 0;
    sched_kv_valid <= 1'b1;
    sched_kv_slot <= AW_SLOT_W'(s);
    sched_kv_ctx <= AW_CTX_W'(c);
    sched_kv_addr <= AW_ADDR_W'(KV_REGION | (longint'(page_seq++) << 15));
    sched_kv_urgent <= chance(urgent_pct);
    sched_kv_hold <= hold;
  endtask

  // ==========================================================================
  // ---- Phases ----
  // ==========================================================================
  initial begin
    cl_valid = '0;
    cl_urgent = '0;
    sched_kv_valid = 1'b0;
    merge_dr_valid = 1'b0;
    merge_dr_urgent = 1'b0;
    sched_bulk_pause = 1'b0;
    append_ok = '0;
    append_fail = '0;
    m_axi_rvalid = 1'b0;
    m_axi_arready = 1'b0;
    csr_kv_inflight = 6'd16;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    reset_at = 0;

    // mixed traffic, reset in mid-traffic
    run_phase("mixed", cycles / 4, 16, 20, 300, 1, 10, 2);
    mid_reset();
    run_phase("mixed after reset", cycles / 8, 16, 20, 300, 1, 10, 2);

    // every tag busy: long latency, limit 32
    arready_pct = 100;
    run_phase("all tags busy", cycles / 4, 32, 350, 400, 8, 30, 3);
    arready_pct = 80;

    // KV pages back to back, no control or merge traffic
    result_pct  = 0;
    run_phase("pages only", cycles / 8, 16, 20, 120, 0, 60, 2);
    result_pct = 20;

    // one KV burst at a time, bulk pause toggling
    pause_pct  = 50;
    run_phase("limit 1 with pause", cycles / 8, 1, 10, 100, 1, 40, 2);

    // limit changes under traffic
    for (int k = 0; k < 8; k++) begin
      run_phase("limit change", cycles / 32, rnd(1, 32), 50, 250, 1, 20, 3);
    end
    pause_pct = 0;

    // drain
    traffic = 0;
    sched_bulk_pause = 1'b0;
    begin
      int waited;
      waited = 0;
      while ((bursts.size() > 0 || expq.size() > 0 || cl_valid != '0 || sched_kv_valid ||
              merge_dr_valid ||
              busy_slots() > 0) && waited < DRAIN_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      repeat (4) @(posedge clk);
      if (waited >= DRAIN_LIMIT) fail("traffic did not drain");
    end
    if (fetch_ctx_busy != '0) fail("context busy after drain");
    for (int c = 0; c < AW_CTX_NUM; c++)
    if (ctx_ctl_pend[c] != 0 || ctx_result_pend[c] != 0) fail("reads never completed");

    // ---- Coverage goals ----
    $display("max outstanding %0d, full for %0d cycles, out of order %0d, interleaved %0d",
             max_out, full_cycles, cov_out_of_order, cov_interleave);
    $display("errors injected: control %0d, KV %0d, DECERR %0d; appends ok %0d failed %0d",
             cov_ctl_err, cov_kv_err, cov_dec, cov_append_ok, cov_append_fail);
    $display(
        "pause waits %0d, limit waits %0d, quarters %0d, control beats %0d, urgent first %0d, resets %0d",
        cov_paused_wait, cov_limit_wait, cov_quarters, cov_ctl_beats, cov_urgent_first, cov_resets);
    $display("closes with another quarter waiting to be reported %0d", cov_contended);
    $display("later mask bursts passed %0d", cov_mask_later);
    $display("result bursts %0d, errors %0d, turns %0d, urgent over bulk KV %0d, paused %0d",
             cov_results, cov_result_err, cov_result_turns, cov_result_urgent, cov_result_paused);
    if (max_out != AW_RD_TAGS) fail("never held all 32 tags busy");
    if (cov_ctl_err == 0 || cov_kv_err == 0 || cov_dec == 0) fail("error injection not exercised");
    if (cov_append_ok == 0 || cov_append_fail == 0) fail("append outcomes not exercised");
    if (cov_out_of_order == 0 || cov_interleave == 0) fail("returns never out of order");
    if (cov_paused_wait == 0) fail("bulk pause never held a burst");
    if (cov_limit_wait == 0) fail("KV limit never held a burst");
    if (cov_urgent_first == 0) fail("urgent grant never exercised");
    if (cov_mask_later == 0) fail("later mask burst never waited behind another client");
    if (cov_quarters < 80) fail("too few page quarters filled");
    if (cov_contended == 0) fail("quarter closes never met");
    if (cov_results < 100) fail("too few merge result bursts");
    if (cov_result_err == 0) fail("no error on a result beat");
    if (cov_result_turns == 0) fail("a slot and aw_merge never took turns");
    if (cov_result_urgent == 0) fail("urgent result burst never passed a bulk KV burst");
    if (cov_result_paused == 0) fail("bulk pause never held a result burst");

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_aw_fetch failed");
    end
    $finish;
  end

  function automatic int busy_slots();
    int n = 0;
    for (int s = 0; s < AW_SLOTS; s++) n += sl_active[s];
    return n;
  endfunction

  task automatic run_phase(string name, int length, int limit, int lmin, int lmax, int rpct,
                           int cpct, int epct);
    csr_kv_inflight = AW_KV_INFLIGHT_W'(limit);
    lat_min = lmin;
    lat_max = lmax;
    req_pct = rpct;
    cmd_pct = cpct;
    err_pct = epct;
    $display("%0t phase %s: %0d cycles, limit %0d, latency %0d-%0d", $time, name, length, limit,
             lmin, lmax);
    for (int t = 0; t < length; t++) begin
      @(posedge clk);
      if (pause_pct > 0 && t % 64 == 0) sched_bulk_pause <= chance(pause_pct);
      if (pause_pct == 0) sched_bulk_pause <= 1'b0;
    end
  endtask

  task automatic mid_reset();
    @(posedge clk);
    cov_resets++;
    in_reset   = 1;
    reset_left = 5;
    wait (!in_reset);
  endtask

  // ---- Waits for coverage ----
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      bit waiting_bulk;
      bit waiting_any;
      waiting_bulk = 0;
      waiting_any  = 0;
      for (int s = 0; s < AW_SLOTS; s++) begin
        if (sl_active[s] && sl_next[s] < PAGE_BURSTS && !sl_urgent[s] && !sl_hold[s])
          waiting_bulk = 1;
        if (sl_active[s] && sl_next[s] < PAGE_BURSTS && !sl_hold[s]) waiting_any = 1;
      end
      if (sched_bulk_pause && waiting_bulk) cov_paused_wait++;
      if (sched_bulk_pause && merge_dr_valid && !merge_dr_urgent) cov_result_paused++;
      if (waiting_any && kv_out >= csr_kv_inflight && cl_valid == '0) cov_limit_wait++;
    end
  end

  initial begin
    #(64'd200_000_000);
    $display("TEST FAILED (timeout)");
    $fatal(1, "tb_aw_fetch timeout");
  end

endmodule
