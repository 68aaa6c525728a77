// ============================================================================
// aw_arith.vh : floating-point widths, constants and latencies
// ============================================================================

// Every includer uses only some of these names, so unused ones are waived.
// verilator lint_off UNUSEDPARAM

// ---- Widths ----------------------------------------------------------------
localparam AW_FP32_W = 32;
localparam AW_BF16_W = 16;
localparam AW_FP32_EXP_W = 8;
localparam AW_FP32_FRAC_W = 23;
localparam AW_BF16_FRAC_W = 7;
localparam AW_KV8_W = 8;
localparam AW_E4M3_EXP_W = 4;
localparam AW_E4M3_FRAC_W = 3;

// ---- 8-bit element formats -------------------------------------------------
localparam AW_ELEM_INT8 = 0;
localparam AW_ELEM_E4M3 = 1;

// ---- Constants -------------------------------------------------------------
localparam [AW_FP32_W-1:0] AW_FP32_QNAN = 32'h7FC00000;
localparam [AW_FP32_W-1:0] AW_FP32_POS_INF = 32'h7F800000;
localparam [AW_FP32_W-1:0] AW_FP32_NEG_INF = 32'hFF800000;
localparam [AW_FP32_W-1:0] AW_FP32_ONE = 32'h3F800000;
localparam [AW_BF16_W-1:0] AW_BF16_QNAN = 16'h7FC0;
localparam [7:0] AW_FP32_BIAS = 8'd127;
localparam [3:0] AW_E4M3_BIAS = 4'd7;
localparam [AW_KV8_W-1:0] AW_E4M3_MAX = 8'h7E;
localparam [AW_KV8_W-1:0] AW_E4M3_NAN = 8'h7F;

// ---- Pipeline latencies in cycles -----------------------------------------
localparam AW_LAT_BMUL = 1;
localparam AW_LAT_BMUL_SPLIT = 2;
localparam AW_LAT_FADD = 3;
localparam AW_LAT_FADD_SPLIT = 4;
localparam AW_LAT_FMUL = 3;
localparam AW_LAT_FMUL_SPLIT = 5;
localparam AW_LAT_EXP2 = 8;
localparam AW_LAT_LOG2 = 12;
localparam AW_LAT_RECIP = 8;
localparam AW_LAT_RECIP_SPLIT = 11;

// verilator lint_on UNUSEDPARAM
