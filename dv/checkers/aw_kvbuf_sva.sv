// ============================================================================
// aw_kvbuf_sva.sv : page buffer ownership and read data checker
// ============================================================================

module aw_kvbuf_sva #(
    parameter int SLOT_W = 2,
    parameter int SLOTS  = 4,
    parameter int ADDR_W = 8,
    parameter int DEPTH  = 256,
    parameter int DATA_W = 512
) (
    input logic              clk,
    input logic              rst_n,
    input logic              sched_alloc,
    input logic [SLOT_W-1:0] sched_alloc_slot,
    input logic [ SLOTS-1:0] kvbuf_slot_free,
    input logic              fetch_buf_wr_en,
    input logic [SLOT_W-1:0] fetch_buf_wr_slot,
    input logic              fetch_buf_wr_half,
    input logic [ADDR_W-1:0] fetch_buf_wr_addr,
    input logic [DATA_W-1:0] fetch_buf_wr_data,
    input logic              fetch_half_done,
    input logic [SLOT_W-1:0] fetch_half_slot,
    input logic              fetch_half_sel,
    input logic              fetch_half_err,
    input logic [ SLOTS-1:0] kvbuf_k_ready,
    input logic [ SLOTS-1:0] kvbuf_v_ready,
    input logic [ SLOTS-1:0] kvbuf_k_err,
    input logic [ SLOTS-1:0] kvbuf_v_err,
    input logic              qk_buf_rd_en,
    input logic [SLOT_W-1:0] qk_buf_rd_slot,
    input logic [ADDR_W-1:0] qk_buf_rd_addr,
    input logic [DATA_W-1:0] kvbuf_k_rdata,
    input logic              qk_k_release,
    input logic [SLOT_W-1:0] qk_k_release_slot,
    input logic              pv_buf_rd_en,
    input logic [SLOT_W-1:0] pv_buf_rd_slot,
    input logic [ADDR_W-1:0] pv_buf_rd_addr,
    input logic [DATA_W-1:0] kvbuf_v_rdata,
    input logic              pv_v_release,
    input logic [SLOT_W-1:0] pv_v_release_slot,

    // Owner state of the unit, bound by name
    input logic [2*SLOTS-1:0] k_state_q,
    input logic [2*SLOTS-1:0] v_state_q
);

  localparam int HALVES = 2 * SLOTS;
  localparam int HALF_W = SLOT_W + 1;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] COMPUTING = 2'd2;

  // ---- Shadow owner state ----
  // Half h is slot h/2, K for even h and V for odd h.
  logic [       1:0] owner                                            [HALVES];
  logic              started = 1'b0;

  wire  [HALF_W-1:0] wr_half = {fetch_buf_wr_slot, fetch_buf_wr_half};
  wire  [HALF_W-1:0] done_half = {fetch_half_slot, fetch_half_sel};
  wire  [HALF_W-1:0] k_rd_half = {qk_buf_rd_slot, 1'b0};
  wire  [HALF_W-1:0] v_rd_half = {pv_buf_rd_slot, 1'b1};
  wire  [HALF_W-1:0] k_rel_half = {qk_k_release_slot, 1'b0};
  wire  [HALF_W-1:0] v_rel_half = {pv_v_release_slot, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int half = 0; half < HALVES; half++) begin
        owner[half] <= FREE;
      end
    end else begin
      if (sched_alloc) begin
        owner[{sched_alloc_slot, 1'b0}] <= FILLING;
        owner[{sched_alloc_slot, 1'b1}] <= FILLING;
      end
      if (fetch_half_done) begin
        owner[done_half] <= COMPUTING;
      end
      if (qk_k_release) begin
        owner[k_rel_half] <= FREE;
      end
      if (pv_v_release) begin
        owner[v_rel_half] <= FREE;
      end
    end
  end

  always @(posedge clk) started <= 1'b1;

  logic undefined_owner;
  always_comb begin
    undefined_owner = 1'b0;
    for (int half = 0; half < HALVES; half++) begin
      if (owner[half] != FREE && owner[half] != FILLING && owner[half] != COMPUTING) begin
        undefined_owner = 1'b1;
      end
    end
  end

  // ---- Transfers only in the owner's state ----
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc |-> owner[{sched_alloc_slot, 1'b0}] == FREE && owner[{sched_alloc_slot, 1'b1}] == FREE)
  else $error("aw_kvbuf: slot %0d allocated while a half is owned", sched_alloc_slot);

  a_write_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_buf_wr_en |-> owner[wr_half] == FILLING)
  else $error("aw_kvbuf: write to half %0d in state %0d", wr_half, owner[wr_half]);

  a_k_read_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_buf_rd_en |-> owner[k_rd_half] == COMPUTING)
  else $error("aw_kvbuf: K read of slot %0d not in COMPUTING", qk_buf_rd_slot);

  a_v_read_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_buf_rd_en |-> owner[v_rd_half] == COMPUTING)
  else $error("aw_kvbuf: V read of slot %0d not in COMPUTING", pv_buf_rd_slot);

  a_k_release_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_k_release |-> owner[k_rel_half] == COMPUTING)
  else $error("aw_kvbuf: K release of slot %0d not in COMPUTING", qk_k_release_slot);

  a_v_release_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_v_release |-> owner[v_rel_half] == COMPUTING)
  else $error("aw_kvbuf: V release of slot %0d not in COMPUTING", pv_v_release_slot);

  a_done_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_half_done |-> owner[done_half] == FILLING)
  else $error("aw_kvbuf: half %0d done while not FILLING", done_half);

  // ---- One owner per buffer half ----
  // Every half is in exactly one of the three states, only one event moves
  // it in a cycle, and the writer and the array never meet on one half.
  a_one_owner_state :
  assert property (@(posedge clk) disable iff (!rst_n) !undefined_owner)
  else $error("aw_kvbuf: half in an undefined owner state");

  a_one_owner_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fetch_half_done && qk_k_release && done_half == k_rel_half) &&
      !(fetch_half_done && pv_v_release && done_half == v_rel_half) &&
      !(sched_alloc && fetch_half_done && done_half[HALF_W-1:1] == sched_alloc_slot))
  else $error("aw_kvbuf: two owner changes of one half in a cycle");

  a_one_owner_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fetch_buf_wr_en && qk_buf_rd_en && wr_half == k_rd_half) &&
      !(fetch_buf_wr_en && pv_buf_rd_en && wr_half == v_rd_half))
  else $error("aw_kvbuf: writer and array on one half");

  // ---- No refill while an array reads ----
  // A half counts as read from the array's first read until its release.
  // Neither an allocation nor a write may reach it in that time.
  logic [HALVES-1:0] reading;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      if (qk_buf_rd_en) begin
        reading[k_rd_half] <= 1'b1;
      end
      if (pv_buf_rd_en) begin
        reading[v_rd_half] <= 1'b1;
      end
      if (qk_k_release) begin
        reading[k_rel_half] <= 1'b0;
      end
      if (pv_v_release) begin
        reading[v_rel_half] <= 1'b0;
      end
    end
  end

  a_no_refill_write :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_buf_wr_en |-> !reading[wr_half])
  else $error("aw_kvbuf: half %0d written while its array reads it", wr_half);

  a_no_refill_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc |-> !reading[{sched_alloc_slot, 1'b0}] && !reading[{sched_alloc_slot, 1'b1}])
  else $error("aw_kvbuf: slot %0d allocated while an array reads it", sched_alloc_slot);

  // ---- Unit state against the shadow ----
  // Every half of the unit is in the shadow's state, so it is FILLING
  // exactly from its allocation to its done and COMPUTING from its done to
  // its release. A half being read is COMPUTING.
  logic [       1:0] unit_state  [HALVES];
  logic [HALVES-1:0] release_hit;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      unit_state[2*slot]    = k_state_q[2*slot+:2];
      unit_state[2*slot+1]  = v_state_q[2*slot+:2];
      release_hit[2*slot]   = qk_k_release && qk_k_release_slot == slot;
      release_hit[2*slot+1] = pv_v_release && pv_v_release_slot == slot;
    end
  end

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    a_one_owner_unit :
    assert property (@(posedge clk) disable iff (!rst_n) unit_state[half] == owner[half])
    else
      $error("aw_kvbuf: half %0d in state %0d, expected %0d", half, unit_state[half], owner[half]);

    a_one_owner_reader :
    assert property (@(posedge clk) disable iff (!rst_n) reading[half] |-> owner[half] == COMPUTING)
    else $error("aw_kvbuf: half %0d read while not COMPUTING", half);

    a_computing_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_state[half] == COMPUTING && !release_hit[half] |=> unit_state[half] == COMPUTING)
    else $error("aw_kvbuf: half %0d left COMPUTING without its release", half);

    a_computing_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_state[half] == COMPUTING && release_hit[half] |=> unit_state[half] == FREE)
    else $error("aw_kvbuf: half %0d not FREE after its release", half);
  end

  // ---- Outputs follow the owner state ----
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_state
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        kvbuf_slot_free[slot] == (owner[2*slot] == FREE && owner[2*slot+1] == FREE))
    else $error("aw_kvbuf: slot %0d free flag differs from its halves", slot);

    a_k_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        kvbuf_k_ready[slot] == (owner[2*slot] == COMPUTING))
    else $error("aw_kvbuf: slot %0d K ready differs from its state", slot);

    a_v_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        kvbuf_v_ready[slot] == (owner[2*slot+1] == COMPUTING))
    else $error("aw_kvbuf: slot %0d V ready differs from its state", slot);
  end

  // ---- Read data ----
  // A shadow copy of every written word is compared with the data seen two
  // cycles after each read.
  logic [DATA_W-1:0] shadow     [HALVES] [DEPTH];
  logic              written    [HALVES] [DEPTH];
  logic [       1:0] k_expect_v;
  logic [       1:0] v_expect_v;
  logic [DATA_W-1:0] k_expect   [     2];
  logic [DATA_W-1:0] v_expect   [     2];

  initial begin
    for (int half = 0; half < HALVES; half++) begin
      for (int word = 0; word < DEPTH; word++) begin
        written[half][word] = 1'b0;
      end
    end
    k_expect_v = 2'b00;
    v_expect_v = 2'b00;
  end

  always @(posedge clk) begin
    if (rst_n && fetch_buf_wr_en === 1'b1) begin
      shadow[wr_half][fetch_buf_wr_addr]  <= fetch_buf_wr_data;
      written[wr_half][fetch_buf_wr_addr] <= 1'b1;
    end
    k_expect_v[0] <= rst_n && qk_buf_rd_en === 1'b1 && written[k_rd_half][qk_buf_rd_addr];
    k_expect[0]   <= shadow[k_rd_half][qk_buf_rd_addr];
    k_expect_v[1] <= k_expect_v[0];
    k_expect[1]   <= k_expect[0];
    v_expect_v[0] <= rst_n && pv_buf_rd_en === 1'b1 && written[v_rd_half][pv_buf_rd_addr];
    v_expect[0]   <= shadow[v_rd_half][pv_buf_rd_addr];
    v_expect_v[1] <= v_expect_v[0];
    v_expect[1]   <= v_expect[0];
  end

  a_k_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      k_expect_v[1] |-> kvbuf_k_rdata === k_expect[1])
  else $error("aw_kvbuf: K read data differs from the written word");

  a_v_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_expect_v[1] |-> kvbuf_v_rdata === v_expect[1])
  else $error("aw_kvbuf: V read data differs from the written word");

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {kvbuf_slot_free, kvbuf_k_ready, kvbuf_v_ready}
  ))
  else $error("aw_kvbuf: unknown owner output");

  a_reset_free :
  assert property (@(posedge clk) started && !rst_n |-> &kvbuf_slot_free &&
                   !(|kvbuf_k_ready) && !(|kvbuf_v_ready))
  else $error("aw_kvbuf: slot owned in reset");

  // ---- Error flags ----
  // A half's flag holds the error of its last done, from the done until the
  // slot is allocated again.
  logic [HALVES-1:0] err_shadow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_shadow <= '0;
    end else begin
      if (fetch_half_done) err_shadow[done_half] <= fetch_half_err;
      if (sched_alloc) begin
        err_shadow[{sched_alloc_slot, 1'b0}] <= 1'b0;
        err_shadow[{sched_alloc_slot, 1'b1}] <= 1'b0;
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_err
    a_error_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        kvbuf_k_err[slot] == err_shadow[2*slot] && kvbuf_v_err[slot] == err_shadow[2*slot+1])
    else $error("aw_kvbuf: slot %0d error flags differ from the last done", slot);
  end

endmodule
