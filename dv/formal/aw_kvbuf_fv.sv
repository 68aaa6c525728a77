// ============================================================================
// aw_kvbuf_fv.sv : Formal harness for page buffer ownership
// ============================================================================

module aw_kvbuf_fv #(
    parameter bit ALLOC_ASSUMED = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         sched_alloc,
    input logic [  1:0] sched_alloc_slot,
    input logic         fetch_buf_wr_en,
    input logic [  1:0] fetch_buf_wr_slot,
    input logic         fetch_buf_wr_half,
    input logic [  7:0] fetch_buf_wr_addr,
    input logic [511:0] fetch_buf_wr_data,
    input logic         fetch_half_done,
    input logic [  1:0] fetch_half_slot,
    input logic         fetch_half_sel,
    input logic         fetch_half_err,
    input logic         qk_buf_rd_en,
    input logic [  1:0] qk_buf_rd_slot,
    input logic [  7:0] qk_buf_rd_addr,
    input logic         qk_k_release,
    input logic [  1:0] qk_k_release_slot,
    input logic         pv_buf_rd_en,
    input logic [  1:0] pv_buf_rd_slot,
    input logic [  7:0] pv_buf_rd_addr,
    input logic         pv_v_release,
    input logic [  1:0] pv_v_release_slot,

    output logic [3:0] kvbuf_slot_free
);

  localparam int SLOTS = 4;
  localparam int HALVES = 2 * SLOTS;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] COMPUTING = 2'd2;

  logic [  3:0] kvbuf_k_ready;
  logic [  3:0] kvbuf_v_ready;
  logic [  3:0] kvbuf_k_err;
  logic [  3:0] kvbuf_v_err;
  logic [511:0] kvbuf_k_rdata;
  logic [511:0] kvbuf_v_rdata;

  aw_kvbuf #(
      .VARIANT(0)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_alloc      (sched_alloc),
      .sched_alloc_slot (sched_alloc_slot),
      .kvbuf_slot_free  (kvbuf_slot_free),
      .fetch_buf_wr_en  (fetch_buf_wr_en),
      .fetch_buf_wr_slot(fetch_buf_wr_slot),
      .fetch_buf_wr_half(fetch_buf_wr_half),
      .fetch_buf_wr_addr(fetch_buf_wr_addr),
      .fetch_buf_wr_data(fetch_buf_wr_data),
      .fetch_half_done  (fetch_half_done),
      .fetch_half_slot  (fetch_half_slot),
      .fetch_half_sel   (fetch_half_sel),
      .fetch_half_err   (fetch_half_err),
      .kvbuf_k_ready    (kvbuf_k_ready),
      .kvbuf_v_ready    (kvbuf_v_ready),
      .kvbuf_k_err      (kvbuf_k_err),
      .kvbuf_v_err      (kvbuf_v_err),
      .qk_buf_rd_en     (qk_buf_rd_en),
      .qk_buf_rd_slot   (qk_buf_rd_slot),
      .qk_buf_rd_addr   (qk_buf_rd_addr),
      .kvbuf_k_rdata    (kvbuf_k_rdata),
      .qk_k_release     (qk_k_release),
      .qk_k_release_slot(qk_k_release_slot),
      .pv_buf_rd_en     (pv_buf_rd_en),
      .pv_buf_rd_slot   (pv_buf_rd_slot),
      .pv_buf_rd_addr   (pv_buf_rd_addr),
      .kvbuf_v_rdata    (kvbuf_v_rdata),
      .pv_v_release     (pv_v_release),
      .pv_v_release_slot(pv_v_release_slot)
  );

  // ---- Reset at the first cycle ----
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

  // ---- Owner state of the unit ----
  // Half h is slot h/2, K for even h and V for odd h.
  logic [HALVES-1:0][1:0] state;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      state[2*slot]   = dut.k_state_q[2*slot+:2];
      state[2*slot+1] = dut.v_state_q[2*slot+:2];
    end
  end

  wire [2:0] wr_half = {fetch_buf_wr_slot, fetch_buf_wr_half};
  wire [2:0] done_half = {fetch_half_slot, fetch_half_sel};
  wire [2:0] k_rd_half = {qk_buf_rd_slot, 1'b0};
  wire [2:0] v_rd_half = {pv_buf_rd_slot, 1'b1};
  wire [2:0] k_rel_half = {qk_k_release_slot, 1'b0};
  wire [2:0] v_rel_half = {pv_v_release_slot, 1'b1};

  // ---- Writer's view ----
  // aw_fetch holds both halves from the KV command, which transfers in the
  // allocating cycle, until it reports each half done.
  logic [HALVES-1:0] fetch_holds;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_holds <= '0;
    end else begin
      if (fetch_half_done) fetch_holds[done_half] <= 1'b0;
      if (sched_alloc) begin
        fetch_holds[{sched_alloc_slot, 1'b0}] <= 1'b1;
        fetch_holds[{sched_alloc_slot, 1'b1}] <= 1'b1;
      end
    end
  end

  // ---- Readers' view ----
  // A half counts as read from the array's first read until its release.
  logic [HALVES-1:0] reading;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      if (qk_buf_rd_en) reading[k_rd_half] <= 1'b1;
      if (pv_buf_rd_en) reading[v_rd_half] <= 1'b1;
      if (qk_k_release) reading[k_rel_half] <= 1'b0;
      if (pv_v_release) reading[v_rel_half] <= 1'b0;
    end
  end

  // ---- Previous cycle ----
  logic                   past_run;
  logic [HALVES-1:0][1:0] past_state;
  logic [HALVES-1:0]      past_release;

  always @(posedge clk) begin
    past_run <= rst_n;
    for (int half = 0; half < HALVES; half++) begin
      past_state[half] <= state[half];
      past_release[half] <= (qk_k_release && k_rel_half == half) ||
          (pv_v_release && v_rel_half == half);
    end
  end

  // ---- Client contract ----
  // aw_fetch writes and completes only halves it holds, the arrays read and
  // release only halves shown ready, and aw_sched allocates a free slot.
  always @* begin
    if (rst_n) begin
      assume (!fetch_buf_wr_en || fetch_holds[wr_half]);
      assume (!fetch_half_done || fetch_holds[done_half]);
      assume (!qk_buf_rd_en || kvbuf_k_ready[qk_buf_rd_slot]);
      assume (!pv_buf_rd_en || kvbuf_v_ready[pv_buf_rd_slot]);
      assume (!qk_k_release || kvbuf_k_ready[qk_k_release_slot]);
      assume (!pv_v_release || kvbuf_v_ready[pv_v_release_slot]);
      if (ALLOC_ASSUMED) assume (!sched_alloc || kvbuf_slot_free[sched_alloc_slot]);
    end
  end

  // ---- Transfers only in the owner's state ----
  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !sched_alloc ||
                   (state[{sched_alloc_slot, 1'b0}] == FREE && state[{sched_alloc_slot, 1'b1}] == FREE));

  a_write_filling :
  assert property (@(posedge clk) !rst_n || !fetch_buf_wr_en || state[wr_half] == FILLING);

  a_done_filling :
  assert property (@(posedge clk) !rst_n || !fetch_half_done || state[done_half] == FILLING);

  a_k_read_computing :
  assert property (@(posedge clk) !rst_n || !qk_buf_rd_en || state[k_rd_half] == COMPUTING);

  a_v_read_computing :
  assert property (@(posedge clk) !rst_n || !pv_buf_rd_en || state[v_rd_half] == COMPUTING);

  // ---- No refill while an array reads ----
  a_no_refill_write :
  assert property (@(posedge clk) !rst_n || !fetch_buf_wr_en || !reading[wr_half]);

  a_no_refill_alloc :
  assert property (@(posedge clk) !rst_n || !sched_alloc ||
                   (!reading[{sched_alloc_slot, 1'b0}] && !reading[{sched_alloc_slot, 1'b1}]));

  for (genvar half = 0; half < HALVES; half++) begin : g_half

    // ---- One owner per half ----
    // The state is one of the three codes, FILLING exactly while aw_fetch
    // holds the half, and a half being read is never held by aw_fetch.
    a_one_owner_state :
    assert property (@(posedge clk) !rst_n ||
                     state[half] == FREE || state[half] == FILLING || state[half] == COMPUTING);

    a_one_owner_writer :
    assert property (@(posedge clk) !rst_n || fetch_holds[half] == (state[half] == FILLING));

    a_one_owner_reader :
    assert property (@(posedge clk) !rst_n || !reading[half] || state[half] == COMPUTING);

    // ---- COMPUTING left only by release ----
    a_computing_release :
    assert property (@(posedge clk) !rst_n || !past_run || past_state[half] != COMPUTING ||
                     state[half] == COMPUTING || (past_release[half] && state[half] == FREE));

  end

  // ---- Reachability ----
  // A slot is allocated again after both halves went through a whole fill,
  // read and release, so the contract above leaves the full cycle open.
  logic [HALVES-1:0] recycled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recycled <= '0;
    end else begin
      if (qk_k_release && reading[k_rel_half]) recycled[k_rel_half] <= 1'b1;
      if (pv_v_release && reading[v_rel_half]) recycled[v_rel_half] <= 1'b1;
    end
  end

  c_recycled :
  cover property (@(posedge clk) rst_n && sched_alloc &&
                  recycled[{sched_alloc_slot, 1'b0}] && recycled[{sched_alloc_slot, 1'b1}]);

  // A half that ended with an error can still be released
  c_error_release :
  cover property (@(posedge clk) rst_n && qk_k_release && kvbuf_k_err[qk_k_release_slot] &&
                  pv_v_release && kvbuf_v_err[pv_v_release_slot]);

  c_write_read :
  cover property (@(posedge clk) rst_n && fetch_buf_wr_en && qk_buf_rd_en && pv_buf_rd_en);

  // ---- Outputs follow the state ----
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_outputs :
    assert property (@(posedge clk) !rst_n ||
                     (kvbuf_slot_free[slot] == (state[2*slot] == FREE && state[2*slot+1] == FREE) &&
                      kvbuf_k_ready[slot] == (state[2*slot] == COMPUTING) &&
                      kvbuf_v_ready[slot] == (state[2*slot+1] == COMPUTING)));

    // ---- Error flags ----
    // The flag of a half is clear while aw_fetch fills it
    a_error_clear_filling :
    assert property (@(posedge clk) !rst_n ||
                     ((state[2*slot] != FILLING || !kvbuf_k_err[slot]) &&
                      (state[2*slot+1] != FILLING || !kvbuf_v_err[slot])));
  end

endmodule
