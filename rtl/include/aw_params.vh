// ============================================================================
// aw_params.vh : block sizes and interface widths
// ============================================================================

// ---- Variants ----
// -I8 and -F8 share the page layout and the *_I8 sizes below
localparam AW_VARIANT_B16     = 0;
localparam AW_VARIANT_I8      = 1;
localparam AW_VARIANT_F8      = 3;

// ---- Jobs and contexts ----
localparam AW_CTX_NUM         = 4;
localparam AW_CTX_W           = 2;
localparam AW_BULK_CTX_MAX    = 3;
localparam AW_ROWS            = 16;
localparam AW_ROW_W           = 4;
localparam AW_HEAD_DIM        = 128;
localparam AW_TAG_W           = 32;
localparam AW_SEQ_W           = 32;
localparam AW_HEAD_W          = 8;
localparam AW_KV_HEADS_W      = 9;

// ---- Context, pages and tokens ----
localparam AW_CTX_LEN_W       = 21;
localparam AW_CTX_LEN_MAX     = 1048576;
localparam AW_PAGE_TOKENS     = 64;
localparam AW_TOKEN_W         = 6;
localparam AW_COUNT_W         = 7;
localparam AW_PAGE_W          = 14;
localparam AW_PAGE_MAX        = 16383;
localparam AW_IDX_W           = 15;
localparam AW_PPN_W           = 31;

// ---- Page sizes ----
localparam AW_PAGE_SHIFT_B16  = 15;
localparam AW_PAGE_SHIFT_I8   = 14;
localparam AW_HALF_BEATS_B16  = 256;
localparam AW_HALF_BEATS_I8   = 128;
localparam AW_HALF_BURSTS_B16 = 16;
localparam AW_HALF_BURSTS_I8  = 8;
localparam AW_KV_BASE_ALIGN   = 15;

// ---- Quarter buffers ----
// Quarter index {half, part}; the part is bit AW_QTR_BIT of a half address
localparam AW_QTRS            = 4;
localparam AW_QTR_W           = 2;
localparam AW_PARTS           = 2;
localparam AW_QTR_TOKENS      = 32;
localparam AW_QTR_BURSTS_B16  = 8;
localparam AW_QTR_BURSTS_I8   = 4;
localparam AW_QTR_DEPTH_B16   = 128;
localparam AW_QTR_DEPTH_I8    = 64;
localparam AW_QTR_BIT_B16     = 7;
localparam AW_QTR_BIT_I8      = 6;

// ---- Memory port ----
localparam AW_ADDR_W          = 48;
localparam AW_DATA_W          = 512;
localparam AW_STRB_W          = 64;
localparam AW_BEAT_BYTES      = 64;
localparam AW_BEAT_SHIFT      = 6;
localparam AW_ID_W            = 6;
localparam AW_LEN_W           = 8;
localparam AW_BURST_BEATS     = 16;
localparam AW_BEATS_W         = 5;
localparam AW_BEAT_IDX_W      = 4;
localparam AW_RD_TAGS         = 32;
localparam AW_RD_TAG_W        = 5;
localparam AW_WR_OUTSTANDING  = 8;
localparam AW_KV_INFLIGHT_W   = 6;
localparam AW_USER_W          = 8;

// ---- Control register port ----
localparam AW_CSR_ADDR_W      = 12;
localparam AW_CSR_DATA_W      = 32;

// ---- AXI side-band fields ----
localparam AW_AXI_SIZE_W      = 3;
localparam AW_AXI_BURST_W     = 2;
localparam AW_AXI_CACHE_W     = 4;
localparam AW_AXI_PROT_W      = 3;
localparam AW_AXI_QOS_W       = 4;
localparam AW_AXI_RESP_W      = 2;
localparam AW_CSR_STRB_W      = 4;
localparam AW_CSR_BYTE_W      = 2;

// ---- Storage ----
localparam AW_SLOTS           = 4;
localparam AW_SLOT_W          = 2;
localparam AW_BUF_ADDR_W      = 8;
localparam AW_KVBUF_RD_LAT    = 2;
localparam AW_QSTORE_DEPTH    = 256;
localparam AW_QSTORE_ADDR_W   = 8;
localparam AW_QSTORE_RD_LAT   = 2;
localparam AW_ACC_W           = 1024;
localparam AW_ACC_DEPTH       = 256;
localparam AW_ACC_ADDR_W      = 8;
localparam AW_SCORE_ADDR_W    = 6;
localparam AW_LEAF_DEPTH      = 256;
localparam AW_LEAF_W          = 64;
localparam AW_PGQ_DEPTH       = 4;
localparam AW_PGQ_CREDIT_W    = 3;

