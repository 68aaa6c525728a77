// ============================================================================
// aw_ptw_sva.sv : Translation handshake and stream checker
// ============================================================================

module aw_ptw_sva #(
    parameter VARIANT = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_start_valid,
    input logic [ 1:0] csr_start_ctx,
    input logic        ptw_rd_valid,
    input logic        fetch_rd_ready,
    input logic [47:0] ptw_rd_addr,
    input logic [ 4:0] ptw_rd_beats,
    input logic [ 1:0] ptw_rd_ctx,
    input logic        ptw_rd_urgent,
    input logic [ 7:0] ptw_rd_user,
    input logic        mask_pg_valid,
    input logic        ptw_pg_ready,
    input logic [ 1:0] mask_pg_ctx,
    input logic [13:0] mask_pg_page,
    input logic [14:0] mask_pg_idx,
    input logic [ 6:0] mask_pg_count,
    input logic        mask_pg_visit,
    input logic        mask_pg_last,
    input logic        mask_pg_tail,
    input logic        mask_pg_end,
    input logic [ 6:0] mask_pg_j0,
    input logic        mask_pg_block_only,
    input logic [ 3:0] mask_hint_valid,
    input logic        ptw_pg_valid,
    input logic        sched_pg_ready,
    input logic [ 1:0] ptw_pg_ctx,
    input logic [13:0] ptw_pg_page,
    input logic [14:0] ptw_pg_idx,
    input logic [ 6:0] ptw_pg_count,
    input logic        ptw_pg_visit,
    input logic        ptw_pg_last,
    input logic        ptw_pg_tail,
    input logic        ptw_pg_end,
    input logic [ 6:0] ptw_pg_j0,
    input logic        ptw_pg_block_only,
    input logic [47:0] ptw_pg_addr,
    input logic [31:0] ptw_pg_kscale,
    input logic [31:0] ptw_pg_vscale,
    input logic [ 1:0] ptw_pg_fault,
    input logic        ptw_tail_valid,
    input logic [ 1:0] ptw_tail_ctx,
    input logic [14:0] ptw_tail_idx,
    input logic [47:0] ptw_tail_addr,
    input logic [ 3:0] ptw_ctx_busy,

    // Early stages and T0 pick inside the unit, bound by name
    input logic        start_s1,
    input logic [ 3:0] hint_pend,
    input logic [ 3:0] head_ready,
    input logic        pick,
    input logic        pick_urgent,
    input logic [ 1:0] pick_ctx
);

  localparam CTX = 4;
  localparam logic [31:0] FP_ONE = 32'h3F80_0000;

  wire in_fire = mask_pg_valid && ptw_pg_ready;
  wire out_fire = ptw_pg_valid && sched_pg_ready;

  // ---- Per-context stream state ----
  logic started = 1'b0;
  int pending[CTX];
  int last_idx[CTX];
  bit closed[CTX];

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        pending[c] <= 0;
        closed[c]  <= 1'b1;
      end
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (csr_start_valid && csr_start_ctx == c) begin
          pending[c]  <= 0;
          last_idx[c] <= -1;
          closed[c]   <= 1'b0;
        end else begin
          pending[c] <= pending[c] + int'(in_fire && mask_pg_ctx == c) - int'(out_fire && ptw_pg_ctx == c);
          if (out_fire && ptw_pg_ctx == c) begin
            last_idx[c] <= int'(ptw_pg_idx);
            if (ptw_pg_end || ptw_pg_fault != 2'd0) closed[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ---- Token fields ----
  // Tokens of a context leave in the order they came in, and once one is
  // dropped every later one is dropped until the next start, so each token
  // that leaves is the oldest one taken in since the last that left. Its
  // fields other than the translation leave as they came in. The credits of
  // aw_mask keep at most four tokens of a context inside.
  localparam int FIELDS_W = 14 + 15 + 7 + 4 + 7 + 1;
  localparam int DEPTH = 8;

  logic [FIELDS_W-1:0] taken[CTX][DEPTH];
  int taken_wr[CTX];
  int taken_rd[CTX];
  wire [FIELDS_W-1:0] in_fields = {mask_pg_page, mask_pg_idx, mask_pg_count, mask_pg_visit,
                                   mask_pg_last, mask_pg_tail, mask_pg_end, mask_pg_j0,
                                   mask_pg_block_only};
  wire [FIELDS_W-1:0] out_fields = {ptw_pg_page, ptw_pg_idx, ptw_pg_count, ptw_pg_visit,
                                    ptw_pg_last, ptw_pg_tail, ptw_pg_end, ptw_pg_j0,
                                    ptw_pg_block_only};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        taken_wr[c] <= 0;
        taken_rd[c] <= 0;
      end
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (csr_start_valid && csr_start_ctx == c) begin
          taken_wr[c] <= 0;
          taken_rd[c] <= 0;
        end else begin
          if (in_fire && mask_pg_ctx == c) begin
            taken[c][taken_wr[c]%DEPTH] <= in_fields;
            taken_wr[c] <= taken_wr[c] + 1;
          end
          if (out_fire && ptw_pg_ctx == c) taken_rd[c] <= taken_rd[c] + 1;
        end
      end
    end
  end

  a_pg_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> taken_rd[ptw_pg_ctx] < taken_wr[ptw_pg_ctx] &&
                   out_fields == taken[ptw_pg_ctx][taken_rd[ptw_pg_ctx]%DEPTH])
  else $error("aw_ptw: ctx %0d token idx %0d left with fields other than it came in",
              $sampled(ptw_pg_ctx), $sampled(ptw_pg_idx));

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ptw_rd_valid, ptw_pg_valid, ptw_pg_ready, ptw_tail_valid, ptw_ctx_busy}
  ))
  else $error("aw_ptw: unknown control");

  // ---- Line reads ----
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_rd_valid && !fetch_rd_ready |=> ptw_rd_valid && $stable(
      {ptw_rd_addr, ptw_rd_beats, ptw_rd_ctx, ptw_rd_urgent, ptw_rd_user}
  ))
  else $error("aw_ptw: line read withdrawn or changed");

  a_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_rd_valid |-> ptw_rd_beats == 5'd1 && ptw_rd_addr[5:0] == 6'd0)
  else $error("aw_ptw: line read %h x %0d", ptw_rd_addr, ptw_rd_beats);

  a_rd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ptw_rd_valid |-> ptw_ctx_busy[ptw_rd_ctx])
  else $error("aw_ptw: ctx %0d line read while not busy", ptw_rd_ctx);

  // ---- Translated tokens ----
  a_pg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_pg_valid && !sched_pg_ready |=> ptw_pg_valid && $stable(
      {ptw_pg_ctx, ptw_pg_page, ptw_pg_idx, ptw_pg_count, ptw_pg_visit, ptw_pg_last, ptw_pg_tail,
       ptw_pg_end, ptw_pg_j0, ptw_pg_block_only, ptw_pg_addr, ptw_pg_kscale, ptw_pg_vscale,
       ptw_pg_fault}
  ))
  else $error("aw_ptw: token withdrawn or changed");

  a_pg_not_invented :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> pending[ptw_pg_ctx] > 0)
  else $error("aw_ptw: ctx %0d token out that never came in", ptw_pg_ctx);

  a_pg_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> !closed[ptw_pg_ctx] && int'(ptw_pg_idx) >= last_idx[ptw_pg_ctx])
  else
    $error(
        "aw_ptw: ctx %0d token idx %0d out of order or after its end or fault",
        ptw_pg_ctx,
        ptw_pg_idx
    );

  a_pg_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_pg_valid |-> ptw_pg_fault != 2'd3 && (ptw_pg_fault == 2'd0 || ptw_pg_visit || ptw_pg_tail))
  else $error("aw_ptw: fault %0d on a token that needs no translation", ptw_pg_fault);

  a_pg_scale_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_pg_valid && VARIANT == 0 |-> ptw_pg_kscale == FP_ONE && ptw_pg_vscale == FP_ONE)
  else $error("aw_ptw: scale other than 1.0 in -B16");

  a_pg_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ptw_pg_valid |-> ptw_ctx_busy[ptw_pg_ctx])
  else $error("aw_ptw: ctx %0d token offered while not busy", ptw_pg_ctx);

  a_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |=> ptw_ctx_busy[$past(mask_pg_ctx)])
  else $error("aw_ptw: token taken in but context not busy");

  // ---- Round robin at T0 ----
  // A context whose head waits ready may be passed by each other context at
  // most once. Urgent picks are left out, because they do not move the round
  // robin.
  wire bulk_pick = pick && !pick_urgent;
  logic [CTX-1:0] passed[CTX];
  logic [CTX-1:0] passed_waiting;
  int picks_after_pass = 0;

  always_comb
    for (int c = 0; c < CTX; c++) passed_waiting[c] = head_ready[c] && passed[c] != '0;

  // Picks that the property can judge, counted for the tests
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) passed[c] <= '0;
    end else begin
      if (bulk_pick && passed_waiting != '0) picks_after_pass <= picks_after_pass + 1;
      for (int c = 0; c < CTX; c++) begin
        if (!head_ready[c] || (pick && pick_ctx == c)) passed[c] <= '0;
        else if (bulk_pick) passed[c][pick_ctx] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < CTX; c++) begin : round_robin
    a_pick_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
        bulk_pick && head_ready[c] && pick_ctx != c |-> !passed[c][pick_ctx])
    else $error("aw_ptw: ctx %0d picked again while ctx %0d waited ready", pick_ctx, c);
  end

  // ---- First page hints ----
  // Only a start may set the query page's line, which limits the next-line
  // prefetch, so a hint must never pass through S1 as a start.
  a_start_stage :
  assert property (@(posedge clk) disable iff (!rst_n) start_s1 == $past(csr_start_valid))
  else $error("aw_ptw: start stage without a start");

  for (genvar c = 0; c < CTX; c++) begin : hints
    a_hint_not_at_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        mask_hint_valid[c] |-> !(csr_start_valid && csr_start_ctx == c))
    else $error("aw_ptw: ctx %0d hint in the cycle of its start", c);

    a_hint_busy :
    assert property (@(posedge clk) disable iff (!rst_n) hint_pend[c] |-> ptw_ctx_busy[c])
    else $error("aw_ptw: ctx %0d hint waiting while not busy", c);
  end

  // ---- Tail handover ----
  a_tail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_tail_valid == (out_fire && ptw_pg_tail && ptw_pg_fault == 2'd0))
  else $error("aw_ptw: tail pulse does not match a clean tail token leaving");

  a_tail_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_tail_valid |-> ptw_tail_ctx == ptw_pg_ctx && ptw_tail_idx == ptw_pg_idx && ptw_tail_addr == ptw_pg_addr)
  else $error("aw_ptw: tail fields differ from the token");

  // ---- Reset ----
  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |-> !ptw_rd_valid && !ptw_pg_valid && !ptw_tail_valid)
  else $error("aw_ptw: valid in reset");

endmodule
