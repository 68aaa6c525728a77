// ============================================================================
// aw_kvbuf_sva.sv : quarter ownership and read data checker
// ============================================================================

module aw_kvbuf_sva #(
    parameter int VARIANT = 0,
    parameter int SLOT_W  = 2,
    parameter int SLOTS   = 4,
    parameter int ADDR_W  = 8,
    parameter int DATA_W  = 512
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sched_alloc,
    input logic [ SLOT_W-1:0] sched_alloc_slot,
    input logic [  SLOTS-1:0] kvbuf_slot_free,
    input logic               fetch_buf_wr_en,
    input logic [ SLOT_W-1:0] fetch_buf_wr_slot,
    input logic               fetch_buf_wr_half,
    input logic [ ADDR_W-1:0] fetch_buf_wr_addr,
    input logic [ DATA_W-1:0] fetch_buf_wr_data,
    input logic               fetch_qtr_done,
    input logic [ SLOT_W-1:0] fetch_qtr_slot,
    input logic [        1:0] fetch_qtr_sel,
    input logic               fetch_qtr_err,
    input logic [2*SLOTS-1:0] kvbuf_k_ready,
    input logic [2*SLOTS-1:0] kvbuf_v_ready,
    input logic [2*SLOTS-1:0] kvbuf_k_err,
    input logic [2*SLOTS-1:0] kvbuf_v_err,
    input logic               qk_buf_rd_en,
    input logic [ SLOT_W-1:0] qk_buf_rd_slot,
    input logic [ ADDR_W-1:0] qk_buf_rd_addr,
    input logic [ DATA_W-1:0] kvbuf_k_rdata,
    input logic               qk_k_release,
    input logic [ SLOT_W-1:0] qk_k_release_slot,
    input logic [        1:0] qk_k_release_part,
    input logic               qk_k_release_drop,
    input logic               pv_buf_rd_en,
    input logic [ SLOT_W-1:0] pv_buf_rd_slot,
    input logic [ ADDR_W-1:0] pv_buf_rd_addr,
    input logic [ DATA_W-1:0] kvbuf_v_rdata,
    input logic               pv_v_release,
    input logic [ SLOT_W-1:0] pv_v_release_slot,
    input logic [        1:0] pv_v_release_part,
    input logic               pv_v_release_drop,

    // Owner state of the unit, bound by name
    input logic [8*SLOTS-1:0] qtr_state_q,
    input logic [4*SLOTS-1:0] qtr_err_q,
    input logic [4*SLOTS-1:0] qtr_drop_q
);

  // Quarter {slot, half, part} is entry 4s + 2h + p
  localparam int QTRS = 4 * SLOTS;
  localparam int QTR_W = SLOT_W + 2;
  localparam int QTR_BIT = (VARIANT != 0) ? 6 : 7;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] COMPUTING = 2'd2;

  wire  [QTR_W-1:0] wr_qtr = {fetch_buf_wr_slot, fetch_buf_wr_half, fetch_buf_wr_addr[QTR_BIT]};
  wire  [QTR_W-1:0] done_qtr = {fetch_qtr_slot, fetch_qtr_sel};
  wire  [QTR_W-1:0] k_rd_qtr = {qk_buf_rd_slot, 1'b0, qk_buf_rd_addr[QTR_BIT]};
  wire  [QTR_W-1:0] v_rd_qtr = {pv_buf_rd_slot, 1'b1, pv_buf_rd_addr[QTR_BIT]};

  // ---- Events per quarter ----
  logic [ QTRS-1:0] alloc_hit;
  logic [ QTRS-1:0] done_hit;
  logic [ QTRS-1:0] release_hit;
  logic [ QTRS-1:0] drop_hit;

  always_comb begin
    for (int qtr = 0; qtr < QTRS; qtr++) begin
      alloc_hit[qtr] = sched_alloc && sched_alloc_slot == qtr / 4;
      done_hit[qtr]  = fetch_qtr_done && done_qtr == qtr;
      if (qtr % 4 < 2) begin
        release_hit[qtr] = qk_k_release && qk_k_release_slot == qtr / 4 && qk_k_release_part[qtr%2];
        drop_hit[qtr] = release_hit[qtr] && qk_k_release_drop;
      end else begin
        release_hit[qtr] = pv_v_release && pv_v_release_slot == qtr / 4 && pv_v_release_part[qtr%2];
        drop_hit[qtr] = release_hit[qtr] && pv_v_release_drop;
      end
    end
  end

  // ---- Shadow owner state ----
  logic [1:0] owner          [QTRS];
  logic       err            [QTRS];
  logic       drop           [QTRS];
  logic       released       [QTRS];
  logic       started = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qtr = 0; qtr < QTRS; qtr++) begin
        owner[qtr]    <= FREE;
        err[qtr]      <= 1'b0;
        drop[qtr]     <= 1'b0;
        released[qtr] <= 1'b1;
      end
    end else begin
      for (int qtr = 0; qtr < QTRS; qtr++) begin
        if (alloc_hit[qtr]) begin
          owner[qtr]    <= FILLING;
          err[qtr]      <= 1'b0;
          drop[qtr]     <= 1'b0;
          released[qtr] <= 1'b0;
        end
        if (done_hit[qtr]) begin
          owner[qtr] <= (drop[qtr] || drop_hit[qtr]) ? FREE : COMPUTING;
          err[qtr]   <= fetch_qtr_err;
        end
        if (release_hit[qtr]) begin
          released[qtr] <= 1'b1;
          if (owner[qtr] == COMPUTING) owner[qtr] <= FREE;
          else if (drop_hit[qtr] && !done_hit[qtr]) drop[qtr] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) started <= 1'b1;

  logic undefined_owner;
  always_comb begin
    undefined_owner = 1'b0;
    for (int qtr = 0; qtr < QTRS; qtr++) begin
      if (owner[qtr] != FREE && owner[qtr] != FILLING && owner[qtr] != COMPUTING) begin
        undefined_owner = 1'b1;
      end
    end
  end

  // ---- Transfers only in the owner's state ----
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc |-> kvbuf_slot_free[sched_alloc_slot] &&
      owner[4*sched_alloc_slot] == FREE && owner[4*sched_alloc_slot+1] == FREE &&
      owner[4*sched_alloc_slot+2] == FREE && owner[4*sched_alloc_slot+3] == FREE)
  else $error("aw_kvbuf: slot %0d allocated while a quarter is owned", sched_alloc_slot);

  a_write_filling :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_buf_wr_en |-> owner[wr_qtr] == FILLING)
  else $error("aw_kvbuf: write to quarter %0d in state %0d", wr_qtr, owner[wr_qtr]);

  a_write_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_buf_wr_en |-> owner[wr_qtr] != FREE)
  else $error("aw_kvbuf: KV beat written to FREE quarter %0d", wr_qtr);

  a_k_read_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_buf_rd_en |-> owner[k_rd_qtr] == COMPUTING)
  else $error("aw_kvbuf: K read of quarter %0d not in COMPUTING", k_rd_qtr);

  a_v_read_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_buf_rd_en |-> owner[v_rd_qtr] == COMPUTING)
  else $error("aw_kvbuf: V read of quarter %0d not in COMPUTING", v_rd_qtr);

  a_k_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n) qk_buf_rd_en |-> !err[k_rd_qtr])
  else $error("aw_kvbuf: K read of quarter %0d closed with an error", k_rd_qtr);

  a_v_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n) pv_buf_rd_en |-> !err[v_rd_qtr])
  else $error("aw_kvbuf: V read of quarter %0d closed with an error", v_rd_qtr);

  a_done_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_qtr_done |-> owner[done_qtr] == FILLING)
  else $error("aw_kvbuf: quarter %0d closed while not FILLING", done_qtr);

  // ---- Releases ----
  // Each quarter is released exactly once per allocation, a plain release
  // only while COMPUTING, a drop release while FILLING or COMPUTING.
  for (genvar qtr = 0; qtr < QTRS; qtr++) begin : g_release
    if (qtr % 4 < 2) begin : g_k
      a_k_release_computing :
      assert property (@(posedge clk) disable iff (!rst_n)
          release_hit[qtr] && !drop_hit[qtr] |-> owner[qtr] == COMPUTING)
      else $error("aw_kvbuf: plain K release of quarter %0d not in COMPUTING", qtr);
    end else begin : g_v
      a_v_release_computing :
      assert property (@(posedge clk) disable iff (!rst_n)
          release_hit[qtr] && !drop_hit[qtr] |-> owner[qtr] == COMPUTING)
      else $error("aw_kvbuf: plain V release of quarter %0d not in COMPUTING", qtr);
    end

    a_drop_release_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        drop_hit[qtr] |-> owner[qtr] == FILLING || owner[qtr] == COMPUTING)
    else $error("aw_kvbuf: drop release of FREE quarter %0d", qtr);

    a_release_once :
    assert property (@(posedge clk) disable iff (!rst_n) release_hit[qtr] |-> !released[qtr])
    else $error("aw_kvbuf: quarter %0d released twice", qtr);

    a_release_before_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_hit[qtr] |-> released[qtr])
    else $error("aw_kvbuf: quarter %0d allocated again without its release", qtr);
  end

  // One implication each, because Verilator ignores disable iff on a
  // conjunction of implications.
  a_release_mask_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_k_release |-> qk_k_release_part != 2'b00)
  else $error("aw_kvbuf: K release with an empty part mask");

  a_release_mask_v :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_v_release |-> pv_v_release_part != 2'b00)
  else $error("aw_kvbuf: V release with an empty part mask");

  // ---- One owner per quarter ----
  // Every quarter is in exactly one of the three states, and the writer
  // and the array never meet on one quarter.
  a_one_owner_state :
  assert property (@(posedge clk) disable iff (!rst_n) !undefined_owner)
  else $error("aw_kvbuf: quarter in an undefined owner state");

  a_one_owner_event :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_hit & (done_hit | release_hit)) == '0)
  else $error("aw_kvbuf: allocation meets a close or release in one cycle");

  a_one_owner_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fetch_buf_wr_en && qk_buf_rd_en && wr_qtr == k_rd_qtr) &&
      !(fetch_buf_wr_en && pv_buf_rd_en && wr_qtr == v_rd_qtr))
  else $error("aw_kvbuf: writer and array on one quarter");

  // ---- No refill while an array reads ----
  // A quarter counts as read from the array's first read until its
  // release. Neither an allocation nor a write may reach it in that time.
  logic [QTRS-1:0] reading;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      reading <= (reading | ({QTRS{qk_buf_rd_en}} & (QTRS'(1) << k_rd_qtr)) |
                  ({QTRS{pv_buf_rd_en}} & (QTRS'(1) << v_rd_qtr))) & ~release_hit;
    end
  end

  a_no_refill_write :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_buf_wr_en |-> !reading[wr_qtr])
  else $error("aw_kvbuf: quarter %0d written while its array reads it", wr_qtr);

  a_no_refill_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc |-> reading[4*sched_alloc_slot+:4] == '0)
  else $error("aw_kvbuf: slot %0d allocated while an array reads it", sched_alloc_slot);

  // ---- Unit state against the shadow ----
  // Every quarter of the unit is in the shadow's state. A quarter being
  // read is COMPUTING, and a COMPUTING quarter leaves only on its release.
  for (genvar qtr = 0; qtr < QTRS; qtr++) begin : g_qtr
    wire [1:0] unit_state = qtr_state_q[2*qtr+:2];

    a_one_owner_unit :
    assert property (@(posedge clk) disable iff (!rst_n) unit_state == owner[qtr])
    else $error("aw_kvbuf: quarter %0d in state %0d, expected %0d", qtr, unit_state, owner[qtr]);

    a_drop_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_state == FILLING |-> qtr_drop_q[qtr] == drop[qtr])
    else $error("aw_kvbuf: quarter %0d drop flag differs", qtr);

    a_one_owner_reader :
    assert property (@(posedge clk) disable iff (!rst_n) reading[qtr] |-> owner[qtr] == COMPUTING)
    else $error("aw_kvbuf: quarter %0d read while not COMPUTING", qtr);

    a_computing_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_state == COMPUTING && !release_hit[qtr] |=> unit_state == COMPUTING)
    else $error("aw_kvbuf: quarter %0d left COMPUTING without its release", qtr);

    a_computing_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_state == COMPUTING && release_hit[qtr] |=> unit_state == FREE)
    else $error("aw_kvbuf: quarter %0d not FREE after its release", qtr);

    a_dropped_close :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_state == FILLING && done_hit[qtr] && (drop[qtr] || drop_hit[qtr]) |=> unit_state == FREE)
    else $error("aw_kvbuf: dropped quarter %0d not FREE after its close", qtr);
  end

  // ---- Outputs follow the owner state ----
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_state
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        kvbuf_slot_free[slot] == (owner[4*slot] == FREE && owner[4*slot+1] == FREE &&
                                  owner[4*slot+2] == FREE && owner[4*slot+3] == FREE))
    else $error("aw_kvbuf: slot %0d free flag differs from its quarters", slot);

    for (genvar part = 0; part < 2; part++) begin : g_part
      a_k_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          kvbuf_k_ready[2*slot+part] == (owner[4*slot+part] == COMPUTING))
      else $error("aw_kvbuf: slot %0d K%0d ready differs from its state", slot, part);

      a_v_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          kvbuf_v_ready[2*slot+part] == (owner[4*slot+2+part] == COMPUTING))
      else $error("aw_kvbuf: slot %0d V%0d ready differs from its state", slot, part);

      // A quarter's error flag holds the error of its close while it is
      // COMPUTING.
      a_error_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          kvbuf_k_err[2*slot+part] == (owner[4*slot+part] == COMPUTING && err[4*slot+part]) &&
          kvbuf_v_err[2*slot+part] == (owner[4*slot+2+part] == COMPUTING && err[4*slot+2+part]))
      else $error("aw_kvbuf: slot %0d part %0d error flags differ from the close", slot, part);
    end
  end

  // ---- Read data ----
  // A shadow copy of every written word, by half address, is compared with
  // the data seen two cycles after each read.
  logic [DATA_W-1:0] shadow                                           [2*SLOTS] [2**ADDR_W];
  logic              written                                          [2*SLOTS] [2**ADDR_W];
  logic [       1:0] k_expect_v;
  logic [       1:0] v_expect_v;
  logic [DATA_W-1:0] k_expect                                         [      2];
  logic [DATA_W-1:0] v_expect                                         [      2];

  wire  [  SLOT_W:0] wr_half = {fetch_buf_wr_slot, fetch_buf_wr_half};
  wire  [  SLOT_W:0] k_rd_half = {qk_buf_rd_slot, 1'b0};
  wire  [  SLOT_W:0] v_rd_half = {pv_buf_rd_slot, 1'b1};

  initial begin
    for (int half = 0; half < 2 * SLOTS; half++) begin
      for (int word = 0; word < 2 ** ADDR_W; word++) begin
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
      {kvbuf_slot_free, kvbuf_k_ready, kvbuf_v_ready, kvbuf_k_err, kvbuf_v_err}
  ))
  else $error("aw_kvbuf: unknown owner output");

  a_reset_free :
  assert property (@(posedge clk) started && !rst_n |-> &kvbuf_slot_free &&
                   !(|kvbuf_k_ready) && !(|kvbuf_v_ready))
  else $error("aw_kvbuf: slot owned in reset");

endmodule
