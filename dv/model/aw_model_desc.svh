// ============================================================================
// aw_model_desc.svh : Configuration, descriptors and job predictions
// ============================================================================

class aw_cfg;
  int                 variant  = AW_VARIANT_B16;
  bit          [47:0] kv_base;
  int unsigned        kv_heads = 1;

  // -I8 and -F8 share the 8-bit page layout and the scales
  function bit eight_bit();
    return variant != AW_VARIANT_B16;
  endfunction

  function int page_shift();
    return eight_bit() ? AW_PAGE_SHIFT_I8 : AW_PAGE_SHIFT_B16;
  endfunction
endclass

// ---- Counts of one quantized append ----
typedef struct {
  int unsigned saturations;
  int unsigned ties;
  int unsigned subnormals;
  int unsigned nans;
} aw_quant_tally_t;

// ---- Job descriptor ----
class aw_job;
  bit          [31:0] tag;
  bit          [31:0] seq;
  int unsigned        len;
  bit                 kind;
  bit                 tree;
  // Bits [86:85] set directly, ORed over KIND and TREE when packed
  bit          [ 1:0] rsvd;
  bit                 append;
  bit          [ 7:0] head;
  bit          [31:0] scale;
  bit          [63:0] qaddr;
  bit          [63:0] btaddr;
  bit          [63:0] scaddr;
  bit          [63:0] maskaddr;
  bit          [63:0] outaddr;
  bit          [63:0] apaddr;

  function bit [511:0] pack();
    bit [511:0] d;
    d                                   = '0;
    d[AW_DESC_TAG_LSB+:32]              = tag;
    d[AW_DESC_SEQ_LSB+:32]              = seq;
    d[AW_DESC_LEN_LSB+:AW_CTX_LEN_W]    = len[AW_CTX_LEN_W-1:0];
    d[AW_DESC_KIND_BIT]                 = kind | rsvd[0];
    d[AW_DESC_TREE_BIT]                 = tree | rsvd[1];
    d[AW_DESC_APPEND_BIT]               = append;
    d[AW_DESC_HEAD_LSB+:8]              = head;
    d[AW_DESC_SCALE_LSB+:32]            = scale;
    d[AW_DESC_QADDR_LSB+:64]            = qaddr;
    d[AW_DESC_BTADDR_LSB+:64]           = btaddr;
    d[AW_DESC_SCADDR_LSB+:64]           = scaddr;
    d[AW_DESC_MASKADDR_LSB+:64]         = maskaddr;
    d[AW_DESC_OUTADDR_LSB+:64]          = outaddr;
    d[AW_DESC_APADDR_LSB+:64]           = apaddr;
    return d;
  endfunction

  function void unpack(bit [511:0] d);
    tag      = d[AW_DESC_TAG_LSB+:32];
    seq      = d[AW_DESC_SEQ_LSB+:32];
    len      = 32'(d[AW_DESC_LEN_LSB+:AW_CTX_LEN_W]);
    kind     = d[AW_DESC_KIND_BIT];
    tree     = d[AW_DESC_TREE_BIT];
    rsvd     = '0;
    append   = d[AW_DESC_APPEND_BIT];
    head     = d[AW_DESC_HEAD_LSB+:8];
    scale    = d[AW_DESC_SCALE_LSB+:32];
    qaddr    = d[AW_DESC_QADDR_LSB+:64];
    btaddr   = d[AW_DESC_BTADDR_LSB+:64];
    scaddr   = d[AW_DESC_SCADDR_LSB+:64];
    maskaddr = d[AW_DESC_MASKADDR_LSB+:64];
    outaddr  = d[AW_DESC_OUTADDR_LSB+:64];
    apaddr   = d[AW_DESC_APADDR_LSB+:64];
  endfunction

  // Merge jobs keep K in LEN and the partial list address in QADDR
  function bit is_merge();
    return kind | rsvd[0];
  endfunction

  function int unsigned query_page();
    return len == 0 ? 0 : (len - 1) / AW_PAGE_TOKENS;
  endfunction

  function aw_job copy();
    aw_job c;
    c = new();
    c.unpack(pack());
    c.len = len;
    return c;
  endfunction
