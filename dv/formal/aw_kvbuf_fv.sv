// ============================================================================
// aw_kvbuf_fv.sv : Formal harness for quarter buffer ownership
// ============================================================================

module aw_kvbuf_fv #(
    parameter int VARIANT       = 0,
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
    input logic         fetch_qtr_done,
    input logic [  1:0] fetch_qtr_slot,
    input logic [  1:0] fetch_qtr_sel,
    input logic         fetch_qtr_err,
    input logic         qk_buf_rd_en,
    input logic [  1:0] qk_buf_rd_slot,
    input logic [  7:0] qk_buf_rd_addr,
    input logic         qk_k_release,
    input logic [  1:0] qk_k_release_slot,
    input logic [  1:0] qk_k_release_part,
    input logic         qk_k_release_drop,
    input logic         pv_buf_rd_en,
    input logic [  1:0] pv_buf_rd_slot,
    input logic [  7:0] pv_buf_rd_addr,
    input logic         pv_v_release,
    input logic [  1:0] pv_v_release_slot,
    input logic [  1:0] pv_v_release_part,
    input logic         pv_v_release_drop,

    output logic [3:0] kvbuf_slot_free
);

  localparam int SLOTS = 4;
  localparam int QTRS = 4 * SLOTS;
  localparam int QTR_BIT = (VARIANT != 0) ? 6 : 7;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] COMPUTING = 2'd2;

  logic [  7:0] kvbuf_k_ready;
  logic [  7:0] kvbuf_v_ready;
  logic [  7:0] kvbuf_k_err;
  logic [  7:0] kvbuf_v_err;
  logic [511:0] kvbuf_k_rdata;
  logic [511:0] kvbuf_v_rdata;

  aw_kvbuf #(
      .VARIANT(VARIANT)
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
      .fetch_qtr_done   (fetch_qtr_done),
      .fetch_qtr_slot   (fetch_qtr_slot),
      .fetch_qtr_sel    (fetch_qtr_sel),
      .fetch_qtr_err    (fetch_qtr_err),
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
      .qk_k_release_part(qk_k_release_part),
      .qk_k_release_drop(qk_k_release_drop),
      .pv_buf_rd_en     (pv_buf_rd_en),
      .pv_buf_rd_slot   (pv_buf_rd_slot),
      .pv_buf_rd_addr   (pv_buf_rd_addr),
      .kvbuf_v_rdata    (kvbuf_v_rdata),
      .pv_v_release     (pv_v_release),
      .pv_v_release_slot(pv_v_release_slot),
      .pv_v_release_part(pv_v_release_part),
      .pv_v_release_drop(pv_v_release_drop)
  );

  // ---- Reset at the first cycle ----
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

  // ---- Owner state of the unit ----
  // Quarter q is {slot, half, part}, the index of the unit's own registers.
  logic [QTRS-1:0][1:0] state;

  always_comb begin
    for (int q = 0; q < QTRS; q++) begin
      state[q] = dut.qtr_state_q[2*q+:2];
    end
  end

  // ---- Quarters named by the ports ----
  wire [3:0] wr_q = {fetch_buf_wr_slot, fetch_buf_wr_half, fetch_buf_wr_addr[QTR_BIT]};
  wire [3:0] done_q = {fetch_qtr_slot, fetch_qtr_sel};
  wire [3:0] k_rd_q = {qk_buf_rd_slot, 1'b0, qk_buf_rd_addr[QTR_BIT]};
  wire [3:0] v_rd_q = {pv_buf_rd_slot, 1'b1, pv_buf_rd_addr[QTR_BIT]};
  wire [2:0] k_rd_out = {qk_buf_rd_slot, qk_buf_rd_addr[QTR_BIT]};
  wire [2:0] v_rd_out = {pv_buf_rd_slot, pv_buf_rd_addr[QTR_BIT]};

  logic [QTRS-1:0] alloc_hit;
  logic [QTRS-1:0] done_hit;
  logic [QTRS-1:0] release_hit;
  logic [QTRS-1:0] drop_hit;
  logic [QTRS-1:0] ready;
  logic [QTRS-1:0] err_out;

  always_comb begin
    for (int q = 0; q < QTRS; q++) begin
      alloc_hit[q] = sched_alloc && (sched_alloc_slot == q / 4);
      done_hit[q]  = fetch_qtr_done && (done_q == q);
      if ((q / 2) % 2 == 0) begin
        release_hit[q] = qk_k_release && (qk_k_release_slot == q / 4) && qk_k_release_part[q%2];
        drop_hit[q]    = release_hit[q] && qk_k_release_drop;
        ready[q]       = kvbuf_k_ready[2*(q/4)+q%2];
        err_out[q]     = kvbuf_k_err[2*(q/4)+q%2];
      end else begin
        release_hit[q] = pv_v_release && (pv_v_release_slot == q / 4) && pv_v_release_part[q%2];
        drop_hit[q]    = release_hit[q] && pv_v_release_drop;
        ready[q]       = kvbuf_v_ready[2*(q/4)+q%2];
        err_out[q]     = kvbuf_v_err[2*(q/4)+q%2];
      end
    end
  end

  // ---- Clients' view ----
  // aw_fetch holds a quarter from the allocation to its close, dropped or
  // not. The array owns it from the allocation to its release. A drop
  // release before the close leaves it pending at aw_fetch.
  logic [QTRS-1:0] holds;
  logic [QTRS-1:0] live;
  logic [QTRS-1:0] drop_pend;
  logic [QTRS-1:0] err_seen;
  logic [QTRS-1:0] reading;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holds     <= '0;
      live      <= '0;
      drop_pend <= '0;
      err_seen  <= '0;
      reading   <= '0;
    end else begin
      for (int q = 0; q < QTRS; q++) begin
        if (alloc_hit[q]) begin
          holds[q]     <= 1'b1;
          live[q]      <= 1'b1;
          drop_pend[q] <= 1'b0;
          err_seen[q]  <= 1'b0;
        end else begin
          if (done_hit[q]) begin
            holds[q]     <= 1'b0;
            drop_pend[q] <= 1'b0;
            err_seen[q]  <= fetch_qtr_err;
          end else if (drop_hit[q] && holds[q]) begin
            drop_pend[q] <= 1'b1;
          end
          if (release_hit[q]) live[q] <= 1'b0;
        end
        if (release_hit[q]) begin
          reading[q] <= 1'b0;
        end else if ((qk_buf_rd_en && k_rd_q == q) || (pv_buf_rd_en && v_rd_q == q)) begin
          reading[q] <= 1'b1;
        end
      end
    end
  end

  // ---- Previous cycle ----
  logic                 past_run;
  logic [QTRS-1:0][1:0] past_state;
  logic [QTRS-1:0]      past_done;
  logic [QTRS-1:0]      past_release;
  logic [QTRS-1:0]      past_drop_close;

  always @(posedge clk) begin
    past_run        <= rst_n;
    past_state      <= state;
    past_done       <= done_hit;
    past_release    <= release_hit;
    past_drop_close <= done_hit & (drop_pend | drop_hit);
  end

  // ---- Client contract ----
  // aw_fetch writes and closes only quarters it holds. An array reads only
  // quarters shown ready without error, releases each quarter once, and
  // names only ready quarters in a plain release. A late beat of a dropped
  // quarter may still arrive up to its close.
  logic release_legal;

  always_comb begin
    release_legal = 1'b1;
    for (int q = 0; q < QTRS; q++) begin
      if (release_hit[q] && !live[q]) release_legal = 1'b0;
      if (release_hit[q] && !drop_hit[q] && !ready[q]) release_legal = 1'b0;
    end
  end

  always @* begin
    if (rst_n) begin
      assume (!fetch_buf_wr_en || holds[wr_q]);
      assume (!fetch_qtr_done || holds[done_q]);
      assume (!qk_buf_rd_en || (kvbuf_k_ready[k_rd_out] && !kvbuf_k_err[k_rd_out] && live[k_rd_q]));
      assume (!pv_buf_rd_en || (kvbuf_v_ready[v_rd_out] && !kvbuf_v_err[v_rd_out] && live[v_rd_q]));
      assume (release_legal);
      if (ALLOC_ASSUMED) assume (!sched_alloc || kvbuf_slot_free[sched_alloc_slot]);
    end
  end

  // ---- Allocation ----
  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !sched_alloc ||
                   state[4*sched_alloc_slot+:4] == {4{FREE}});

  // Every quarter of the slot was closed and released since its last
  // allocation, and the contract allows one release, so it had exactly one.
  a_alloc_released :
  assert property (@(posedge clk) !rst_n || !sched_alloc ||
                   (live[4*sched_alloc_slot+:4] == 4'd0 && holds[4*sched_alloc_slot+:4] == 4'd0));

  // ---- Writes only while FILLING ----
  a_write_filling :
  assert property (@(posedge clk) !rst_n || !fetch_buf_wr_en || state[wr_q] == FILLING);

  a_write_not_free :
  assert property (@(posedge clk) !rst_n || !fetch_buf_wr_en ||
                   (state[wr_q] != FREE && !kvbuf_slot_free[fetch_buf_wr_slot]));

  a_done_filling :
  assert property (@(posedge clk) !rst_n || !fetch_qtr_done || state[done_q] == FILLING);

  // ---- Reads only while COMPUTING without error ----
  a_k_read_computing :
  assert property (@(posedge clk) !rst_n || !qk_buf_rd_en || state[k_rd_q] == COMPUTING);

  a_v_read_computing :
  assert property (@(posedge clk) !rst_n || !pv_buf_rd_en || state[v_rd_q] == COMPUTING);

  // The arrays read only quarters shown without error, so these hold when
  // the error output keeps the error of the close.
  a_k_read_clean :
  assert property (@(posedge clk) !rst_n || !qk_buf_rd_en || !err_seen[k_rd_q]);

  a_v_read_clean :
  assert property (@(posedge clk) !rst_n || !pv_buf_rd_en || !err_seen[v_rd_q]);

  for (genvar q = 0; q < QTRS; q++) begin : g_qtr

    // ---- One owner per quarter ----
    // FILLING exactly while aw_fetch holds the quarter, COMPUTING exactly
    // while it is closed and not yet released, FREE otherwise.
    a_one_owner_state :
    assert property (@(posedge clk) !rst_n ||
                     state[q] == FREE || state[q] == FILLING || state[q] == COMPUTING);

    a_one_owner_fetch :
    assert property (@(posedge clk) !rst_n || holds[q] == (state[q] == FILLING));

    a_one_owner_array :
    assert property (@(posedge clk) !rst_n || (live[q] && !holds[q]) == (state[q] == COMPUTING));

    a_no_refill :
    assert property (@(posedge clk) !rst_n || !reading[q] || state[q] == COMPUTING);

    // ---- Quarter RAM written only while FILLING ----
    a_ram_write_filling :
    assert property (@(posedge clk) !rst_n || !dut.g_slot[q/4].g_qtr[q%4].wr || state[q] == FILLING);

    // ---- Drop release ----
    a_drop_filling :
    assert property (@(posedge clk) !rst_n || !drop_pend[q] || state[q] == FILLING);

    // Helper invariant of the clients' view alone
    a_drop_view :
    assert property (@(posedge clk) !rst_n || drop_pend[q] == (holds[q] && !live[q]));

    // The unit's drop flag of a FILLING quarter is set exactly by a drop
    // release before the close.
    a_drop_flag :
    assert property (@(posedge clk) !rst_n || state[q] != FILLING || dut.qtr_drop_q[q] == drop_pend[q]);

    a_drop_close_free :
    assert property (@(posedge clk) !rst_n || !past_run || !past_drop_close[q] || state[q] == FREE);

    a_filling_until_close :
    assert property (@(posedge clk) !rst_n || !past_run || past_state[q] != FILLING ||
                     state[q] == FILLING || past_done[q]);

    // ---- COMPUTING left only by release, to FREE ----
    a_computing_release :
    assert property (@(posedge clk) !rst_n || !past_run || past_state[q] != COMPUTING ||
                     state[q] == COMPUTING || (past_release[q] && state[q] == FREE));

    // ---- Ready and error outputs ----
    a_ready_error :
    assert property (@(posedge clk) !rst_n ||
                     (ready[q] == (state[q] == COMPUTING) &&
                      err_out[q] == (state[q] == COMPUTING && err_seen[q])));

  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_slot_free :
    assert property (@(posedge clk) !rst_n || kvbuf_slot_free[slot] == (state[4*slot+:4] == {4{FREE}}));
  end

  // ---- Reachability ----
  // A quarter counts as recycled once it was read and released plainly, and
  // as late once a beat reached it after its drop release.
  logic [QTRS-1:0] recycled;
  logic [QTRS-1:0] late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recycled <= '0;
      late     <= '0;
    end else begin
      for (int q = 0; q < QTRS; q++) begin
        if (release_hit[q] && !drop_hit[q] && reading[q]) recycled[q] <= 1'b1;
        if (alloc_hit[q]) begin
          late[q] <= 1'b0;
        end else if (fetch_buf_wr_en && wr_q == q && drop_pend[q]) begin
          late[q] <= 1'b1;
        end
      end
    end
  end

  c_recycled :
  cover property (@(posedge clk) rst_n && sched_alloc && recycled[4*sched_alloc_slot+:4] == 4'hf);

  // K1 closed with an error is dropped with K0 still filling, and K0 takes a
  // late beat before the slot is given to the next page.
  c_late_beat_realloc :
  cover property (@(posedge clk) rst_n && sched_alloc && late[4*sched_alloc_slot]);

  c_error_drop :
  cover property (@(posedge clk) rst_n && qk_k_release && qk_k_release_drop && qk_k_release_part == 2'b11 &&
                  kvbuf_k_err[2*qk_k_release_slot+1] && state[4*qk_k_release_slot] == FILLING);

  c_drop_meets_close :
  cover property (@(posedge clk) rst_n && fetch_qtr_done && drop_hit[done_q]);

  c_write_read :
  cover property (@(posedge clk) rst_n && fetch_buf_wr_en && qk_buf_rd_en && pv_buf_rd_en);

endmodule
