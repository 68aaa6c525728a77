// ============================================================================
// aw_formats.vh : memory structure field positions
// ============================================================================

// ---- Job descriptor (one 64-byte beat) ----
localparam AW_DESC_TAG_LSB      = 0;
localparam AW_DESC_SEQ_LSB      = 32;
localparam AW_DESC_LEN_LSB      = 64;
localparam AW_DESC_KIND_BIT     = 85;
localparam AW_DESC_TREE_BIT     = 86;
localparam AW_DESC_APPEND_BIT   = 87;
localparam AW_DESC_HEAD_LSB     = 88;
localparam AW_DESC_SCALE_LSB    = 96;
localparam AW_DESC_QADDR_LSB    = 128;
localparam AW_DESC_BTADDR_LSB   = 192;
localparam AW_DESC_SCADDR_LSB   = 256;
localparam AW_DESC_MASKADDR_LSB = 320;
localparam AW_DESC_OUTADDR_LSB  = 384;
localparam AW_DESC_APADDR_LSB   = 448;
localparam AW_DESC_ADDR_FIELD_W = 64;

// ---- Merge descriptor fields ----
// K sits in LEN [6:0] and the list address in QADDR once the checks pass
localparam AW_DESC_K_LSB        = 64;
localparam AW_DESC_K_W          = 7;
localparam AW_DESC_LIST_LSB     = 128;

// ---- Partial list and partials ----
localparam AW_LIST_ENTRY_BYTES  = 8;
localparam AW_LIST_ENTRY_W      = 64;
localparam AW_LIST_ADDR_W       = 48;
localparam AW_PART_RESULT_BEATS = 64;
localparam AW_PART_LSE_OFFSET   = 4096;
localparam AW_PART_BEATS        = 65;

// ---- Mask descriptor header (first beat) ----
localparam AW_MH_WIN_EN_BIT     = 0;
localparam AW_MH_BITMAP_BIT     = 1;
localparam AW_MH_RSVD0_LSB      = 2;
localparam AW_MH_RSVD0_W        = 6;
localparam AW_MH_W_LSB          = 8;
localparam AW_MH_W_W            = 8;
localparam AW_MH_N_LSB          = 16;
localparam AW_MH_N_W            = 8;
localparam AW_MH_N_MAX          = 64;
localparam AW_MH_D_LSB          = 24;
localparam AW_MH_D_W            = 8;
localparam AW_MH_D_MAX          = 64;
localparam AW_MH_G_LSB          = 32;
localparam AW_MH_G_W            = 4;
localparam AW_MH_G_MAX          = 8;
localparam AW_MH_RSVD1_LSB      = 36;
localparam AW_MH_RSVD1_W        = 28;
localparam AW_MH_T_LSB          = 36;
localparam AW_MH_T_W            = 5;
// A tree job's reserved bits above T; without TREE, RSVD1 still covers T
localparam AW_MH_TREE_RSVD_LSB  = 41;
localparam AW_MH_TREE_RSVD_W    = 23;
localparam AW_MH_GLOBAL_LSB     = 64;
localparam AW_MH_GLOBAL_W       = 16;
localparam AW_MH_GLOBALS        = 8;
localparam AW_MH_RSVD2_LSB      = 192;
localparam AW_MH_RSVD2_W        = 64;
localparam AW_MH_SUMMARY_LSB    = 256;
localparam AW_MH_SUMMARY_W      = 256;
localparam AW_MH_LEAVES_PER_BEAT = 8;

// ---- Mask descriptor lines ----
localparam AW_MD_HEADER_LINE    = 0;
localparam AW_MD_ROWS_LINE      = 1;
localparam AW_MD_LEAF_LINE      = 1;
localparam AW_MD_TREE_LEAF_LINE = 2;
localparam AW_MD_ROW_WORD_LSB   = 0;
localparam AW_MD_ROW_WORDS_W    = 256;

// ---- Block-table entry ----
localparam AW_BT_ENTRY_BYTES    = 4;
localparam AW_BT_VALID_BIT      = 31;
localparam AW_BT_PPN_LSB        = 0;

// ---- Scale entry (K scale then V scale) ----
localparam AW_SC_ENTRY_BYTES    = 8;
localparam AW_SC_K_LSB          = 0;
localparam AW_SC_V_LSB          = 32;

// ---- Table entry widths ----
localparam AW_BT_ENTRY_W        = 32;
localparam AW_SC_ENTRY_W        = 64;

// ---- Completion record (16 bytes) ----
localparam AW_REC_W             = 128;
localparam AW_REC_BYTES         = 16;
localparam AW_REC_TAG_LSB       = 0;
localparam AW_REC_STATUS_LSB    = 32;
localparam AW_REC_RING_BIT      = 36;
localparam AW_REC_INDEX_LSB     = 48;
localparam AW_REC_INDEX_W       = 16;
localparam AW_REC_PAGES_LSB     = 64;
localparam AW_REC_PAGES_W       = 16;
localparam AW_REC_SAT_LSB       = 80;
localparam AW_REC_SAT_W         = 16;
localparam AW_REC_CYCLES_LSB    = 96;

// ---- Results area ----
localparam AW_OUT_ROW_BYTES     = 256;
localparam AW_OUT_LSE_OFFSET    = 4096;
localparam AW_OUT_BEATS         = 65;

// ---- Append source ----
localparam AW_APSRC_BYTES       = 512;
localparam AW_APSRC_BEATS       = 8;

// ---- Rings ----
localparam AW_RING_IDX_W        = 16;
localparam AW_RING_SIZE_W       = 4;
localparam AW_RING_SIZE_MAX     = 12;
localparam AW_DESC_BYTES        = 64;
