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
    input logic [ 35:0] append_sat_count,
    input logic         csr_start_valid,
    input logic [  1:0] csr_start_ctx,
    input logic         ptw_tail_valid,
    input logic [  1:0] ptw_tail_ctx,
    input logic         beat_in,
    input logic         buf_rd,
    input logic         buf_we,
    input logic [  5:0] buf_addr,
    input logic         quant_rd,
    input logic         quant_wr,
    input logic         quant_pick,
    input logic [  1:0] quant_pick_ctx,
    input logic [  1:0] quant_ctx_q,
    input logic         quant_run_done,
    input logic [  3:0] quant_done_q,
    input logic         quant_out_valid,
    input logic [511:0] quant_out_data
);

  localparam logic [4:0] ROW_BEATS = (VARIANT != 0) ? 5'd2 : 5'd4;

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

  a_wd_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_pend_q |-> wd_push_ready)
  else $error("aw_append: write data queue overrun");

  // ---- Buffer port ----
  a_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {beat_in, buf_rd, quant_wr, quant_rd}
  ))
  else $error("aw_append: two users of the source buffer port in one cycle");

  // A tail for a context that already has one would change the rows under
  // a queued or running write.
  a_tail_once :
  assert property (@(posedge clk) disable iff (!rst_n) ptw_tail_valid |-> !tail_seen_q[ptw_tail_ctx])
  else $error("aw_append: second tail for context %0d in one job", ptw_tail_ctx);

  // ---- Outcome ----
  a_ok_fail_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (append_ok & append_fail) == '0)
  else $error("aw_append: append_ok and append_fail together");

  // ---- Quantized rows ----
  // Shadow flags, cleared by a start (source words) or by a start or tail
  // (row words), record which words of the buffer hold data of the current
  // job. fresh_q marks a quantizer run that no start or tail has overtaken.
  logic [31:0] source_written_q;
  logic [15:0] row_written_q;
  logic        fresh_q;
  logic [ 3:0] renewed;
  logic [ 3:0] writes_started_q;

  always_comb begin
    for (int c = 0; c < 4; c++)
    renewed[c] = (csr_start_valid && csr_start_ctx == c) || (ptw_tail_valid && ptw_tail_ctx == c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_written_q <= '0;
      row_written_q    <= '0;
      fresh_q          <= 1'b0;
      writes_started_q <= '0;
    end else begin
      if (buf_we && !buf_addr[5]) source_written_q[buf_addr[4:0]] <= 1'b1;
      if (buf_we && buf_addr[5] && !buf_addr[2])
        row_written_q[{buf_addr[4:3], buf_addr[1:0]}] <= 1'b1;
      if (eng_start) writes_started_q[queued_ctx] <= 1'b1;
      for (int c = 0; c < 4; c++) begin
        if (csr_start_valid && csr_start_ctx == c) begin
          source_written_q[c*8+:8] <= '0;
          writes_started_q[c]      <= 1'b0;
        end
        if (renewed[c]) row_written_q[c*4+:4] <= '0;
      end
      if (quant_pick) fresh_q <= 1'b1;
      else if (renewed[quant_ctx_q]) fresh_q <= 1'b0;
    end
  end

  if (VARIANT != 0) begin : g_rows
    a_row_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_rd |-> buf_addr[5] && !buf_addr[2] && row_written_q[{buf_addr[4:3], buf_addr[1:0]}])
    else $error("aw_append: row word %0d read before it was quantized for the job", buf_addr);

    a_source_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        quant_pick |-> &source_written_q[quant_pick_ctx*8+:8])
    else $error("aw_append: context %0d quantized before its source arrived", quant_pick_ctx);

    a_source_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        quant_rd |-> !buf_addr[5] && source_written_q[buf_addr[4:0]])
    else $error("aw_append: source word %0d read for quantizing before it arrived", buf_addr);

    a_quant_fresh :
    assert property (@(posedge clk) disable iff (!rst_n) quant_wr || quant_run_done |-> fresh_q)
    else
      $error(
          "aw_append: quantizer run for context %0d continued past a start or tail", quant_ctx_q
      );

    a_quant_complete :
    assert property (@(posedge clk) disable iff (!rst_n) quant_run_done |-> &row_written_q[quant_ctx_q*4+:4])
    else $error("aw_append: context %0d marked quantized with rows missing", quant_ctx_q);

    a_quant_gate :
    assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> quant_done_q[queued_ctx])
    else $error("aw_append: context %0d written before its rows were quantized", queued_ctx);

    a_quant_out_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        quant_out_valid && !quant_wr && !renewed[quant_ctx_q] |=> quant_out_valid && $stable(
        quant_out_data
    ))
    else $error("aw_append: quantized beat withdrawn or changed before it was written");
  end

  // ---- E4M3 codes ----
  if (VARIANT == 3) begin : g_e4m3
    logic [63:0] nan_byte;

    always_comb begin
      for (int b = 0; b < 64; b++) nan_byte[b] = quant_out_data[b*8+:7] == 7'h7F;
    end

    a_no_nan_code :
    assert property (@(posedge clk) disable iff (!rst_n) quant_out_valid |-> nan_byte == '0)
    else $error("aw_append: NaN code in a quantized -F8 beat");
  end

  // ---- Saturations ----
  for (genvar c = 0; c < 4; c++) begin : g_sat
    a_sat_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
        append_sat_count[c*9+:9] != 9'd0 |-> writes_started_q[c])
    else $error("aw_append: saturations of context %0d shown before its writes", c);

    a_sat_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        append_sat_count[c*9+:9] <= (VARIANT != 0 ? 9'd256 : 9'd0))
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
