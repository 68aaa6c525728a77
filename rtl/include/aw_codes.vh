// ============================================================================
// aw_codes.vh : status, client, rank and state codes
// ============================================================================

// ---- Completion status ----
localparam AW_STATUS_W        = 2;
localparam [1:0] AW_ST_OK     = 2'd0;
localparam [1:0] AW_ST_FAULT  = 2'd1;
localparam [1:0] AW_ST_BUSERR = 2'd2;
localparam [1:0] AW_ST_BADDESC = 2'd3;

// ---- Control read clients ----
localparam AW_CLIENTS         = 6;
localparam AW_CLIENT_W        = 3;
localparam AW_CL_CSR          = 0;
localparam AW_CL_MASK         = 1;
localparam AW_CL_PTW          = 2;
localparam AW_CL_APPEND       = 3;
localparam AW_CL_SCHED        = 4;
localparam AW_CL_MERGE        = 5;

// ---- Merge control read user field ----
// Bit 7 set: log-sum-exp line, buffer in [1:0]; clear: list burst, first line in [2:0]
localparam AW_MERGE_USER_LSE_BIT = 7;

// ---- Write IDs ----
localparam [5:0] AW_WID_RESULT = 6'd0;
localparam [5:0] AW_WID_APPEND = 6'd1;

// ---- AXI response ----
localparam [1:0] AW_RESP_OKAY   = 2'b00;
localparam [1:0] AW_RESP_EXOKAY = 2'b01;
localparam [1:0] AW_RESP_SLVERR = 2'b10;
localparam [1:0] AW_RESP_DECERR = 2'b11;

// ---- Error rank {phase, idx, step}; lower ranks come first ----
localparam AW_PHASE_W         = 3;
localparam AW_STEP_W          = 2;
localparam AW_RANK_W          = 20;
localparam [2:0] AW_PH_DESC   = 3'd0;
localparam [2:0] AW_PH_MASK   = 3'd1;
localparam [2:0] AW_PH_APPSRC = 3'd2;
localparam [2:0] AW_PH_Q      = 3'd3;
localparam [2:0] AW_PH_PAGE   = 3'd4;
localparam [2:0] AW_PH_RESULT = 3'd5;
localparam [2:0] AW_PH_NONE   = 3'd7;
localparam [1:0] AW_STEP_XLATE  = 2'd0;
localparam [1:0] AW_STEP_APPEND = 2'd1;
localparam [1:0] AW_STEP_KV     = 2'd2;

// Merge ranks reuse MASK and PAGE, so the page count rule gives PAGES
localparam [2:0] AW_PH_LIST          = AW_PH_MASK;
localparam [2:0] AW_PH_PARTIAL       = AW_PH_PAGE;
localparam [1:0] AW_STEP_LIST_READ   = 2'd0;
localparam [1:0] AW_STEP_LIST_CHECK  = 2'd1;
localparam [1:0] AW_STEP_PARTIAL     = 2'd2;

// ---- Output ticket modes ----
localparam AW_MODE_W           = 3;
localparam [2:0] AW_MODE_NONE  = 3'd0;
localparam [2:0] AW_MODE_ZERO  = 3'd1;
localparam [2:0] AW_MODE_PV    = 3'd2;
localparam [2:0] AW_MODE_DROP  = 3'd3;
localparam [2:0] AW_MODE_MERGE = 3'd4;

// ---- Page buffer quarter owner and index ----
localparam AW_QTR_ST_W            = 2;
localparam [1:0] AW_QTR_FREE       = 2'd0;
localparam [1:0] AW_QTR_FILLING    = 2'd1;
localparam [1:0] AW_QTR_COMPUTING  = 2'd2;
localparam [1:0] AW_QTR_K0         = 2'd0;
localparam [1:0] AW_QTR_K1         = 2'd1;
localparam [1:0] AW_QTR_V0         = 2'd2;
localparam [1:0] AW_QTR_V1         = 2'd3;
localparam AW_HALF_K          = 0;
localparam AW_HALF_V          = 1;

// ---- Page token flags {visit, last, tail, end} ----
localparam AW_TOKEN_FLAGS_W   = 4;
localparam AW_FLAG_VISIT      = 3;
localparam AW_FLAG_LAST       = 2;
localparam AW_FLAG_TAIL       = 1;
localparam AW_FLAG_END        = 0;

// ---- Translation fault codes on the page stream ----
localparam AW_FAULT_W            = 2;
localparam [1:0] AW_FAULT_NONE   = 2'd0;
localparam [1:0] AW_FAULT_PAGE   = 2'd1;
localparam [1:0] AW_FAULT_BUSERR = 2'd2;

// ---- Identification ----
localparam [31:0] AW_ID_VALUE  = 32'h4157_4154;
localparam [15:0] AW_VERSION   = 16'h0104;
