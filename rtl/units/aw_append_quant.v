// ============================================================================
// aw_append_quant.v : 8-bit append row quantizer and scale reciprocals
// ============================================================================

module aw_append_quant #(
    parameter VARIANT = 1
) (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    ptw_tail_valid,
    ptw_tail_ctx,
    ptw_tail_kscale,
    ptw_tail_vscale,
    scale_ready,
    run_start,
    run_ctx,
    run_abort,
    src_ready,
    src_valid,
    src_data,
    out_valid,
    out_ready,
    out_data,
    run_done,
    run_sat
);

  `include "aw_params.vh"
  `include "aw_arith.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire csr_start_valid;
  input wire [AW_CTX_W-1:0] csr_start_ctx;
  input wire ptw_tail_valid;
  input wire [AW_CTX_W-1:0] ptw_tail_ctx;
  input wire [AW_FP_W-1:0] ptw_tail_kscale;
  input wire [AW_FP_W-1:0] ptw_tail_vscale;
  output wire [AW_CTX_NUM-1:0] scale_ready;
  input wire run_start;
  input wire [AW_CTX_W-1:0] run_ctx;
  input wire run_abort;
  output wire src_ready;
  input wire src_valid;
  input wire [AW_DATA_W-1:0] src_data;
  output wire out_valid;
  input wire out_ready;
  output wire [AW_DATA_W-1:0] out_data;
  output wire run_done;
  output wire [AW_SAT_W-1:0] run_sat;

  localparam FORMAT = (VARIANT == AW_VARIANT_F8) ? AW_ELEM_E4M3 : AW_ELEM_INT8;

  localparam LANES = 8;
  localparam LANE_COUNT_W = 4;
  localparam GROUP_W = 2;
  localparam GROUP_BITS = LANES * AW_BF16_W;
  localparam SLOT_W = GROUP_W + 1;
  localparam OUT_BEAT_W = 2;
  localparam QUANT_W = 8;
  localparam SIG_W = AW_FP32_FRAC_W + 1;
  localparam REM_W = SIG_W + 1;
  localparam QUOT_W = SIG_W + 2;
  localparam COUNT_W = 5;
  localparam EXP_W = 10;
  localparam PROD_W = 32;
  localparam X_SIG_W = AW_BF16_FRAC_W + 1;
  localparam PART_SIG_W = SIG_W / 2;
  localparam PART_W = X_SIG_W + PART_SIG_W;
  localparam SHIFT_W = 4;
  localparam ESUM_W = AW_FP32_EXP_W + 1;

  // ---- Scales per context (K, V) ----
  localparam HALVES = 2;

  // Two quotient bits per cycle
  localparam [COUNT_W-1:0] DIV_STEPS = QUOT_W / 2;

  // ---- FP32 and BF16 sign bits ----
  localparam FP_SIGN = AW_FP32_W - 1;
  localparam BF_SIGN = AW_BF16_W - 1;

  // Exponent sums x_exp + r_exp that decide an INT8 result
  localparam [ESUM_W-1:0] ESUM_ROUND_LO = 9'd252;
  localparam [ESUM_W-1:0] ESUM_SAT = 9'd261;

  localparam [QUANT_W-1:0] QMAX = 127;

  // ---- E4M3 rounding ----
  localparam LEAD_W = 5;
  localparam FIELD_W = AW_E4M3_EXP_W;
  localparam ALIGN_W = PROD_W + 4;
  localparam ALIGN_SHIFT_W = 6;
  localparam [LEAD_W-1:0] LEAD_TOP = {LEAD_W{1'b1}};
  localparam [EXP_W-1:0] ESUM_FIELD = 10'd246;
  localparam [EXP_W-1:0] ESUM_ALIGN = 10'd243;
  localparam [ALIGN_SHIFT_W-1:0] LEAD_ALIGN = 6'd4;

  // ---- Divider states ----
  localparam DV_W = 3;
  localparam [DV_W-1:0] DV_IDLE = 3'd0;
  localparam [DV_W-1:0] DV_LOAD = 3'd1;
  localparam [DV_W-1:0] DV_DIV = 3'd2;
  localparam [DV_W-1:0] DV_ROUND = 3'd3;
  localparam [DV_W-1:0] DV_WRITE = 3'd4;

  integer ci;
  integer li;
  integer ti;

  function [LEAD_W-1:0] leading_zeros;
    input [PROD_W-1:0] product;
    integer k;
    begin
      leading_zeros = LEAD_TOP;
      for (k = 0; k < PROD_W; k = k + 1) begin
        if (product[k]) leading_zeros = LEAD_TOP - k[LEAD_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // ---- Scale table ----
  // ==========================================================================
  // Each entry holds the page scales until the divider replaces them with
  // their reciprocals, which ready_q then marks.
  reg [AW_FP_W-1:0] kvalue_q[0:AW_CTX_NUM-1];
  reg [AW_FP_W-1:0] vvalue_q[0:AW_CTX_NUM-1];
  reg [AW_CTX_NUM-1:0] pending_q;
  reg [AW_CTX_NUM-1:0] ready_q;

  reg [DV_W-1:0] dv_state_q;
  reg [AW_CTX_W-1:0] dv_ctx_q;

  reg [AW_CTX_W-1:0] pick_ctx;

  always @(*) begin
    pick_ctx = {AW_CTX_W{1'b0}};
    for (ci = AW_CTX_NUM - 1; ci >= 0; ci = ci - 1) begin
      if (pending_q[ci]) begin
        pick_ctx = ci[AW_CTX_W-1:0];
      end
    end
  end

  // A start that meets the pick would leave the old job's scales marked
  // ready for the new job, so the pick waits a cycle.
  wire dv_pick = (dv_state_q == DV_IDLE) && (|pending_q) && !(csr_start_valid && (csr_start_ctx == pick_ctx));
  wire dv_abort = (dv_state_q != DV_IDLE) &&
      ((ptw_tail_valid && (ptw_tail_ctx == dv_ctx_q)) || (csr_start_valid && (csr_start_ctx == dv_ctx_q)));
  wire dv_write = (dv_state_q == DV_WRITE) && !dv_abort;
  wire [HALVES*AW_FP_W-1:0] dv_result;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {AW_CTX_NUM{1'b0}};
      ready_q   <= {AW_CTX_NUM{1'b0}};
    end else begin
      for (ti = 0; ti < AW_CTX_NUM; ti = ti + 1) begin
        if (dv_pick && (pick_ctx == ti[AW_CTX_W-1:0])) begin
          pending_q[ti] <= 1'b0;
        end
        if (dv_write && (dv_ctx_q == ti[AW_CTX_W-1:0])) begin
          ready_q[ti] <= 1'b1;
        end
        if (ptw_tail_valid && (ptw_tail_ctx == ti[AW_CTX_W-1:0])) begin
          pending_q[ti] <= 1'b1;
          ready_q[ti]   <= 1'b0;
        end
        if (csr_start_valid && (csr_start_ctx == ti[AW_CTX_W-1:0])) begin
          pending_q[ti] <= 1'b0;
          ready_q[ti]   <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (ti = 0; ti < AW_CTX_NUM; ti = ti + 1) begin
      if (ptw_tail_valid && (ptw_tail_ctx == ti[AW_CTX_W-1:0])) begin
        kvalue_q[ti] <= ptw_tail_kscale;
        vvalue_q[ti] <= ptw_tail_vscale;
      end else if (dv_write && (dv_ctx_q == ti[AW_CTX_W-1:0])) begin
        kvalue_q[ti] <= dv_result[0+:AW_FP_W];
        vvalue_q[ti] <= dv_result[AW_FP_W+:AW_FP_W];
      end
    end
  end

  assign scale_ready = ready_q;

  // ==========================================================================
  // ---- Reciprocal divider ----
  // ==========================================================================
  // The K and V scales of a context are divided side by side. Two restoring
  // steps per cycle give 26 quotient bits of 1/m for the significand m in
  // [1, 2), then the remainder supplies the sticky bit, so the rounded result
  // is exact, subnormal results included.
  reg [COUNT_W-1:0] dv_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dv_state_q <= DV_IDLE;
      dv_ctx_q   <= {AW_CTX_W{1'b0}};
      dv_count_q <= {COUNT_W{1'b0}};
    end else if (dv_abort) begin
      dv_state_q <= DV_IDLE;
    end else begin
      case (dv_state_q)
        DV_IDLE: begin
          if (dv_pick) begin
            dv_state_q <= DV_LOAD;
            dv_ctx_q   <= pick_ctx;
          end
        end
        DV_LOAD: begin
          dv_count_q <= {COUNT_W{1'b0}};
          dv_state_q <= DV_DIV;
        end
        DV_DIV: begin
          dv_count_q <= dv_count_q + 1'b1;
          if (dv_count_q == DIV_STEPS - 1'b1) begin
            dv_state_q <= DV_ROUND;
          end
        end
        DV_ROUND: begin
          dv_state_q <= DV_WRITE;
        end
        DV_WRITE: begin
          dv_state_q <= DV_IDLE;
        end
        default: dv_state_q <= DV_IDLE;
      endcase
    end
  end

  genvar hi;
  generate
    for (hi = 0; hi < HALVES; hi = hi + 1) begin : g_recip
      reg sign_q;
      reg special_q;
      reg [AW_FP_W-1:0] special_value_q;
      reg signed [EXP_W-1:0] exp_q;
      reg [SIG_W-1:0] sig_q;
      reg [SIG_W+1:0] sig_three_q;
      reg [REM_W-1:0] rem_q;
      reg [QUOT_W-1:0] quot_q;
      reg [FP_SIGN-1:0] mag_q;
      reg up_q;

      wire [AW_FP_W-1:0] operand = (hi == 0) ? kvalue_q[dv_ctx_q] : vvalue_q[dv_ctx_q];
      wire [AW_FP32_EXP_W-1:0] op_exp = operand[AW_FP32_FRAC_W+:AW_FP32_EXP_W];
      wire [AW_FP32_FRAC_W-1:0] op_frac = operand[AW_FP32_FRAC_W-1:0];
      wire op_nan = (&op_exp) && (|op_frac);
      wire op_inf = (&op_exp) && !(|op_frac);

      // A subnormal scale is read as zero, so its reciprocal is infinite.
      wire op_zero = !(|op_exp);

      // ---- Two restoring steps ----
      // The three differences that the two steps can need are formed side
      // by side, so the cycle holds one subtraction, not two in a row.
      wire [REM_W+1:0] rem_wide = {2'b00, rem_q};
      wire [REM_W+1:0] rem_twice = {1'b0, rem_q, 1'b0};
      wire [REM_W+1:0] diff_one = rem_wide - {3'b000, sig_q};
      wire [REM_W+1:0] diff_two = rem_twice - {3'b000, sig_q};
      wire [REM_W+1:0] diff_three = rem_twice - {1'b0, sig_three_q};
      wire first_ge = !diff_one[REM_W+1];
      wire second_ge = first_ge ? !diff_three[REM_W+1] : !diff_two[REM_W+1];
      wire [SIG_W-1:0] second_rem = first_ge ?
          (second_ge ? diff_three[SIG_W-1:0] : {diff_one[SIG_W-2:0], 1'b0}) :
          (second_ge ? diff_two[SIG_W-1:0] : {rem_q[SIG_W-2:0], 1'b0});

      always @(posedge clk) begin
        case (dv_state_q)
          DV_LOAD: begin
            // A NaN scale keeps its sign in r, because the -F8 zero of a
            // zero x takes the sign of the scale from r.
            sign_q <= operand[FP_SIGN];
            special_q <= op_nan || op_inf || op_zero;
            special_value_q <= {
              operand[FP_SIGN],
              op_nan ? AW_FP32_QNAN[FP_SIGN-1:0] : op_inf ? {FP_SIGN{1'b0}} : AW_FP32_POS_INF[FP_SIGN-1:0]
            };
            sig_q <= {1'b1, op_frac};
            sig_three_q <= {1'b0, 1'b1, op_frac, 1'b0} + {2'b00, 1'b1, op_frac};
            exp_q <= $signed({{(EXP_W - AW_FP32_EXP_W) {1'b0}}, op_exp}) - 10'sd127;
            rem_q <= {2'b01, {AW_FP32_FRAC_W{1'b0}}};
            quot_q <= {QUOT_W{1'b0}};
          end
          DV_DIV: begin
            quot_q <= {quot_q[QUOT_W-3:0], first_ge, second_ge};
            rem_q  <= {second_rem, 1'b0};
          end
          default: begin
          end
        endcase
      end

      // ---- Rounding ----
      // 1/m is exactly 1 only for m = 1, the one case with the leading bit set.
      wire quot_one = quot_q[QUOT_W-1];
      wire [SIG_W-1:0] quot_sig = quot_one ? quot_q[QUOT_W-1:2] : quot_q[QUOT_W-2:1];
      wire quot_guard = quot_one ? quot_q[1] : quot_q[0];
      wire quot_sticky = (quot_one && quot_q[0]) || (|rem_q);
      wire signed [EXP_W-1:0] result_exp = (quot_one ? 10'sd127 : 10'sd126) - exp_q;

      reg [FP_SIGN-1:0] result_mag;
      reg result_guard;
      reg result_sticky;

      always @(*) begin
        if (result_exp >= 10'sd1) begin
          result_mag    = {result_exp[AW_FP32_EXP_W-1:0], quot_sig[SIG_W-2:0]};
          result_guard  = quot_guard;
          result_sticky = quot_sticky;
        end else if (result_exp == 10'sd0) begin
          result_mag    = {{AW_FP32_EXP_W{1'b0}}, quot_sig[SIG_W-1:1]};
          result_guard  = quot_sig[0];
          result_sticky = quot_guard || quot_sticky;
        end else begin
          result_mag    = {{(AW_FP32_EXP_W + 1) {1'b0}}, quot_sig[SIG_W-1:2]};
          result_guard  = quot_sig[1];
          result_sticky = quot_sig[0] || quot_guard || quot_sticky;
        end
      end

      // The increment waits for the write cycle, because the exponent select
      // and the increment together with the table write do not fit one cycle.
      always @(posedge clk) begin
        if (dv_state_q == DV_ROUND) begin
          mag_q <= result_mag;
          up_q  <= result_guard && (result_sticky || result_mag[0]);
        end
      end

      wire [FP_SIGN-1:0] rounded_mag = mag_q + {{(FP_SIGN - 1) {1'b0}}, up_q};

      assign dv_result[hi*AW_FP_W+:AW_FP_W] = special_q ? special_value_q : {sign_q, rounded_mag};
    end
  endgenerate

  // ==========================================================================
  // ---- Element issue ----
  // ==========================================================================
  // A source beat of 32 elements is taken in four groups of eight. Two
  // source beats make one 64-byte write beat, and beats 2 and 3 are the V
  // row. The stages move together and stand still while a finished write
  // beat waits for the RAM port.
  reg [AW_CTX_W-1:0] run_ctx_q;
  reg [OUT_BEAT_W-1:0] issue_beat_q;
  reg [OUT_BEAT_W-1:0] out_beat_q;
  reg half_q;
  reg [GROUP_W-1:0] group_q;
  reg src_full_q;
  reg [AW_DATA_W-1:0] src_q;
  reg out_full_q;
  reg s1_valid_q;
  reg s2_valid_q;
  reg s3_valid_q;
  reg done_q;

  wire flush = run_start || run_abort;
  wire out_fire = out_full_q && out_ready;
  wire advance = !out_full_q || out_ready;
  wire last_group = (group_q == {GROUP_W{1'b1}});
  wire issue = advance && (src_full_q || src_valid);

  // The next source read is issued as the last group leaves, and its first
  // group is taken from the RAM output in the cycle it arrives. A full
  // write beat holds the read back even in the cycle it is written, because
  // that write takes the RAM port, so src_ready needs no input of the port.
  assign src_ready = !src_valid && (!src_full_q || (last_group && !out_full_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_ctx_q    <= {AW_CTX_W{1'b0}};
      issue_beat_q <= {OUT_BEAT_W{1'b0}};
      out_beat_q   <= {OUT_BEAT_W{1'b0}};
      half_q       <= 1'b0;
      group_q      <= {GROUP_W{1'b0}};
      src_full_q   <= 1'b0;
    end else if (flush) begin
      if (run_start) begin
        run_ctx_q <= run_ctx;
      end
      issue_beat_q <= {OUT_BEAT_W{1'b0}};
      out_beat_q   <= {OUT_BEAT_W{1'b0}};
      half_q       <= 1'b0;
      group_q      <= {GROUP_W{1'b0}};
      src_full_q   <= 1'b0;
    end else begin
      if (src_valid) begin
        src_full_q <= 1'b1;
      end else if (issue && last_group) begin
        src_full_q <= 1'b0;
      end
      if (issue) begin
        group_q <= group_q + 1'b1;
        if (last_group) begin
          half_q <= !half_q;
          if (half_q) begin
            issue_beat_q <= issue_beat_q + 1'b1;
          end
        end
      end
      if (out_fire) begin
        out_beat_q <= out_beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (src_valid) begin
      src_q <= src_data;
    end
  end

  wire [GROUP_BITS-1:0] group_data = src_valid ? src_data[GROUP_BITS-1:0] : src_q[group_q*GROUP_BITS+:GROUP_BITS];
  wire [AW_FP_W-1:0] recip = issue_beat_q[1] ? vvalue_q[run_ctx_q] : kvalue_q[run_ctx_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (flush) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  // ==========================================================================
  // ---- Stage 1 : operands ----
  // ==========================================================================
  reg [GROUP_BITS-1:0] group_s1;
  reg [AW_FP_W-1:0] recip_s1;
  reg [SLOT_W-1:0] slot_s1;

  always @(posedge clk) begin
    if (issue) begin
      group_s1 <= group_data;
      recip_s1 <= recip;
      slot_s1  <= {half_q, group_q};
    end
  end

  // ==========================================================================
  // ---- Stage 2 : partial products ----
  // ==========================================================================
  wire [AW_FP32_EXP_W-1:0] r_exp = recip_s1[AW_FP32_FRAC_W+:AW_FP32_EXP_W];
  wire [AW_FP32_FRAC_W-1:0] r_frac = recip_s1[AW_FP32_FRAC_W-1:0];
  wire r_hidden = |r_exp;
  wire r_nan = (&r_exp) && (|r_frac);
  wire r_inf = (&r_exp) && !(|r_frac);
  wire r_zero = !r_hidden && !(|r_frac);
  wire [SIG_W-1:0] r_sig = {r_hidden, r_frac};
  wire [AW_FP32_EXP_W-1:0] r_exp_eff = r_hidden ? r_exp : {{(AW_FP32_EXP_W - 1) {1'b0}}, 1'b1};

  reg [PART_W-1:0] lane_low[0:LANES-1];
  reg [PART_W-1:0] lane_high[0:LANES-1];
  reg [ESUM_W-1:0] lane_esum[0:LANES-1];
  reg [LANES-1:0] lane_sign;
  reg [LANES-1:0] lane_zero;
  reg [LANES-1:0] lane_nan;
  reg [LANES-1:0] lane_inf;
  reg [AW_BF16_W-1:0] x;
  reg [X_SIG_W-1:0] x_sig;
  reg x_nan;
  reg x_inf;
  reg x_zero;

  // A zero or subnormal x wins over every r, then a NaN r, then inf x 0.
  always @(*) begin
    for (li = 0; li < LANES; li = li + 1) begin
      x = group_s1[li*AW_BF16_W+:AW_BF16_W];
      x_nan = (&x[AW_BF16_FRAC_W+:AW_FP32_EXP_W]) && (|x[AW_BF16_FRAC_W-1:0]);
      x_inf = (&x[AW_BF16_FRAC_W+:AW_FP32_EXP_W]) && !(|x[AW_BF16_FRAC_W-1:0]);
      x_zero = !(|x[AW_BF16_FRAC_W+:AW_FP32_EXP_W]);
      x_sig = {1'b1, x[AW_BF16_FRAC_W-1:0]};
      lane_low[li] = {{PART_SIG_W{1'b0}}, x_sig} * {{X_SIG_W{1'b0}}, r_sig[PART_SIG_W-1:0]};
      lane_high[li] = {{PART_SIG_W{1'b0}}, x_sig} * {{X_SIG_W{1'b0}}, r_sig[SIG_W-1:PART_SIG_W]};
      lane_esum[li] = {1'b0, x[AW_BF16_FRAC_W+:AW_FP32_EXP_W]} + {1'b0, r_exp_eff};
      lane_sign[li] = x[BF_SIGN] ^ recip_s1[FP_SIGN];
      lane_zero[li] = !x_nan && (x_zero || (r_zero && !x_inf && !r_nan));
      lane_nan[li] = x_nan || (!x_zero && (r_nan || (x_inf && r_zero)));
      lane_inf[li] = !x_nan && !x_zero && !r_nan && (x_inf || r_inf) && !(x_inf && r_zero);
    end
  end

  reg [PART_W-1:0] low_s2  [0:LANES-1];
  reg [PART_W-1:0] high_s2 [0:LANES-1];
  reg [ESUM_W-1:0] esum_s2 [0:LANES-1];
  reg [ LANES-1:0] sign_s2;
  reg [ LANES-1:0] zero_s2;
  reg [ LANES-1:0] nan_s2;
  reg [ LANES-1:0] inf_s2;
  reg [SLOT_W-1:0] slot_s2;

  always @(posedge clk) begin
    if (advance && s1_valid_q) begin
      for (li = 0; li < LANES; li = li + 1) begin
        low_s2[li]  <= lane_low[li];
        high_s2[li] <= lane_high[li];
        esum_s2[li] <= lane_esum[li];
      end
      sign_s2 <= lane_sign;
      zero_s2 <= lane_zero;
      nan_s2  <= lane_nan;
      inf_s2  <= lane_inf;
      slot_s2 <= slot_s1;
    end
  end

  // ==========================================================================
  // ---- Stage 3 : exact product ----
  // ==========================================================================
  // The product, the exponent sum and the class flags are the same for any
  // element format, and only the rounding stage below reads the format.
  reg [PROD_W-1:0] prod_s3 [0:LANES-1];
  reg [ESUM_W-1:0] esum_s3 [0:LANES-1];
  reg [ LANES-1:0] sign_s3;
  reg [ LANES-1:0] zero_s3;
  reg [ LANES-1:0] nan_s3;
  reg [ LANES-1:0] inf_s3;
  reg [SLOT_W-1:0] slot_s3;

  always @(posedge clk) begin
    if (advance && s2_valid_q) begin
      for (li = 0; li < LANES; li = li + 1) begin
        prod_s3[li] <= {high_s2[li], {PART_SIG_W{1'b0}}} + {{PART_SIG_W{1'b0}}, low_s2[li]};
        esum_s3[li] <= esum_s2[li];
      end
      sign_s3 <= sign_s2;
      zero_s3 <= zero_s2;
      nan_s3  <= nan_s2;
      inf_s3  <= inf_s2;
      slot_s3 <= slot_s2;
    end
  end

  // ==========================================================================
  // ---- Rounding stages ----
  // ==========================================================================
  // Each form gives the values and saturations of one group, with the valid
  // and slot of the stage that holds it.
  reg [QUANT_W-1:0] value[0:LANES-1];
  reg [LANES-1:0] sat;
  wire round_valid;
  wire [SLOT_W-1:0] round_slot;

  generate
    if (FORMAT == AW_ELEM_INT8) begin : g_int8

      // ---- Stage 4 : round and clamp ----
      // With a normal r the product is at least 2^esum x 2^-254, so a sum of
      // 261 or more is at least 128 and a sum of 251 or less is below one
      // half. The window between keeps eight integer bits after a left shift
      // of esum - 252.
      reg [PROD_W+QUANT_W-1:0] shifted;
      reg [QUANT_W:0] rounded;
      reg [QUANT_W-2:0] magnitude;
      reg [SHIFT_W-1:0] shift;

      always @(*) begin
        for (li = 0; li < LANES; li = li + 1) begin
          shift = esum_s3[li][SHIFT_W-1:0] - ESUM_ROUND_LO[SHIFT_W-1:0];
          shifted = {{QUANT_W{1'b0}}, prod_s3[li]} << shift;
          rounded   = {1'b0, shifted[PROD_W+:QUANT_W]} +
              {{QUANT_W{1'b0}}, shifted[PROD_W-1] && ((|shifted[PROD_W-2:0]) || shifted[PROD_W])};
          magnitude = rounded[QUANT_W-2:0];
          sat[li] = 1'b0;
          if (zero_s3[li] || nan_s3[li] || (esum_s3[li] < ESUM_ROUND_LO)) begin
            magnitude = {(QUANT_W - 1) {1'b0}};
            sat[li]   = nan_s3[li];
          end else if (inf_s3[li] || (esum_s3[li] >= ESUM_SAT) || (rounded > {1'b0, QMAX})) begin
            magnitude = QMAX[QUANT_W-2:0];
            sat[li]   = 1'b1;
          end
          value[li] = sign_s3[li] ? ({QUANT_W{1'b0}} - {1'b0, magnitude}) : {1'b0, magnitude};
        end
      end

      assign round_valid = s3_valid_q;
      assign round_slot  = slot_s3;

    end else begin : g_e4m3

      // ---- Stage 4 : leading one ----
      // The product is prod x 2^(esum - 284), so with lead leading zeros its
      // E4M3 exponent field is esum - lead - 246. A field of 0 or less gives
      // a subnormal result, whose bit of weight 2^-9 is placed by esum alone
      // and lands on bit 32 after a left shift of esum - 243. An esum below
      // 243 leaves a product under 2^-10, which rounds to zero.
      reg [LEAD_W-1:0] lead;
      reg [EXP_W-1:0] field;
      reg [EXP_W-1:0] align;
      reg normal;
      reg [ALIGN_SHIFT_W-1:0] lane_shift[0:LANES-1];
      reg [FIELD_W-1:0] lane_field[0:LANES-1];
      reg [LANES-1:0] lane_tiny;
      reg [LANES-1:0] lane_huge;

      always @(*) begin
        for (li = 0; li < LANES; li = li + 1) begin
          lead = leading_zeros(prod_s3[li]);
          field = {1'b0, esum_s3[li]} - ESUM_FIELD - {{(EXP_W - LEAD_W) {1'b0}}, lead};
          align = {1'b0, esum_s3[li]} - ESUM_ALIGN;
          normal = !field[EXP_W-1] && (|field);
          lane_shift[li] = normal ? ({1'b0, lead} + LEAD_ALIGN) : align[ALIGN_SHIFT_W-1:0];
          lane_field[li] = normal ? field[FIELD_W-1:0] : {FIELD_W{1'b0}};
          lane_tiny[li] = !nan_s3[li] && (zero_s3[li] || (!inf_s3[li] && !normal && align[EXP_W-1]));
          lane_huge[li] = !nan_s3[li] && !zero_s3[li] && (inf_s3[li] || (normal && (|field[EXP_W-2:FIELD_W])));
        end
      end

      reg [PROD_W-1:0] prod_s4[0:LANES-1];
      reg [ALIGN_SHIFT_W-1:0] shift_s4[0:LANES-1];
      reg [FIELD_W-1:0] field_s4[0:LANES-1];
      reg [LANES-1:0] sign_s4;
      reg [LANES-1:0] nan_s4;
      reg [LANES-1:0] tiny_s4;
      reg [LANES-1:0] huge_s4;
      reg [SLOT_W-1:0] slot_s4;
      reg s4_valid_q;

      always @(posedge clk) begin
        if (advance && s3_valid_q) begin
          for (li = 0; li < LANES; li = li + 1) begin
            prod_s4[li]  <= prod_s3[li];
            shift_s4[li] <= lane_shift[li];
            field_s4[li] <= lane_field[li];
          end
          sign_s4 <= sign_s3;
          nan_s4  <= nan_s3;
          tiny_s4 <= lane_tiny;
          huge_s4 <= lane_huge;
          slot_s4 <= slot_s3;
        end
      end

      // ---- Stage 5 : alignment ----
      // A normal result has its leading one on bit 35 and a subnormal one
      // below it, so no set bit is shifted out.
      reg [ALIGN_W-1:0] aligned;
      reg [AW_E4M3_FRAC_W-1:0] lane_frac[0:LANES-1];
      reg [LANES-1:0] lane_guard;
      reg [LANES-1:0] lane_sticky;

      always @(*) begin
        for (li = 0; li < LANES; li = li + 1) begin
          aligned = {{(ALIGN_W - PROD_W) {1'b0}}, prod_s4[li]} << shift_s4[li];
          lane_frac[li] = aligned[PROD_W+:AW_E4M3_FRAC_W];
          lane_guard[li] = aligned[PROD_W-1];
          lane_sticky[li] = |aligned[PROD_W-2:0];
        end
      end

      reg [AW_E4M3_FRAC_W-1:0] frac_s5[0:LANES-1];
      reg [FIELD_W-1:0] field_s5[0:LANES-1];
      reg [LANES-1:0] guard_s5;
      reg [LANES-1:0] sticky_s5;
      reg [LANES-1:0] sign_s5;
      reg [LANES-1:0] nan_s5;
      reg [LANES-1:0] tiny_s5;
      reg [LANES-1:0] huge_s5;
      reg [SLOT_W-1:0] slot_s5;
      reg s5_valid_q;

      always @(posedge clk) begin
        if (advance && s4_valid_q) begin
          for (li = 0; li < LANES; li = li + 1) begin
            frac_s5[li]  <= lane_frac[li];
            field_s5[li] <= field_s4[li];
          end
          guard_s5  <= lane_guard;
          sticky_s5 <= lane_sticky;
          sign_s5   <= sign_s4;
          nan_s5    <= nan_s4;
          tiny_s5   <= tiny_s4;
          huge_s5   <= huge_s4;
          slot_s5   <= slot_s4;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s4_valid_q <= 1'b0;
          s5_valid_q <= 1'b0;
        end else if (flush) begin
          s4_valid_q <= 1'b0;
          s5_valid_q <= 1'b0;
        end else if (advance) begin
          s4_valid_q <= s3_valid_q;
          s5_valid_q <= s4_valid_q;
        end
      end

      // ---- Stage 6 : round and saturate ----
      // The field and fraction are incremented as one code, so a carry out of
      // the fraction moves a result up one binade, and a subnormal 7.5 x 2^-9
      // becomes 0x08.
      reg [QUANT_W-1:0] rounded;
      reg over;

      always @(*) begin
        for (li = 0; li < LANES; li = li + 1) begin
          rounded = {1'b0, field_s5[li], frac_s5[li]} +
              {{(QUANT_W - 1) {1'b0}}, guard_s5[li] && (sticky_s5[li] || frac_s5[li][0])};
          over = huge_s5[li] || (rounded > AW_E4M3_MAX);
          sat[li] = nan_s5[li] || (!tiny_s5[li] && over);
          if (nan_s5[li]) begin
            value[li] = {QUANT_W{1'b0}};
          end else if (tiny_s5[li]) begin
            value[li] = {sign_s5[li], {(QUANT_W - 1) {1'b0}}};
          end else if (over) begin
            value[li] = {sign_s5[li], AW_E4M3_MAX[QUANT_W-2:0]};
          end else begin
            value[li] = {sign_s5[li], rounded[QUANT_W-2:0]};
          end
        end
      end

      assign round_valid = s5_valid_q;
      assign round_slot  = slot_s5;

    end
  endgenerate

  // ---- Write beat ----
  reg [AW_DATA_W-1:0] out_q;
  reg [LANES-1:0] beat_sat_q;

  always @(posedge clk) begin
    if (advance && round_valid) begin
      for (li = 0; li < LANES; li = li + 1) begin
        out_q[(round_slot*LANES+li)*QUANT_W+:QUANT_W] <= value[li];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_full_q <= 1'b0;
      beat_sat_q <= {LANES{1'b0}};
      done_q     <= 1'b0;
    end else if (flush) begin
      out_full_q <= 1'b0;
      beat_sat_q <= {LANES{1'b0}};
      done_q     <= 1'b0;
    end else begin
      beat_sat_q <= (advance && round_valid) ? sat : {LANES{1'b0}};
      done_q     <= out_fire && (out_beat_q == {OUT_BEAT_W{1'b1}});
      if (advance && round_valid && (round_slot == {SLOT_W{1'b1}})) begin
        out_full_q <= 1'b1;
      end else if (out_fire) begin
        out_full_q <= 1'b0;
      end
    end
  end

  assign out_valid = out_full_q;
  assign out_data  = out_q;

  // ==========================================================================
  // ---- Saturation count ----
  // ==========================================================================
  // The last beat is taken no earlier than the cycle its saturations reach
  // beat_sat_q, so the count is complete when done_q rises a cycle later.
  reg [AW_SAT_W-1:0] count_q;
  reg [LANE_COUNT_W-1:0] sat_lanes;

  always @(*) begin
    sat_lanes = {LANE_COUNT_W{1'b0}};
    for (li = 0; li < LANES; li = li + 1) begin
      sat_lanes = sat_lanes + {{(LANE_COUNT_W - 1) {1'b0}}, beat_sat_q[li]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {AW_SAT_W{1'b0}};
    end else if (flush) begin
      count_q <= {AW_SAT_W{1'b0}};
    end else begin
      count_q <= count_q + {{(AW_SAT_W - LANE_COUNT_W) {1'b0}}, sat_lanes};
    end
  end

  assign run_done = done_q;
  assign run_sat  = count_q;

endmodule