// ---- Number formats ----
localparam AW_FP_W            = 32;
localparam AW_BF_W            = 16;
localparam AW_ROW_FP_W        = 512;
localparam AW_ROW_BF_W        = 256;
localparam [31:0] AW_FP_NEG_INF = 32'hFF80_0000;
localparam [31:0] AW_FP_ONE     = 32'h3F80_0000;
localparam [31:0] AW_FP_LOG2E   = 32'h3FB8_AA3B;
localparam [31:0] AW_FP_LN2     = 32'h3F31_7218;
localparam AW_SAT_W           = 9;
localparam AW_CYCLES_W        = 32;

// ---- Compute arrays ----
localparam AW_SCORE_BANKS     = 3;
localparam AW_SCORE_BANK_W    = 2;
localparam AW_CHUNKS          = 4;
localparam AW_CHUNK_W         = 2;
localparam AW_INT8_W          = 8;
localparam AW_INT8_LEAD_W     = 3;
// ---- Mask unit ----
localparam AW_MASK_LINE_W       = 6;
localparam AW_MASK_LEAF_LINES   = 32;
localparam AW_MASK_SLOT_W       = 5;
localparam AW_MASK_LINE_SHIFT   = 9;
localparam AW_MASK_GROUPS       = 256;
localparam AW_MASK_GROUP_W      = 8;
localparam AW_MASK_GROUP_SHIFT  = 6;
localparam AW_MASK_BYTES        = 32;
localparam AW_MASK_BYTE_W       = 5;
localparam AW_MASK_BYTE_BITS    = 8;
localparam AW_MASK_BYTE_COUNT_W = 4;
localparam AW_MASK_LEAVES_W     = 9;
localparam AW_MASK_RANK_W       = 8;
localparam AW_MASK_BURSTS_W     = 3;
localparam AW_MASK_DIL_W        = 7;
localparam AW_MASK_BIT_SEL_W    = 3;
localparam AW_MASK_LINE_LEAVES  = 8;
localparam AW_MASK_LEAF_SEL_W   = 3;
localparam AW_BOUNDARY_SHIFT    = 12;
localparam AW_MASK_LINES_MAX      = 33;
localparam AW_MASK_TREE_LINES_MAX = 34;

// ---- Tree masks ----
localparam AW_TREE_T_W            = 5;
localparam AW_TREE_T_MAX          = 16;
localparam AW_TREE_NODE_W         = 4;
localparam AW_TREE_ROW_WORD_W     = 16;
localparam AW_TREE_ROWS_W         = 256;
localparam AW_TREE_J0_W           = 7;
// j0 of a page without a block token, and of every page of a job without TREE
localparam [AW_TREE_J0_W-1:0] AW_TREE_J0_NONE = {1'b1, {(AW_TREE_J0_W - 1) {1'b0}}};

// ---- Page token tree fields {block_only, j0} ----
localparam AW_TOKEN_TREE_W        = 8;
localparam AW_TOKEN_J0_LSB        = 0;
localparam AW_TOKEN_BLOCK_ONLY_BIT = 7;

// ---- Merge jobs ----
localparam AW_MERGE_K_MAX         = 64;
localparam AW_MERGE_K_W           = 7;
localparam AW_MERGE_INDEX_W       = 6;
localparam AW_MERGE_LIST_LINES    = 8;
localparam AW_MERGE_LIST_LINE_W   = 3;
localparam AW_MERGE_LINE_ENTRIES  = 8;
localparam AW_MERGE_BUFS          = 4;
localparam AW_MERGE_BUF_W         = 2;
localparam AW_MERGE_BUF_DEPTH     = 64;
localparam AW_MERGE_BUF_ADDR_W    = 6;
localparam AW_MERGE_BUF_RD_LAT    = 2;
localparam AW_MERGE_BUF_BURSTS_MAX = 5;
localparam AW_MERGE_ACC_BANKS     = 2;
localparam AW_MERGE_ACC_DEPTH     = 64;
localparam AW_MERGE_ACC_ADDR_W    = 6;
localparam AW_MERGE_ACC_RD_LAT    = 2;
localparam AW_MERGE_WORDS         = 64;
localparam AW_MERGE_OUT_FIFO      = 4;
