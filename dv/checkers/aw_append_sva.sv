// ============================================================================
// aw_append_sva.sv : Append read, write and outcome checker
// ============================================================================

module aw_append_sva #(
    parameter VARIANT = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         append_rd_valid,
    input logic         fetch_rd_ready,
    input logic [ 47:0] append_rd_addr,
    input logic [  4:0] append_rd_beats,
    input logic [  1:0] append_rd_ctx,
    input logic [  7:0] append_rd_user,
    input logic         append_wr_valid,
    input logic         out_append_wr_ready,
    input logic [  1:0] append_wr_ctx,
    input logic [ 47:0] append_wr_addr,
    input logic [  4:0] append_wr_beats,
    input logic         append_wd_valid,
    input logic         out_append_wd_ready,
    input logic [511:0] append_wd_data,
    input logic [ 63:0] append_wd_strb,
    input logic         append_wd_last,
    input logic         out_append_bresp_valid,
    input logic [  3:0] mask_setup_done,
    input logic [  3:0] sched_q_done,
    input logic [  3:0] sched_abort,
    input logic [  3:0] append_ok,
    input logic [  3:0] append_fail,
    input logic         append_err_valid,
    input logic [  1:0] append_err_code,
    input logic [ 19:0] append_err_rank,
    input logic         eng_start,
    input logic [  1:0] queued_ctx,
    input logic [  3:0] tail_seen_q,
    input logic         resp_pop_valid,
    input logic         resp_push_ready,
    input logic         wd_push_ready,
    input logic         buf_rd_pend_q,
    input logic         quant_src_ready,
    input logic [ 35:0] append_sat_count
);

  localparam logic [4:0] ROW_BEATS = (VARIANT == 1) ? 5'd2 : 5'd4;

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // ---- Reset ----
  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |->
      !append_rd_valid && !append_wr_valid && !append_wd_valid && !append_err_valid)
  else $error("aw_append: valid in reset");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {append_rd_valid, append_wr_valid, append_wd_valid, append_ok, append_fail, append_err_valid}
  ))
  else $error("aw_append: unknown control");

  // ---- Source read ----
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_rd_valid && !fetch_rd_ready |=> append_rd_valid &&
      $stable(
      {append_rd_addr, append_rd_beats, append_rd_ctx, append_rd_user}
  ))
  else $error("aw_append: source read withdrawn or changed before ready");

  a_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_rd_valid |-> append_rd_beats >= 5'd1 && append_rd_beats <= 5'd8 &&
      ({1'b0, append_rd_addr[11:6]} + {2'b00, append_rd_beats} <= 7'd64) &&
      append_rd_user + append_rd_beats <= 8'd8)
  else $error("aw_append: source read crosses 4 KiB or runs past 8 beats");

  // ---- Row writes ----
  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_wr_valid && !out_append_wr_ready |=> append_wr_valid &&
      $stable(
      {append_wr_addr, append_wr_beats, append_wr_ctx}
  ))
  else $error("aw_append: write address withdrawn or changed before ready");

  a_wr_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_wr_valid |-> append_wr_beats == ROW_BEATS && append_wr_addr[5:0] == 6'd0)
  else $error("aw_append: row write of the wrong shape");

  a_wd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_wd_valid && !out_append_wd_ready |=> append_wd_valid &&
      $stable(
      {append_wd_data, append_wd_strb, append_wd_last}
  ))
  else $error("aw_append: write data withdrawn or changed before ready");

  a_wd_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) append_wd_valid |-> &append_wd_strb)
  else $error("aw_append: partial strobes");

  a_write_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start |-> tail_seen_q[queued_ctx] && mask_setup_done[queued_ctx] && sched_q_done[queued_ctx] &&
      !sched_abort[queued_ctx])
  else $error("aw_append: append written before its conditions hold");

  // ---- Queues ----
  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) out_append_bresp_valid |-> resp_pop_valid)
  else $error("aw_append: write response with no append outstanding");

  a_resp_room :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> resp_push_ready)
  else $error("aw_append: response order queue full");

  // In -I8 a source beat goes to the quantizer, which pushes the rows with
  // a handshake of its own.
  if (VARIANT == 1) begin : g_quant_room
    a_quant_room :
    assert property (@(posedge clk) disable iff (!rst_n) buf_rd_pend_q |-> quant_src_ready)
    else $error("aw_append: source beat overruns the quantizer");
  end else begin : g_wd_room
    a_wd_room :
    assert property (@(posedge clk) disable iff (!rst_n) buf_rd_pend_q |-> wd_push_ready)
    else $error("aw_append: write data queue overrun");
  end

  // ---- Outcome ----
  a_ok_fail_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (append_ok & append_fail) == '0)
  else $error("aw_append: append_ok and append_fail together");

  // ---- Saturations ----
  for (genvar c = 0; c < 4; c++) begin : g_sat
    a_sat_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        append_sat_count[c*9+:9] <= (VARIANT == 1 ? 9'd256 : 9'd0))
    else $error("aw_append: saturation count of context %0d out of range", c);

    a_sat_held :
    assert property (@(posedge clk) disable iff (!rst_n) (append_ok[c] || append_fail[c]) && $past(
        append_ok[c] || append_fail[c]
    ) |-> $stable(
        append_sat_count[c*9+:9]
    ))
    else $error("aw_append: saturation count of context %0d changed after the outcome", c);
  end

  a_err_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_err_valid |-> append_err_code == 2'd2 &&
      (append_err_rank == {3'd2, 17'd0} || (append_err_rank[19:17] == 3'd4 && append_err_rank[1:0] == 2'd1)))
  else $error("aw_append: error code or rank wrong");

endmodule
