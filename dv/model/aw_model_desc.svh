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

  function void store(aw_mem mem, bit [47:0] addr);
    mem.write_line(addr, header(), '1);
    foreach (leaves[k]) mem.write64(addr + 48'(AW_BEAT_BYTES + 8 * k), leaves[k]);
  endfunction

  // Reads the header and the leaf words of the set summary bits
  function void load(aw_mem mem, bit [47:0] addr);
    int unsigned count;
    set_header(mem.read_line(addr));
    count = 0;
    for (int b = 0; b < 256; b++) count += summary[b];
    leaves.delete();
    for (int k = 0; k < count; k++) leaves.push_back(mem.read64(addr + 48'(AW_BEAT_BYTES + 8 * k)));
  endfunction

  // Failed check of the mask descriptor
  // First failing check, 1 to 5 in the order of the interface, or 0
  function int failed_check();
    if (rsvd0 != 0 || rsvd1 != 0 || rsvd2 != 0) return 1;
    if (n > AW_MH_N_MAX) return 2;
    if (n > 0 && (d == 0 || d > AW_MH_D_MAX)) return 3;
    if (g > AW_MH_G_MAX) return 4;
    for (int i = 0; i < g && i < AW_MH_GLOBALS; i++) if (globals[i] > AW_PAGE_MAX) return 5;
    return 0;
  endfunction

  function bit bad();
    return failed_check() != 0;
  endfunction
endclass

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
endclass