endclass

// ---- Mask descriptor ----
class aw_maskd;
  bit         win_en;
  bit         bitmap;
  bit [  5:0] rsvd0;
  bit [  7:0] w;
  bit [  7:0] n;
  bit [  7:0] d;
  bit [  3:0] g;
  bit [ 27:0] rsvd1;
  bit [ 15:0] globals [8];
  bit [ 63:0] rsvd2;
  bit [255:0] summary;
  bit [ 63:0] leaves  [$];

  // Tree block size, inside RSVD1, and the row words of line 1
  bit [  4:0] t;
  bit [ 15:0] rows    [16];

  function bit [511:0] header();
    bit [511:0] h;
    h                                 = '0;
    h[AW_MH_WIN_EN_BIT]               = win_en;
    h[AW_MH_BITMAP_BIT]               = bitmap;
    h[AW_MH_RSVD0_LSB+:AW_MH_RSVD0_W] = rsvd0;
    h[AW_MH_W_LSB+:AW_MH_W_W]         = w;
    h[AW_MH_N_LSB+:AW_MH_N_W]         = n;
    h[AW_MH_D_LSB+:AW_MH_D_W]         = d;
    h[AW_MH_G_LSB+:AW_MH_G_W]         = g;
    h[AW_MH_RSVD1_LSB+:AW_MH_RSVD1_W] = rsvd1;
    h[AW_MH_T_LSB+:AW_MH_T_W] |= t;
    for (int i = 0; i < AW_MH_GLOBALS; i++) h[AW_MH_GLOBAL_LSB+AW_MH_GLOBAL_W*i+:16] = globals[i];
    h[AW_MH_RSVD2_LSB+:AW_MH_RSVD2_W]     = rsvd2;
    h[AW_MH_SUMMARY_LSB+:AW_MH_SUMMARY_W] = summary;
    return h;
  endfunction

  function void set_header(bit [511:0] h);
    win_en = h[AW_MH_WIN_EN_BIT];
    bitmap = h[AW_MH_BITMAP_BIT];
    rsvd0  = h[AW_MH_RSVD0_LSB+:AW_MH_RSVD0_W];
    w      = h[AW_MH_W_LSB+:AW_MH_W_W];
    n      = h[AW_MH_N_LSB+:AW_MH_N_W];
    d      = h[AW_MH_D_LSB+:AW_MH_D_W];
    g      = h[AW_MH_G_LSB+:AW_MH_G_W];
    rsvd1  = h[AW_MH_RSVD1_LSB+:AW_MH_RSVD1_W];
    t      = h[AW_MH_T_LSB+:AW_MH_T_W];
    for (int i = 0; i < AW_MH_GLOBALS; i++) globals[i] = h[AW_MH_GLOBAL_LSB+AW_MH_GLOBAL_W*i+:16];
    rsvd2   = h[AW_MH_RSVD2_LSB+:AW_MH_RSVD2_W];
    summary = h[AW_MH_SUMMARY_LSB+:AW_MH_SUMMARY_W];
  endfunction

  // Set summary bits below summary bit i, which is the index of its leaf word
  function int unsigned leaf_index(int unsigned i);
    int unsigned count;
    count = 0;
    for (int b = 0; b < i; b++) count += summary[b];
    return count;
  endfunction

  function bit [511:0] row_line();
    bit [511:0] line;
    line = '0;
    for (int r = 0; r < AW_ROWS; r++) line[AW_MD_ROW_WORD_LSB+AW_TREE_ROW_WORD_W*r+:16] = rows[r];
    return line;
  endfunction

  // A tree job keeps its row words in line 1 and its leaf words from line 2
  static function int unsigned leaf_line(bit tree);
    return tree ? AW_MD_TREE_LEAF_LINE : AW_MD_LEAF_LINE;
  endfunction

  function void store(aw_mem mem, bit [47:0] addr, bit tree = 1'b0);
    bit [47:0] leaf_addr;
    leaf_addr = addr + 48'(AW_BEAT_BYTES * leaf_line(tree));
    mem.write_line(addr, header(), '1);
    if (tree) mem.write_line(addr + 48'(AW_BEAT_BYTES * AW_MD_ROWS_LINE), row_line(), '1);
    foreach (leaves[k]) mem.write64(leaf_addr + 48'(8 * k), leaves[k]);
  endfunction

  // Reads the header, the row words of a tree job and the leaf words of the
  // set summary bits
  function void load(aw_mem mem, bit [47:0] addr, bit tree = 1'b0);
    int unsigned         count;
    bit          [ 47:0] leaf_addr;
    bit          [511:0] line;
    set_header(mem.read_line(addr));
    line = tree ? mem.read_line(addr + 48'(AW_BEAT_BYTES * AW_MD_ROWS_LINE)) : '0;
    for (int r = 0; r < AW_ROWS; r++) rows[r] = line[AW_MD_ROW_WORD_LSB+AW_TREE_ROW_WORD_W*r+:16];
    count = 0;
    for (int b = 0; b < 256; b++) count += summary[b];
    leaves.delete();
    leaf_addr = addr + 48'(AW_BEAT_BYTES * leaf_line(tree));
    for (int k = 0; k < count; k++) leaves.push_back(mem.read64(leaf_addr + 48'(8 * k)));
  endfunction

  // Row word of a node: the node and all its ancestors, with parent[0] = -1
  // and parent[j] below j
  static function bit [15:0] path_word(int parent[], int node);
    bit [15:0] word;
    word = '0;
    for (int j = node; j >= 0 && j < 16; j = parent[j]) word[j] = 1'b1;
    return word;
  endfunction

  // Failed check of the mask descriptor
  // First failing check, 1 to 6 in the order of the interface, or 0. With
  // TREE clear a nonzero T is a reserved bit set (check 1), and with TREE set
  // a bad T is check 6.
  function int failed_check(bit tree = 1'b0, int unsigned len = 0);
    bit [AW_MH_RSVD1_W-1:0] reserved;
    reserved = rsvd1 | AW_MH_RSVD1_W'(t);
    if (tree) reserved[AW_MH_T_W-1:0] = '0;
    if (rsvd0 != 0 || reserved != 0 || rsvd2 != 0) return 1;
    if (n > AW_MH_N_MAX) return 2;
    if (n > 0 && (d == 0 || d > AW_MH_D_MAX)) return 3;
    if (g > AW_MH_G_MAX) return 4;
    for (int i = 0; i < g && i < AW_MH_GLOBALS; i++) if (globals[i] > AW_PAGE_MAX) return 5;
    if (tree && (t == 0 || t > AW_TREE_T_MAX || 32'(t) > len)) return 6;
    return 0;
  endfunction

  function bit bad(bit tree = 1'b0, int unsigned len = 0);
    return failed_check(tree, len) != 0;
  endfunction
endclass

// ---- Tree token fields ----
// j0 of a page without a block token, as a signed number
localparam int AW_J0_NONE = int'($signed(AW_TREE_J0_NONE));

// ---- Failing operation of a job, in program order ----
localparam int AW_OP_NONE         = 0;
localparam int AW_OP_DESC_READ    = 1;
localparam int AW_OP_DESC_CHECK   = 2;
localparam int AW_OP_MASK_READ    = 3;
localparam int AW_OP_MASK_CHECK   = 4;
localparam int AW_OP_LEAF_READ    = 5;
localparam int AW_OP_APPEND_SRC   = 6;
localparam int AW_OP_Q_READ       = 7;
localparam int AW_OP_BT_LINE      = 8;
localparam int AW_OP_SCALE_LINE   = 9;
localparam int AW_OP_INVALID      = 10;
localparam int AW_OP_APPEND_WRITE = 11;
localparam int AW_OP_KV_READ      = 12;
localparam int AW_OP_RESULT_WRITE = 13;
localparam int AW_OP_LIST_READ    = 14;
localparam int AW_OP_LIST_CHECK   = 15;
localparam int AW_OP_LSE_READ     = 16;
localparam int AW_OP_PARTIAL_READ = 17;

// ---- Read burst of a merge job ----
// need is set for a burst that the block must issue. The other bursts of
// the list may be issued or not.
typedef struct {
  bit [47:0] addr;
  int        beats;
  int        op;
  int        partial;
  bit        need;
} aw_burst_t;

// ---- Prediction of one job ----
class aw_expect;
  bit          [  1:0] status;
  int unsigned         pages;
  int unsigned         visited              [           $];
  bit                  writes_results;
  real                 result               [          16] [128];
  real                 lse                  [          16];
  bit                  zero_results;

  // Weighted V magnitudes u of each row, and per row the error relative to
  // the result and to the weighted bound, both in units of 2^-8 (the first
  // is negative for a row whose result is all zero)
  bit                  weighted_bound;
  real                 magnitude            [          16] [128];
  real                 row_error            [          16];
  real                 row_bound_ratio      [          16];

  // NaN elements in valid tokens: one in K makes every result NaN, one in V
  // dimension d makes result d NaN. A used scale outside the range of the
  // accuracy bound leaves the result values undefined.
  bit                  nan_k;
  bit                  nan_v                [         128];
  bit                  scale_out_of_range;
  bit                  append_written;
  bit          [ 47:0] append_k_addr;
  bit          [ 47:0] append_v_addr;
  bit          [  7:0] append_k             [           $];
  bit          [  7:0] append_v             [           $];
  int unsigned         saturations;
  aw_quant_tally_t     tally;
  bit          [127:0] record;
  bit          [ 47:0] record_addr;

  // Outcomes that the order of events decides. A failed KV read of a page
  // below the query page may return before or after the append write.
  bit                  append_optional;

  // Memory that a job in error must leave untouched
  bit                  append_unchanged;
  bit          [  7:0] append_k_old         [           $];
  bit          [  7:0] append_v_old         [           $];
  bit                  out_unchanged;
  bit          [ 47:0] out_addr;
  bit          [511:0] out_old              [AW_OUT_BEATS];

  // Inputs kept for dumps and messages
  aw_job               job;
  bit                  desc_read_err;
  bit                  ring_urgent;
  bit          [ 15:0] ring_index;
  bit                  saturations_optional;
  int unsigned         tokens;

  // Failing operation, and the number of the failing descriptor or mask check
  int                  fail_op;
  int                  desc_check;
  int                  mask_check;

  // Merge job: list entries as read, the first bad entry (or -1), the
  // failing partial (or -1) and the read bursts in program order
  bit                  merge;
  bit          [ 47:0] partials             [           $];
  int                  partial_check               = -1;
  int                  fail_partial                = -1;
  aw_burst_t           reads                [           $];

  // Merge rows marked NaN and rows without a finite log-sum-exp, results
  // that must be 0x7FC0 (result_nan) or an infinity of the sign in
  // result_inf (1 positive, 2 negative), and rows outside the range of the
  // accuracy bound, with merge_out_of_range set when any row is
  bit                  row_nan              [          16];
  bit                  row_empty            [          16];
  bit                  result_nan           [          16] [128];
  bit          [  1:0] result_inf           [          16] [128];
  bit                  row_out_of_range     [          16];
  bit                  merge_out_of_range;

  // Whole-context inputs and bound, kept for dumps
  aw_expect            whole;
  aw_expect            parts                [           $];
  real                 whole_bound          [          16];

  // Set with the record address when the record write fails
  bit                  record_write_err;

  // Tree job: T and the row words as read, the token fields of each visited
  // page, and per row the tokens seen, a row that sees none (row_empty), a
  // NaN K seen (every result NaN) and the NaN V dimensions seen. A row that
  // sees a token of a page with a scale outside the range of the bound is
  // marked in row_out_of_range. nan_k, nan_v and scale_out_of_range stay
  // clear for a tree job.
  bit                      tree;
  int unsigned             tree_t;
  bit              [ 15:0] rows                 [          16];
  bit                      block_only           [           $];
  int                      j0                   [           $];
  int unsigned             row_tokens           [          16];
  bit                      row_nan_k            [          16];
  bit                      row_nan_v            [          16] [128];
endclass
