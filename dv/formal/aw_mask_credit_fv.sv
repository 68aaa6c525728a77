// ============================================================================
// aw_mask_credit_fv.sv : Formal harness for the page queue credits
// ============================================================================

module aw_mask_credit_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         csr_start_valid,
    input logic [  1:0] csr_start_ctx,
    input logic         csr_start_urgent,
    input logic         csr_start_alone,
    input logic [511:0] csr_start_desc,
    input logic         fetch_rd_ready,
    input logic         fetch_rd_valid,
    input logic [511:0] fetch_rd_data,
    input logic         fetch_rd_err,
    input logic         fetch_rd_last,
    input logic [  1:0] fetch_rd_ctx,
    input logic [  7:0] fetch_rd_user,
    input logic [  3:0] fetch_rd_beat,
    input logic         ptw_pg_ready,
    input logic         sched_pgq_pop,
    input logic [  1:0] sched_pgq_pop_ctx,
    input logic [  3:0] sched_abort
);

  localparam int CTX = 4;
  localparam int CREDITS = 4;

  logic       mask_pg_valid;
  logic [1:0] mask_pg_ctx;
  logic [3:0] mask_ctx_busy;

  aw_mask #(
      .VARIANT(0)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_start_valid  (csr_start_valid),
      .csr_start_ctx    (csr_start_ctx),
      .csr_start_urgent (csr_start_urgent),
      .csr_start_alone  (csr_start_alone),
      .csr_start_desc   (csr_start_desc),
      .mask_rd_valid    (),
      .fetch_rd_ready   (fetch_rd_ready),
      .mask_rd_addr     (),
      .mask_rd_beats    (),
      .mask_rd_ctx      (),
      .mask_rd_urgent   (),
      .mask_rd_user     (),
      .fetch_rd_valid   (fetch_rd_valid),
      .fetch_rd_data    (fetch_rd_data),
      .fetch_rd_err     (fetch_rd_err),
      .fetch_rd_last    (fetch_rd_last),
      .fetch_rd_ctx     (fetch_rd_ctx),
      .fetch_rd_user    (fetch_rd_user),
      .fetch_rd_beat    (fetch_rd_beat),
      .mask_pg_valid    (mask_pg_valid),
      .ptw_pg_ready     (ptw_pg_ready),
      .mask_pg_ctx      (mask_pg_ctx),
      .mask_pg_page     (),
      .mask_pg_idx      (),
      .mask_pg_count    (),
      .mask_pg_visit    (),
      .mask_pg_last     (),
      .mask_pg_tail     (),
      .mask_pg_end      (),
      .sched_pgq_pop    (sched_pgq_pop),
      .sched_pgq_pop_ctx(sched_pgq_pop_ctx),
      .sched_abort      (sched_abort),
      .mask_err_valid   (),
      .mask_err_ctx     (),
      .mask_err_code    (),
      .mask_err_rank    (),
      .mask_setup_done  (),
      .mask_ctx_busy    (mask_ctx_busy)
  );

  // ---- Reset at the first cycle ----
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

  // ---- Tokens held downstream ----
  // A token counts from its transfer to aw_ptw until aw_sched pops it from
  // the page queue of its context.
  wire            pg_fire = mask_pg_valid && ptw_pg_ready;
  logic [    2:0] held                                    [CTX];
  logic [CTX-1:0] opened;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= '0;
      for (int c = 0; c < CTX; c++) held[c] <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (csr_start_valid && csr_start_ctx == c) begin
          opened[c] <= 1'b1;
          held[c]   <= '0;
        end else begin
          held[c] <= held[c] + (pg_fire && mask_pg_ctx == c) - (sched_pgq_pop && sched_pgq_pop_ctx == c);
        end
      end
    end
  end

  // ---- Contract ----
  // A start finds its context idle with an empty page queue, and aw_sched
  // pops only a token it holds.
  always @* begin
    if (rst_n) begin
      assume (!csr_start_valid || (!mask_ctx_busy[csr_start_ctx] && held[csr_start_ctx] == 3'd0));
      assume (!sched_pgq_pop || held[sched_pgq_pop_ctx] != 3'd0);
    end
  end

  for (genvar c = 0; c < CTX; c++) begin : g_ctx
    wire in_output = mask_pg_valid && mask_pg_ctx == c;

    // ---- Credits never exceeded ----
    a_credit_bound :
    assert property (@(posedge clk) !rst_n || {1'b0, held[c]} + {3'd0, in_output} <= CREDITS);

    a_credit_count :
    assert property (@(posedge clk) !rst_n ||
                     {1'b0, dut.credit[c]} + {1'b0, held[c]} + {3'd0, in_output} == (opened[c] ? CREDITS : 0));
  end

  c_full :
  cover property (@(posedge clk) rst_n && held[1] == 3'd3);

endmodule
