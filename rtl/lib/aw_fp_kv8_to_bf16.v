// ============================================================================
// aw_fp_kv8_to_bf16.v : INT8 or E4M3 element to BF16, exact
// ============================================================================

module aw_fp_kv8_to_bf16 (
    code,
    result
);

  `include "aw_arith.vh"

  // ---- Parameters ----
  parameter FORMAT = AW_ELEM_INT8;

  // ---- Ports ----
  input wire [AW_KV8_W-1:0] code;
  output wire [AW_BF16_W-1:0] result;

  wire sign = code[AW_KV8_W-1];

  generate
    if (FORMAT == AW_ELEM_E4M3) begin : g_e4m3
      localparam LEAD_W = 2;
      localparam PAD_W = AW_BF16_FRAC_W - AW_E4M3_FRAC_W;
      localparam [AW_FP32_EXP_W-1:0] NORMAL_OFFSET = AW_FP32_BIAS -
          {{(AW_FP32_EXP_W - AW_E4M3_EXP_W) {1'b0}}, AW_E4M3_BIAS};
      localparam [AW_FP32_EXP_W-1:0] SUBNORMAL_BASE = NORMAL_OFFSET - AW_E4M3_FRAC_W + 1;

      // ---- Unpack ----
      wire [AW_E4M3_EXP_W-1:0] exponent = code[AW_KV8_W-2:AW_E4M3_FRAC_W];
      wire [AW_E4M3_FRAC_W-1:0] fraction = code[AW_E4M3_FRAC_W-1:0];
      wire is_nan = &code[AW_KV8_W-2:0];
      wire is_subnormal = ~|exponent;
      wire is_zero = is_subnormal & ~|fraction;

      // ---- Normalize subnormals ----
      // A subnormal code is f x 2^-9, so its leading one sets the exponent.
      reg [LEAD_W-1:0] lead;
      reg [AW_E4M3_FRAC_W-1:0] shifted;
      integer bit_index;

      always @(*) begin
        lead = {LEAD_W{1'b0}};
        for (bit_index = 1; bit_index < AW_E4M3_FRAC_W; bit_index = bit_index + 1) begin
          if (fraction[bit_index]) lead = bit_index[LEAD_W-1:0];
        end
        shifted = fraction << (AW_E4M3_FRAC_W - lead);
      end

      // ---- Pack ----
      wire [AW_FP32_EXP_W-1:0] normal_exponent = NORMAL_OFFSET +
          {{(AW_FP32_EXP_W - AW_E4M3_EXP_W) {1'b0}}, exponent};
      wire [AW_FP32_EXP_W-1:0] subnormal_exponent = SUBNORMAL_BASE +
          {{(AW_FP32_EXP_W - LEAD_W) {1'b0}}, lead};

      assign result = is_nan       ? AW_BF16_QNAN :
                      is_zero      ? {sign, {(AW_BF16_W - 1) {1'b0}}} :
                      is_subnormal ? {sign, subnormal_exponent, shifted, {PAD_W{1'b0}}} :
                                     {sign, normal_exponent, fraction, {PAD_W{1'b0}}};
    end else begin : g_int8
      localparam LEAD_W = 3;

      // ---- Magnitude and leading one ----
      // -128 keeps magnitude 0x80 unsigned, which gives exponent 127 + 7.
      reg [AW_KV8_W-1:0] magnitude;
      reg [LEAD_W-1:0] lead;
      reg [AW_BF16_FRAC_W-1:0] fraction;
      integer bit_index;

      always @(*) begin
        magnitude = sign ? (~code + 1'b1) : code;
        lead = {LEAD_W{1'b0}};
        for (bit_index = 1; bit_index < AW_KV8_W; bit_index = bit_index + 1) begin
          if (magnitude[bit_index]) lead = bit_index[LEAD_W-1:0];
        end
        fraction = magnitude[AW_BF16_FRAC_W-1:0] << (AW_BF16_FRAC_W - lead);
      end

      // ---- Pack ----
      wire [AW_FP32_EXP_W-1:0] exponent = AW_FP32_BIAS + {{(AW_FP32_EXP_W - LEAD_W) {1'b0}}, lead};

      assign result = (magnitude == {AW_KV8_W{1'b0}}) ? {AW_BF16_W{1'b0}} : {sign, exponent, fraction};
    end
  endgenerate

endmodule
