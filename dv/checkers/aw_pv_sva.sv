// ============================================================================
// aw_pv_sva.sv : value array handshake and page order checker
// ============================================================================

module aw_pv_sva #(
    parameter VARIANT = 0
) (
    input logic          clk,
    input logic          rst_n,
    input logic          smax_pg_valid,
    input logic          pv_pg_ready,
    input logic          smax_pg_skip,
    input logic [   1:0] smax_pg_slot,
    input logic [   1:0] smax_pg_ctx,
    input logic          smax_pg_last,
    input logic          smax_p_valid,
    input logic          pv_p_ready,
    input logic [   5:0] smax_p_token,
    input logic [  15:0] smax_p_visible,
    input logic [   7:0] kvbuf_v_ready,
    input logic [   7:0] kvbuf_v_err,
    input logic          page_skip_q,
    input logic          pv_buf_rd_en,
    input logic [   1:0] pv_buf_rd_slot,
    input logic [   7:0] pv_buf_rd_addr,
    input logic          pv_v_release,
    input logic [   1:0] pv_v_release_slot,
    input logic [   1:0] pv_v_release_part,
    input logic          pv_v_release_drop,
    input logic          pv_acc_en,
    input logic          pv_acc_we,
    input logic [   7:0] pv_acc_addr,
    input logic          pv_out_valid,
    input logic          out_pv_ready,
    input logic [   1:0] pv_out_ctx,
    input logic [   3:0] pv_out_row,
    input logic [   1:0] pv_out_chunk,
    input logic [1023:0] pv_out_data,
    input logic          pv_out_last,
    input logic [ 511:0] pv_out_m,
    input logic [ 511:0] pv_out_l,
    input logic [16383:0] array_addend
);

  localparam int READS_PER_PAGE = (VARIANT != 0) ? 128 : 256;
  localparam int READS_PER_PART = READS_PER_PAGE / 2;
  localparam int PART_BIT = (VARIANT != 0) ? 6 : 7;

  wire header_fire = smax_pg_valid && pv_pg_ready;
  wire weight_fire = smax_p_valid && pv_p_ready;
  wire out_fire = pv_out_valid && out_pv_ready;

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pv_pg_ready, pv_p_ready, pv_buf_rd_en, pv_v_release, pv_acc_en, pv_out_valid}
  ))
  else $error("aw_pv: unknown control");

  // ---- Reset ----
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !pv_pg_ready && !pv_p_ready && !pv_out_valid && !pv_buf_rd_en && !pv_acc_en && !pv_v_release)
  else $error("aw_pv: port open in reset");

  // ---- Hidden products ----
  // A token taken in cycle c enters the page adders in chunks from cycle
  // c + 5 to c + 8. Every adder operand of a row that does not see the token
  // must then be +0, whatever the V holds.
  localparam int ADDER_STAGE = 5;
  localparam int LAST_ADDER_STAGE = ADDER_STAGE + 3;

  logic [15:0] hidden_rows[1:LAST_ADDER_STAGE];
  logic [15:0] hidden_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LAST_ADDER_STAGE; stage++) hidden_rows[stage] <= '0;
    end else begin
      hidden_rows[1] <= weight_fire ? ~smax_p_visible : 16'd0;
      for (int stage = 2; stage <= LAST_ADDER_STAGE; stage++) hidden_rows[stage] <= hidden_rows[stage-1];
    end
  end

  always_comb begin
    hidden_now = '0;
    for (int stage = ADDER_STAGE; stage <= LAST_ADDER_STAGE; stage++) begin
      hidden_now = hidden_now | hidden_rows[stage];
    end
  end

  function automatic logic hidden_addends_zero(logic [16383:0] addend, logic [15:0] rows);
    for (int row = 0; row < 16; row++) begin
      if (rows[row] && (addend[row*1024+:1024] != '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_hidden_product_zero :
  assert property (@(posedge clk) disable iff (!rst_n) hidden_addends_zero(
      array_addend, hidden_now
  ))
  else $error("aw_pv: nonzero product of a hidden row at the adders (rows %h)", hidden_now);

  c_hidden_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      weight_fire && (smax_p_visible != 16'hFFFF) && (smax_p_visible != 16'h0000));

  // ---- Output stream held until taken ----
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_out_valid && !out_pv_ready |=> pv_out_valid && $stable(
      {pv_out_ctx, pv_out_row, pv_out_chunk, pv_out_last, pv_out_data, pv_out_m, pv_out_l}
  ))
  else $error("aw_pv: output withdrawn or changed before ready");

  // ---- Page and token order ----
  // Tokens 0 to 63 follow each header in order, and a bare header (a page
  // that aw_smax skipped) brings none. A dropped page still takes every
  // weight that aw_smax sends.
  logic       page_open;
  logic       page_bare;
  logic [1:0] page_slot;
  logic [6:0] tokens;
  logic [7:0] reads_v0;
  logic [7:0] reads_v1;
  logic [1:0] released;
  logic       dropped;

  wire        read_part = pv_buf_rd_addr[PART_BIT];
  wire  [2:0] read_qtr = {pv_buf_rd_slot, read_part};
  wire  [2:0] v1_qtr = {page_slot, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_open <= 1'b0;
      tokens    <= '0;
      reads_v0  <= '0;
      reads_v1  <= '0;
      released  <= '0;
      dropped   <= 1'b0;
    end else begin
      if (header_fire) begin
        page_open <= 1'b1;
        page_bare <= smax_pg_skip;
        page_slot <= smax_pg_slot;
        tokens    <= '0;
        reads_v0  <= '0;
        reads_v1  <= '0;
        released  <= '0;
        dropped   <= 1'b0;
      end
      if (weight_fire) tokens <= tokens + 1'b1;
      if (pv_buf_rd_en && !read_part) reads_v0 <= reads_v0 + 1'b1;
      if (pv_buf_rd_en && read_part) reads_v1 <= reads_v1 + 1'b1;
      if (pv_v_release) released <= released | pv_v_release_part;
      if (pv_v_release && pv_v_release_drop) dropped <= 1'b1;
    end
  end

  a_header_after_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_fire |-> !page_open || ((released == 2'b11) && (tokens == (page_bare ? 0 : 64))))
  else $error("aw_pv: header taken before the previous page was released and its weights taken");

  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      weight_fire |-> page_open && !page_bare && (tokens < 64) && (smax_p_token == tokens[5:0]))
  else $error("aw_pv: token %0d taken, expected %0d", smax_p_token, tokens);

  // ---- V reads ----
  // Every read addresses a COMPUTING quarter of the page's own slot with its
  // error flag clear, within the quarter, before its release and never after
  // a drop. Token 32 of a page still read waits for V1.
  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_buf_rd_en |-> page_open && (pv_buf_rd_slot == page_slot) && kvbuf_v_ready[read_qtr] &&
                       !kvbuf_v_err[read_qtr] && !released[read_part] && !dropped && !page_skip_q)
  else $error("aw_pv: V read of quarter %0d not owned", $sampled(read_qtr));

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_buf_rd_en |-> (pv_buf_rd_addr < READS_PER_PAGE) &&
                       ((read_part ? reads_v1 : reads_v0) < READS_PER_PART))
  else $error("aw_pv: V read past the quarter");

  a_part_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      weight_fire && (smax_p_token == 6'd32) && !page_skip_q |->
          kvbuf_v_ready[v1_qtr] && !kvbuf_v_err[v1_qtr])
  else $error("aw_pv: token 32 taken before V1 is COMPUTING");

  // ---- V releases ----
  // Each quarter is released exactly once per page. A plain release names
  // COMPUTING quarters whose last word was read, and a drop release names
  // quarters of which nothing was read.
  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_v_release |-> page_open && (pv_v_release_slot == page_slot) &&
                       (pv_v_release_part != 2'b00) && ((pv_v_release_part & released) == 2'b00))
  else
    $error(
        "aw_pv: V release of part mask %b repeated or of another slot", $sampled(pv_v_release_part)
    );

  a_release_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_v_release && !pv_v_release_drop |->
          (!pv_v_release_part[0] || (reads_v0 == READS_PER_PART) && kvbuf_v_ready[{page_slot, 1'b0}]) &&
          (!pv_v_release_part[1] || (reads_v1 == READS_PER_PART) && kvbuf_v_ready[{page_slot, 1'b1}]))
  else
    $error(
        "aw_pv: plain release of part mask %b before its last read", $sampled(pv_v_release_part)
    );

  a_release_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_v_release && pv_v_release_drop |->
          (!pv_v_release_part[0] || (reads_v0 == 0)) && (!pv_v_release_part[1] || (reads_v1 == 0)))
  else $error("aw_pv: drop release of a read quarter, part mask %b", $sampled(pv_v_release_part));

  // ---- Final stream order ----
  logic [5:0] out_word;
  logic       out_open;
  logic [1:0] out_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word <= '0;
      out_open <= 1'b0;
    end else if (out_fire) begin
      out_word <= out_word + 1'b1;
      out_open <= !pv_out_last;
      out_ctx  <= pv_out_ctx;
    end
  end

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_out_valid |-> ({pv_out_row, pv_out_chunk} == out_word) &&
                       (pv_out_last == (out_word == 6'd63)))
  else $error("aw_pv: stream word %0d out of order", {pv_out_row, pv_out_chunk});

  a_out_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) pv_out_valid && out_open |-> pv_out_ctx == out_ctx)
  else $error("aw_pv: context changed inside a stream");

  a_out_stable_page :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire && !pv_out_last |=> $stable(
      pv_out_m
  ) && $stable(
      pv_out_l
  ))
  else $error("aw_pv: row maxima or sums changed inside a stream");

  // ---- Accumulator store ----
  // The final stream of a job never touches the store
  a_acc_quiet_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(pv_acc_en && pv_out_valid))
  else $error("aw_pv: store access during a final stream");

  a_acc_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) pv_acc_en |-> !$isunknown(
      {pv_acc_we, pv_acc_addr}
  ))
  else $error("aw_pv: unknown store address");

  // ---- Coverage ----
  c_last_page :
  cover property (@(posedge clk) disable iff (!rst_n) header_fire && smax_pg_last);
  c_bare_page :
  cover property (@(posedge clk) disable iff (!rst_n) header_fire && smax_pg_skip);
  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pv_out_valid && !out_pv_ready);
  c_store_write :
  cover property (@(posedge clk) disable iff (!rst_n) pv_acc_en && pv_acc_we);
  c_drop_both :
  cover property (@(posedge clk) disable iff (!rst_n)
      pv_v_release && pv_v_release_drop && (pv_v_release_part == 2'b11));
  c_drop_v1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      pv_v_release && pv_v_release_drop && (pv_v_release_part == 2'b10));
  c_part_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      smax_p_valid && (smax_p_token == 6'd32) && !kvbuf_v_ready[v1_qtr] && !page_skip_q && page_open);

endmodule
