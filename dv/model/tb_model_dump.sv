// ============================================================================
// tb_model_dump.sv : Random model cases for the NumPy cross-check
// ============================================================================

`timescale 1ns / 1ps

// ---- Random source ----
// A fixed xorshift generator, so both simulators build the same cases.
class dump_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed == 0 ? 64'h9E37_79B9_7F4A_7C15 : seed;
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function int range(int low, int high);
    return low + int'(next() % 32'(high - low + 1));
  endfunction

  function real uniform();
    return real'(next()) / 4294967296.0;
  endfunction

  // Sum of four uniforms, near N(0, 1)
  function real normal();
    return (uniform() + uniform() + uniform() + uniform() - 2.0) * 1.7320508;
  endfunction
endclass

module tb_model_dump;
  import aw_model_pkg::*;

  // ---- Layout ----
  localparam bit [47:0] Q_ADDR = 48'h0000_0001_0000;
  localparam bit [47:0] BT_ADDR = 48'h0000_0002_0000;
  localparam bit [47:0] SC_ADDR = 48'h0000_0004_0000;
  localparam bit [47:0] MASK_ADDR = 48'h0000_0006_0080;
  localparam bit [47:0] OUT_ADDR = 48'h0000_0007_0000;
  localparam bit [47:0] AP_ADDR = 48'h0000_0008_0040;
  localparam bit [47:0] LIST_ADDR = 48'h0000_0009_0000;
  localparam bit [47:0] PART_ADDR = 48'h0000_0010_0000;
  localparam int CASES = 85;

  // ---- Case kinds ----
  typedef enum int {
    WINDOW_ONE,
    WINDOW,
    DILATED,
    GLOBALS,
    COMBINED,
    BITMAP_WIDE,
    BITMAP_LAST,
    APPEND_NEW_PAGE,
    APPEND_UNVISITED,
    APPEND_NO_VISIT,
    LEN_ZERO,
    NO_VISIT,
    I8_WINDOW,
    I8_BITMAP,
    I8_APPEND_SAT,
    I8_ZERO_VSCALE,
    FAULT,
    KV_ERR_APPEND,
    BAD_MASK,
    BAD_DESC,
    RESULT_ERR,
    ACCURACY_DR07,
    MAX_RISE,
    I8_HEADS,
    LEAF_ERR,
    SUBNORMAL,
    DESC_READ_ERR,
    APPEND_WRITE_ERR,
    I8_SCALE_ERR,
    MASK_STRADDLE,
    LEAF_UNNEEDED_ERR,
    I8_SUBNORMAL_SCALES,
    F8_WINDOW_ONE,
    F8_WINDOW,
    F8_APPEND_SAT,
    F8_NAN_V,
    F8_NAN_K,
    F8_ZERO_SCALES,
    F8_SCALE_RANGE,
    F8_BAD_SCADDR,
    MERGE_ONE,
    MERGE_RANDOM_SMALL,
    MERGE_RANDOM_MID,
    MERGE_RANDOM_FULL,
    MERGE_SPECIAL,
    MERGE_DR18,
    MERGE_LIST_ERR,
    MERGE_BAD_ENTRY,
    MERGE_LSE_ERR,
    MERGE_PART_ERR,
    MERGE_BAD_DESC,
    MERGE_RESULT_ERR,
    TREE_FOUR_HEADS,
    TREE_ONE_NODE,
    TREE_BOUNDARY,
    TREE_ZERO_ROW,
    TREE_EMPTY_ROW,
    TREE_LEN_T,
    TREE_APPEND,
    TREE_BITMAP,
    TREE_F8_NAN,
    TREE_LINE1_ERR,
    TREE_BAD_T,
    TREE_DILATED,
    TREE_I8_SCALE,
    TREE_T1_TOKEN0,
    TREE_T16_TOKEN0,
    TREE_T16_PLUS5,
    TREE_T16_PLUS5_DILATED,
    TREE_LEN_T16,
    TREE_LEN_T1,
    TREE_QP511,
    TREE_QP512_C8,
    TREE_QP512_C9,
    TREE_QP16383,
    TREE_QP16383_LINE33,
    TREE_ROWS_ABOVE_T,
    TREE_ALL_EMPTY,
    TREE_NAN_SELECTED,
    TREE_APPEND_SLOT0,
    TREE_KV_ERR_BLOCK,
    TREE_LINE1_ERR_BAD_T,
    TREE_BAD_T_LEAF_ERR,
    TREE_T_WITHOUT_TREE,
    TREE_LINE2_ERR_UNNEEDED
  } kind_e;

  aw_model model;
  dump_rng rng;
  int      errors;

  // Case under construction
  aw_mem   mem;
  aw_cfg   cfg;
  aw_job   job;
  aw_maskd mask;
  int      q_first;
  int      q_width;
  int      v_first;
  int      v_width;
  int      ppn_pool [$];
  int      tail_ppn;
  real     key_gain;

  // Whole context of the DR-18 case and the FP64 predictions of its partials
  aw_expect whole;
  aw_expect parts    [$];

  // ---- Values ----
  function automatic bit [15:0] random_bf16(real gain);
    return real_to_bf16(rng.normal() * gain);
  endfunction

  function automatic bit [7:0] random_int8();
    return 8'(rng.range(-127, 127));
  endfunction

  // Any E4M3 code but the two NaN codes
  function automatic bit [7:0] random_e4m3();
    int code;
    code = rng.range(0, 253);
    return 8'(code < 127 ? code : code + 1);
  endfunction

  function automatic bit [7:0] random_kv8();
    return cfg.variant == AW_VARIANT_F8 ? random_e4m3() : random_int8();
  endfunction

  function automatic bit [47:0] page_base(int ppn);
    return cfg.kv_base + ((48'(ppn) * 48'(cfg.kv_heads) + 48'(job.head)) << cfg.page_shift());
  endfunction

  // ---- Q and KV data ----
  function automatic void fill_q();
    for (int r = 0; r < 16; r++) begin
      for (int d = q_first; d < q_first + q_width; d++) begin
        mem.write16(Q_ADDR + 48'(256 * r + 2 * d), random_bf16(1.0));
      end
    end
  endfunction

  function automatic void fill_token(int ppn, int t, real gain);
    bit [47:0] base;
    base = page_base(ppn);
    if (cfg.variant != AW_VARIANT_B16) begin
      for (int d = q_first; d < q_first + q_width; d++) begin
        mem.write8(base + 48'(128 * t + d), random_kv8());
      end
      for (int d = v_first; d < v_first + v_width; d++) begin
        mem.write8(base + 48'(8192 + 128 * t + d), random_kv8());
      end
    end else begin
      for (int d = q_first; d < q_first + q_width; d++) begin
        mem.write16(base + 48'(256 * t + 2 * d), random_bf16(gain));
      end
      for (int d = v_first; d < v_first + v_width; d++) begin
        mem.write16(base + 48'(16384 + 256 * t + 2 * d), random_bf16(1.0));
      end
    end
  endfunction

  // Masked slots past the tail hold Inf and NaN, which must not reach a result
  function automatic void fill_stale(int ppn, int t);
    bit [47:0] base;
    base = page_base(ppn);
    if (cfg.variant == AW_VARIANT_F8) begin
      mem.write8(base + 48'(128 * t + q_first), 8'hFF);
      mem.write8(base + 48'(8192 + 128 * t + v_first), 8'h7F);
    end else if (cfg.variant == AW_VARIANT_I8) begin
      mem.write8(base + 48'(128 * t + q_first), 8'h80);
      mem.write8(base + 48'(8192 + 128 * t + v_first), 8'h7F);
    end else begin
      mem.write16(base + 48'(256 * t + 2 * q_first), 16'h7FC0);
      mem.write16(base + 48'(16384 + 256 * t + 2 * v_first), 16'hFF80);
    end
  endfunction

  // A few dense tokens per physical page keep the case files small
  function automatic void fill_page(int ppn, int valid, bit tail, real gain);
    int dense;
    dense = valid < 6 ? valid : rng.range(3, 6);
    for (int i = 0; i < dense; i++) begin
      fill_token(ppn, tail ? valid - 1 - i : rng.range(0, valid - 1), gain);
    end
    if (tail && valid < 64) fill_stale(ppn, valid);
    if (tail && valid < 63) fill_stale(ppn, 63);
  endfunction

  function automatic void write_scales(int page, bit [31:0] kscale, bit [31:0] vscale);
    mem.write64(SC_ADDR + 48'(8 * (page * int'(cfg.kv_heads) + int'(job.head))), {vscale, kscale});
  endfunction

  function automatic bit [31:0] random_scale();
    return real_to_fp32((1.0 + rng.uniform()) * fp_pow2(rng.range(-9, -5)));
  endfunction

  // Maps every page up to the query page and fills the pages the job reads.
  // Pages below the tail share a small pool of physical pages, apart from
  // the lower block page of a tree job, which has its own so that its
  // hidden tokens are not seen through another page.
  function automatic void fill_pages();
    int unsigned pages [$];
    int unsigned qp;
    bit          filled[int];
    qp = job.query_page();
    model.visited_pages(job, mask, pages);
    if (job.append) pages.push_back(qp);
    foreach (pages[i]) begin
      int unsigned p;
      int          ppn;
      p   = pages[i];
      if (p == qp) ppn = tail_ppn;
      else if (job.tree && p + 1 == qp && job.len < 64 * qp + 32'(mask.t)) ppn = tail_ppn + 1;
      else ppn = ppn_pool[rng.range(0, ppn_pool.size()-1)];
      mem.write32(BT_ADDR + 48'(4 * p), 32'h8000_0000 | 32'(ppn));
      if (cfg.variant != AW_VARIANT_B16) write_scales(p, random_scale(), random_scale());
      if (!filled.exists(ppn)) begin
        filled[ppn] = 1'b1;
        if (p == qp) fill_page(ppn, job.len - 64 * qp, 1'b1, key_gain);
        else fill_page(ppn, 64, 1'b0, key_gain);
      end
    end
  endfunction

  function automatic void fill_append_source();
    for (int d = q_first; d < q_first + q_width; d++) begin
      mem.write16(AP_ADDR + 48'(2 * d), random_bf16(1.0));
    end
    for (int d = v_first; d < v_first + v_width; d++) begin
      mem.write16(AP_ADDR + 48'(256 + 2 * d), random_bf16(1.0));
    end
  endfunction

  // ---- Merge cases ----
  // Partial e sits in its own 8 KiB at a random 64-byte offset, so some
  // cross a 4 KiB boundary
  function automatic bit [47:0] place_partial(int e);
    return PART_ADDR + 48'(8192 * e + 64 * rng.range(0, 63));
  endfunction

  // Log-sum-exps of every row, and results in the V dimensions of every
  // row, or of rows 0, 5, 10 and 15 alone to keep a large case small
  function automatic void fill_partial(bit [47:0] addr, bit every_row);
    for (int r = 0; r < 16; r++) begin
      mem.write32(addr + 48'(4096 + 4 * r), real_to_fp32(rng.normal() * 4.0));
      if (!every_row && r % 5 != 0) continue;
      for (int d = v_first; d < v_first + v_width; d++) begin
        mem.write16(addr + 48'(256 * r + 2 * d), random_bf16(1.0));
      end
    end
  endfunction

  function automatic void set_lse(bit [47:0] addr, int r, bit [31:0] bits);
    mem.write32(addr + 48'(4096 + 4 * r), bits);
  endfunction

  function automatic void set_result(bit [47:0] addr, int r, int d, bit [15:0] bits);
    mem.write16(addr + 48'(256 * r + 2 * d), bits);
  endfunction

  function automatic void build_merge(kind_e kind);
    int        variants [3] = '{AW_VARIANT_B16, AW_VARIANT_I8, AW_VARIANT_F8};
    int        k;
    bit [47:0] partials [$];
    cfg.variant = variants[rng.range(0, 2)];
    job.kind    = 1'b1;
    job.qaddr   = 64'(LIST_ADDR);
    case (kind)
      MERGE_ONE:                     k = 1;
      MERGE_RANDOM_SMALL:            k = rng.range(2, 8);
      MERGE_RANDOM_MID:              k = rng.range(9, 40);
      MERGE_RANDOM_FULL, MERGE_DR18: k = 64;
      MERGE_SPECIAL:                 k = 5;
      MERGE_LIST_ERR:                k = rng.range(20, 64);
      MERGE_BAD_ENTRY:               k = 12;
      MERGE_LSE_ERR:                 k = 8;
      MERGE_PART_ERR:                k = 10;
      default:                       k = rng.range(2, 6);
    endcase
    job.len = k;

    // A list across a 4 KiB boundary
    if (kind == MERGE_LIST_ERR) job.qaddr = 64'(LIST_ADDR) + 64'(4096 - 64 * rng.range(1, 2));
    for (int e = 0; e < k; e++) begin
      partials.push_back(place_partial(e));
      if (kind == MERGE_PART_ERR && e == 3) partials[e] = PART_ADDR + 48'(8192 * e + 'hF40);
      mem.write64(job.qaddr[47:0] + 48'(8 * e), 64'(partials[e]));
      fill_partial(partials[e], k <= 8);
    end

    case (kind)
      // A maximum that rises at every partial in row 0
      MERGE_RANDOM_MID: for (int e = 0; e < k; e++) set_lse(partials[e], 0, real_to_fp32(1.5 * e));

      // One special row each: NaN and Inf behind -inf (1), all -inf (2),
      // NaN, +inf and an overflowing product (3 to 5), a product that
      // overflows to -inf over a NaN (6), NaN and Inf elements (7 to 10),
      // subnormal inputs (11), a rise by 60 on the last partial (12),
      // weights from e^-200 to 1 (13), and infinities that an alpha (14) or
      // a weight (15) of +0 turns into NaN
      MERGE_SPECIAL: begin
        set_lse(partials[2], 1, AW_FP_NEG_INF);
        set_result(partials[2], 1, v_first, 16'h7FC0);
        set_result(partials[2], 1, v_first + 1, 16'hFF80);
        for (int e = 0; e < k; e++) set_lse(partials[e], 2, AW_FP_NEG_INF);
        set_lse(partials[1], 3, 32'h7FC0_0000);
        set_lse(partials[4], 4, 32'h7F80_0000);
        set_lse(partials[0], 5, 32'h7F40_0000);
        set_lse(partials[3], 6, 32'hFF40_0000);
        set_result(partials[3], 6, v_first, 16'hFFC1);
        set_result(partials[3], 7, v_first + 1, 16'h7FC0);
        set_result(partials[0], 8, v_first, 16'h7F80);
        set_result(partials[1], 9, v_first + 2, 16'h7F80);
        set_result(partials[2], 9, v_first + 2, 16'hFF80);
        set_result(partials[4], 10, v_first, 16'hFF80);
        set_lse(partials[2], 11, 32'h0000_0003);
        for (int d = v_first; d < v_first + v_width; d++) set_result(partials[2], 11, d, 16'h8005);
        for (int e = 0; e < k - 1; e++) set_lse(partials[e], 12, real_to_fp32(real'(e) - 2.0));
        set_lse(partials[k-1], 12, real_to_fp32(62.0));
        for (int e = 0; e < k; e++) set_lse(partials[e], 13, real_to_fp32(-200.0 + 50.0 * e));
        for (int e = 0; e < k; e++) set_lse(partials[e], 14, real_to_fp32(e == 1 ? 90.0 : 0.0));
        set_result(partials[0], 14, v_first, 16'h7F80);
        set_result(partials[2], 14, v_first + 1, 16'h7F80);
        for (int e = 0; e < k; e++) set_lse(partials[e], 15, real_to_fp32(e == 3 ? -100.0 : 0.0));
        set_result(partials[3], 15, v_first, 16'hFF80);
      end

      // Partial e's exact result in rows 0, 5, 10 and 15 is s x a + t, with
      // a equal log-sum-exp per row, the sign s of parity(e & c) for a column
      // c that is nonzero in every dimension but the first, and t = 0.49 of
      // a's BF16 unit. The BF16 roundings cancel in the merge while their
      // errors add, and the whole context is the mean of the exact results.
      MERGE_DR18: begin
        whole = new();
        parts.delete();
        for (int e = 0; e < k; e++) begin
          aw_expect part;
          part = new();
          parts.push_back(part);
        end
        for (int r = 0; r < 16; r++) begin
          bit [31:0] lse;
          real       magnitude;
          real       offset;
          lse          = real_to_fp32(rng.normal() * 4.0);
          magnitude    = 1.5 + 0.25 * r;
          offset       = 0.49 * bf16_unit(magnitude);
          whole.lse[r] = fp32_to_real(lse) + $ln(real'(k));
          for (int d = 0; d < 128; d++) whole.result[r][d] = 0.0;
          for (int e = 0; e < k; e++) begin
            set_lse(partials[e], r, lse);
            parts[e].lse[r] = fp32_to_real(lse);
            for (int d = 0; d < 128; d++) parts[e].result[r][d] = 0.0;
            for (int j = 0; j < v_width && r % 5 == 0; j++) begin
              int  column;
              real exact;
              column = j == 0 ? 0 : 1 + (23 * j + 7 * r) % 63;
              exact  = ($countones(e & column) % 2 ? -magnitude : magnitude) + offset;
              put_value(partials[e], r, v_first + j, exact);
              parts[e].result[r][v_first+j] = exact;
              whole.result[r][v_first+j] += exact / real'(k);
            end
          end
        end
      end
      MERGE_LIST_ERR: begin
        int lines;
        lines = (k + 7) / 8;
        mem.rd_err[(job.qaddr[47:0]+48'(64*rng.range(1, lines-1)))>>6] = 1'b1;
      end
      MERGE_BAD_ENTRY: mem.write64(job.qaddr[47:0] + 48'(8 * 9), 64'(partials[9]) | 64'h4 << 48);

      // DR-19: SLVERR on partial 6's log-sum-exp line
      MERGE_LSE_ERR: mem.rd_err[(partials[6]+48'd4096)>>6] = 1'b1;

      // A failing line in the second piece of partial 3's split burst, and
      // a later error that must not count
      MERGE_PART_ERR: begin
        mem.rd_err[(partials[3]+48'h100)>>6] = 1'b1;
        mem.rd_err[(partials[7]+48'd4096)>>6] = 1'b1;
      end
      MERGE_BAD_DESC: job.head = 8'(cfg.kv_heads);
      MERGE_RESULT_ERR: mem.wr_err[(OUT_ADDR+48'h1000)>>6] = 1'b1;
      default: ;
    endcase
  endfunction

  // BF16 unit in the last place of x, for x of 1 or more
  function automatic real bf16_unit(real x);
    bit [63:0] bits;
    bits = $realtobits(x);
    return fp_pow2(int'(bits[62:52]) - 1023 - 7);
  endfunction

  function automatic void put_value(bit [47:0] addr, int r, int d, real value);
    mem.write16(addr + 48'(256 * r + 2 * d), real_to_bf16(value));
  endfunction

  // ---- Tree cases ----
  // A random tree of t nodes, parent[0] = -1 and parent[j] below j. The rows
  // are four heads of four nodes (row 4h + n takes node n of the four), or
  // 16 heads of one node.
  function automatic void tree_rows(int t, bit one_node);
    int parent[];
    int nodes [4 ];
    parent    = new[t];
    parent[0] = -1;
    for (int j = 1; j < t; j++) parent[j] = rng.range(0, j - 1);
    foreach (nodes[n]) nodes[n] = rng.range(0, t - 1);
    mask.t = 5'(t);
    for (int r = 0; r < 16; r++) begin
      mask.rows[r] = aw_maskd::path_word(parent, one_node ? nodes[0] : nodes[r%4]);
    end
  endfunction

  function automatic void build_tree(kind_e kind);
    int t;
    job.tree = 1'b1;
    t = rng.range(1, 16);
    case (kind)
      // Random bits above T in every row word, which must be ignored
      TREE_ONE_NODE: begin
        if (job.len < 32'(t)) t = job.len;
        tree_rows(t, 1'b1);
        for (int r = 0; r < 16; r++) mask.rows[r] |= 16'(rng.next()) & ~16'((32'd1 << t) - 1);
      end
      // T above the query page's count, so the block starts on page qp - 1
      TREE_BOUNDARY, TREE_EMPTY_ROW, TREE_F8_NAN, TREE_I8_SCALE: begin
        int qp;
        if (t < 2 || kind inside {TREE_F8_NAN, TREE_I8_SCALE}) t = rng.range(8, 16);
        qp      = rng.range(1, 40);
        job.len = 64 * qp + rng.range(1, t - 1);
        tree_rows(t, kind == TREE_EMPTY_ROW);
        if (kind == TREE_EMPTY_ROW) mask.rows[rng.range(0, 15)] = 16'h0;

        // The even rows see only the nodes of the query page
        if (kind == TREE_I8_SCALE) begin
          int below;
          below = t - int'(job.len - 64 * job.query_page());
          for (int r = 0; r < 16; r += 2) begin
            mask.rows[r] &= ~16'((32'd1 << below) - 1);
            if (mask.rows[r] == 0) mask.rows[r] = 16'h1 << (t - 1);
          end
        end

        // Row 0 alone sees node T - 1 and row 1 alone node T - 2, which
        // hold the NaN codes
        if (kind == TREE_F8_NAN) begin
          for (int r = 2; r < 16; r++) mask.rows[r] &= ~(16'h3 << (t - 2));
          mask.rows[0] = (mask.rows[0] | 16'h1 << (t - 1)) & ~(16'h1 << (t - 2));
          mask.rows[1] = (mask.rows[1] | 16'h1 << (t - 2)) & ~(16'h1 << (t - 1));
        end
      end
      // A window below the block, so the zero row sees only its tokens
      TREE_ZERO_ROW: begin
        tree_rows(t, 1'b0);
        mask.rows[rng.range(0, 15)] = 16'h0;
        mask.w = 8'(rng.range(1, 3));
      end
      TREE_LEN_T: begin
        job.len = t;
        tree_rows(t, 1'b0);
      end
      TREE_BITMAP: tree_rows(t, 1'b1);
      TREE_BAD_T: begin
        job.len = rng.range(1, 15);
        tree_rows(job.len, 1'b0);
        mask.t = 5'(job.len + 1);
      end
      default: begin
        if (job.len < 32'(t)) t = job.len;
        tree_rows(t, 1'b0);
      end
    endcase
  endfunction

  // ---- Tree edge cases ----
  // Blocks at the ends of T, of a page and of the context, the mask extents
  // at qp 511, 512 and 16,383, row words with bits at and above T, and the
  // rank of a bad T among the header and leaf reads
  function automatic void build_edge(kind_e kind);
    int          qp;
    bit   [15:0] above;
    job.tree = 1'b1;
    qp       = rng.range(2, 40);
    case (kind)
      // Node 0 alone in slot 0 of a new page, the page below selected
      TREE_T1_TOKEN0: begin
        job.len     = 64 * qp + 1;
        job.append  = 1'b1;
        mask.win_en = 1'b1;
        mask.w      = 8'd1;
        mask.t      = 5'd1;
        for (int r = 0; r < 16; r++) begin
          mask.rows[r] = r % 2 == 0 ? 16'(rng.next()) | 16'h0001 : 16'(rng.next()) & 16'hFFFE;
        end
      end
      // Block in tokens 0 to 15 of the query page, which no rule selects
      TREE_T16_TOKEN0: begin
        job.len = 64 * qp + 16;
        tree_rows(16, 1'b0);
      end
      // Nodes 0 to 10 on page qp - 1 and 11 to 15 on the query page, both
      // visited for the block alone, with a global page 0 below them
      TREE_T16_PLUS5: begin
        job.len         = 64 * qp + 5;
        mask.g          = 4'd1;
        mask.globals[0] = 16'd0;
        tree_rows(16, 1'b0);
        mask.rows[5] = 16'h0000;
        mask.rows[6] = 16'h07FF;
        mask.rows[7] = 16'hF800;
      end
      // The same block with page qp - 1 selected by the dilated rule
      TREE_T16_PLUS5_DILATED: begin
        job.len = 64 * qp + 5;
        mask.n  = 8'd1;
        mask.d  = 8'd1;
        tree_rows(16, 1'b0);
        mask.rows[2] = 16'h0000;
        mask.rows[3] = 16'hF800;
      end
      TREE_LEN_T16: begin
        job.len         = 16;
        mask.g          = 4'd1;
        mask.globals[0] = 16'd0;
        tree_rows(16, 1'b0);
        mask.rows[9]  = 16'h0000;
        mask.rows[10] = 16'hFFFF;
      end
      TREE_LEN_T1: begin
        job.len = 1;
        mask.t  = 5'd1;
        for (int r = 0; r < 16; r++) mask.rows[r] = r % 2 == 0 ? 16'hFFFF : 16'hFFFE;
      end
      // Summary bits 0 to 12, bit 8 clear in TREE_QP512_C8, so c is 8 at
      // qp 511 and at qp 512 without bit 8, and 9 with it
      TREE_QP511, TREE_QP512_C8, TREE_QP512_C9: begin
        job.len     = 64 * (kind == TREE_QP511 ? 511 : 512) + rng.range(1, 64);
        job.append  = kind == TREE_QP512_C9;
        mask.bitmap = 1'b1;
        if (kind == TREE_QP511) job.maskaddr = 64'(MASK_ADDR) + 64'h0F00;
        for (int i = 0; i < 13; i++) begin
          if (i != 8 || kind != TREE_QP512_C8) begin
            mask.summary[i] = 1'b1;
            mask.leaves.push_back(64'h1 << rng.range(0, 63));
          end
        end
        tree_rows(rng.range(1, 16), 1'b0);
      end
      // One summary bit, for the query page, so only line 2 is needed
      TREE_QP16383: begin
        job.len           = 1048576;
        job.maskaddr      = 64'(MASK_ADDR) + 64'h0F00;
        mask.bitmap       = 1'b1;
        mask.summary[255] = 1'b1;
        mask.leaves.push_back(64'h8000_0000_0000_0000);
        mask.g            = 4'd1;
        mask.globals[0]   = 16'd0;
        tree_rows(16, 1'b0);
      end
      // Every summary bit set, so line 33 holds needed leaf words
      TREE_QP16383_LINE33: begin
        job.len     = 1048576;
        job.append  = 1'b1;
        mask.bitmap = 1'b1;
        mask.summary = '1;
        for (int i = 0; i < 256; i++) begin
          mask.leaves.push_back(i == 0 ? 64'h1 : i == 255 ? 64'h8000_0000_0000_0000 : 64'h0);
        end
        tree_rows(rng.range(1, 16), 1'b0);
      end
      TREE_ROWS_ABOVE_T: begin
        int t;
        t       = rng.range(2, 15);
        job.len = 64 * qp + rng.range(1, t - 1);
        mask.t  = 5'(t);
        above   = ~16'((32'd1 << t) - 1);
        for (int r = 0; r < 16; r++) mask.rows[r] = 16'(rng.next()) | above;
        mask.rows[0] = above;
        mask.rows[1] = 16'hFFFF;
      end
      TREE_ALL_EMPTY: begin
        job.len   = 64 * qp + 3;
        mask.t    = 5'd8;
        mask.rows = '{default: 16'hFF00};
      end
      // Block in tokens 12 to 19 of the query page, which the window selects
      TREE_NAN_SELECTED: begin
        job.len     = 64 * qp + 20;
        mask.win_en = 1'b1;
        mask.w      = 8'd1;
        tree_rows(8, 1'b0);
      end
      // Nodes 0 to 14 on page qp - 1, node 15 appended into slot 0
      TREE_APPEND_SLOT0: begin
        job.len     = 64 * qp + 1;
        job.append  = 1'b1;
        mask.win_en = 1'b1;
        tree_rows(16, 1'b0);
        mask.rows[0] |= 16'h8000;
      end
      TREE_KV_ERR_BLOCK: begin
        job.len    = 64 * qp + 5;
        job.append = 1'b1;
        tree_rows(16, 1'b0);
      end
      TREE_LINE1_ERR_BAD_T: begin
        job.len     = rng.range(65, 3000);
        job.append  = 1'b1;
        mask.win_en = 1'b1;
        tree_rows(4, 1'b0);
        mask.t = 5'd0;
      end
      TREE_BAD_T_LEAF_ERR: begin
        job.len         = rng.range(65, 3000);
        mask.bitmap     = 1'b1;
        mask.summary[0] = 1'b1;
        mask.leaves.push_back(64'h1 << rng.range(0, 63));
        tree_rows(4, 1'b0);
        mask.t = 5'd17;
      end
      TREE_T_WITHOUT_TREE: begin
        job.tree    = 1'b0;
        job.len     = rng.range(65, 3000);
        mask.win_en = 1'b1;
        mask.t      = 5'd3;
      end
      // Summary bits 1 to 3 lie above the query page's, so c is 0
      TREE_LINE2_ERR_UNNEEDED: begin
        job.len     = 64 * qp + rng.range(1, 64);
        job.append  = 1'b1;
        mask.win_en = 1'b1;
        mask.bitmap = 1'b1;
        for (int i = 1; i < 4; i++) begin
          mask.summary[i] = 1'b1;
          mask.leaves.push_back(64'h1 << rng.range(0, 63));
        end
        tree_rows(rng.range(1, 16), 1'b0);
      end
      default: ;
    endcase
  endfunction

  // Byte address of token i of the context in its physical page
  function automatic bit [47:0] token_base(int unsigned i);
    int unsigned page;
    int          ppn;
    page = i / 64;
    ppn = page == job.query_page() ? tail_ppn :
        int'(mem.read32(BT_ADDR + 48'(4 * page)) & 32'h7FFF_FFFF);
    return page_base(ppn) + 48'((cfg.eight_bit() ? 128 : 256) * (i % 64));
  endfunction

  // Every token of the block holds data
  function automatic void fill_block();
    for (int unsigned i = job.len - 32'(mask.t); i < job.len; i++) begin
      int unsigned page;
      page = i / 64;
      fill_token(page == job.query_page() ? tail_ppn : int'(mem.read32(BT_ADDR + 48'(4 * page)
                 ) & 32'h7FFF_FFFF), i % 64, key_gain);
    end
  endfunction

  // ---- One case ----
  function automatic string build(int index, output bit desc_err, output bit urgent,
                                  output bit [15:0] ring_index);
    kind_e    kind;
    string    name;
    aw_expect e_tail;
    kind = kind_e'(index);
    name = kind.name();
    desc_err = 1'b0;
    urgent = rng.range(0, 1) == 1;
    ring_index = 16'(rng.range(0, 65535));

    mem = new();
    cfg = new();
    cfg.variant  = kind inside {I8_WINDOW, I8_BITMAP, I8_APPEND_SAT, I8_ZERO_VSCALE, I8_HEADS,
                                I8_SCALE_ERR, I8_SUBNORMAL_SCALES};
    if (kind inside {[F8_WINDOW_ONE : MERGE_RESULT_ERR], TREE_F8_NAN}) cfg.variant = AW_VARIANT_F8;
    if (kind inside {TREE_APPEND, TREE_I8_SCALE}) cfg.variant = AW_VARIANT_I8;
    if (kind inside {TREE_T16_TOKEN0, TREE_LEN_T1, TREE_QP512_C8, TREE_APPEND_SLOT0}) begin
      cfg.variant = AW_VARIANT_I8;
    end
    if (kind inside {TREE_T16_PLUS5_DILATED, TREE_ROWS_ABOVE_T, TREE_BAD_T_LEAF_ERR}) begin
      cfg.variant = AW_VARIANT_F8;
    end
    cfg.kv_heads = rng.range(1, 8);
    cfg.kv_base = 48'(rng.range(1, 4096)) << 28;
    job = new();
    job.tag = rng.next();
    job.seq = rng.next();
    job.head = 8'(rng.range(0, cfg.kv_heads - 1));
    job.scale = real_to_fp32(fp_pow2(rng.range(-3, 0)) * (1.0 + rng.uniform()));
    job.qaddr = 64'(Q_ADDR);
    job.btaddr = 64'(BT_ADDR);
    job.scaddr = 64'(SC_ADDR);
    job.maskaddr = 64'(MASK_ADDR);
    job.outaddr = 64'(OUT_ADDR);
    job.apaddr = 64'(AP_ADDR);
    mask = new();
    q_width = rng.range(6, 16);
    q_first = 32 * rng.range(0, 3) + rng.range(0, 32 - q_width);
    v_width = rng.range(3, 6);
    v_first = 32 * rng.range(0, 3) + rng.range(0, 32 - v_width);
    key_gain = 1.0;
    ppn_pool.delete();
    repeat (3) ppn_pool.push_back(rng.range(0, 100000));
    tail_ppn = 100001 + rng.range(0, 1000);
    if (kind inside {[MERGE_ONE : MERGE_RESULT_ERR]}) begin
      build_merge(kind);
      return $sformatf("%02d_%s", index, name.tolower());
    end

    // Length and mask
    case (kind)
      WINDOW_ONE, F8_WINDOW_ONE: begin
        job.len     = rng.range(1, 64);
        mask.win_en = 1'b1;
      end
      WINDOW, I8_WINDOW, RESULT_ERR, SUBNORMAL, DESC_READ_ERR, I8_SCALE_ERR, F8_WINDOW, F8_NAN_V,
          F8_NAN_K, F8_BAD_SCADDR: begin
        job.len     = rng.range(65, 640);
        mask.win_en = 1'b1;
        mask.w      = 8'(rng.range(1, 4));
      end
      DILATED: begin
        job.len     = rng.range(2000, 9000);
        mask.win_en = 1'b1;
        mask.n      = 8'(rng.range(2, 5));
        mask.d      = 8'(rng.range(1, 24));
      end
      GLOBALS: begin
        job.len = rng.range(3000, 60000);
        mask.g  = 4'(rng.range(2, 8));
        for (int g = 0; g < 8; g++) mask.globals[g] = 16'(rng.range(0, job.len / 64 + 20));
      end
      COMBINED, I8_BITMAP, LEAF_ERR: begin
        job.len     = rng.range(40000, 90000);
        mask.win_en = 1'b1;
        mask.w      = 8'(rng.range(0, 2));
        mask.n      = 8'(rng.range(1, 3));
        mask.d      = 8'(rng.range(10, 64));
        mask.g      = 4'(rng.range(0, 2));
        for (int g = 0; g < 8; g++) mask.globals[g] = 16'(rng.range(0, 16383));
        mask.bitmap = 1'b1;
        for (int i = 0; i < (job.len - 1) / 4096 + 1; i++) begin
          if (kind == LEAF_ERR || rng.range(0, 2) == 0) begin
            mask.summary[i] = 1'b1;
            mask.leaves.push_back(64'h1 << rng.range(0, 63));
          end
        end
      end
      BITMAP_WIDE: begin
        job.len     = rng.range(70000, 100000);
        mask.bitmap = 1'b1;
        for (int i = 0; i < 24; i++) begin
          if (i == 0 || i == 9 || i == 17 || rng.range(0, 1) == 0) begin
            mask.summary[i] = 1'b1;
            mask.leaves.push_back((64'h1 << rng.range(0, 63)) | (64'h1 << rng.range(0, 63)));
          end
        end
      end
      BITMAP_LAST: begin
        job.len           = 1048576;
        mask.bitmap       = 1'b1;
        mask.summary[255] = 1'b1;
        mask.leaves.push_back(64'h8000_0000_0000_0000);
      end
      // Leaf words in lines 1 to 4 of a descriptor whose line 2 starts a 4 KiB page
      MASK_STRADDLE: begin
        job.len      = rng.range(2100, 2300) * 64 + rng.range(1, 64);
        job.maskaddr = 64'(MASK_ADDR) + 64'h0F00;
        mask.bitmap  = 1'b1;
        for (int i = 0; i < 34; i++) begin
          mask.summary[i] = 1'b1;
          mask.leaves.push_back(64'h1 << rng.range(0, 63));
        end
      end
      // Summary bits 0 to 2 below the query page and 30 to 45 above it, so
      // lines 2 and 3 are read but hold no needed leaf word
      LEAF_UNNEEDED_ERR: begin
        job.len     = rng.range(1100, 1200) * 64 + rng.range(1, 64);
        mask.win_en = 1'b1;
        mask.bitmap = 1'b1;
        for (int i = 0; i < 46; i++) begin
          if (i < 3 || i >= 30) begin
            mask.summary[i] = 1'b1;
            mask.leaves.push_back(64'h1 << rng.range(0, 63));
          end
        end
      end
      APPEND_NEW_PAGE, I8_APPEND_SAT, I8_ZERO_VSCALE, KV_ERR_APPEND, APPEND_WRITE_ERR,
          I8_SUBNORMAL_SCALES, F8_APPEND_SAT, F8_ZERO_SCALES, F8_SCALE_RANGE: begin
        job.len     = 64 * rng.range(1, 6) + 1;
        job.append  = 1'b1;
        mask.win_en = 1'b1;
        mask.w      = 8'(rng.range(1, 2));
        if (kind != APPEND_NEW_PAGE && kind != F8_APPEND_SAT) job.len += rng.range(0, 62);
      end
      APPEND_UNVISITED: begin
        job.len         = rng.range(300, 3000);
        job.append      = 1'b1;
        mask.g          = 4'd2;
        mask.globals[0] = 16'd0;
        mask.globals[1] = 16'(rng.range(1, 4));
      end
      APPEND_NO_VISIT: begin
        job.len    = rng.range(1, 3000);
        job.append = 1'b1;
      end
      LEN_ZERO: job.len = 0;
      NO_VISIT: begin
        job.len         = rng.range(64, 3000);
        mask.g          = 4'd1;
        mask.globals[0] = 16'd16000;
        mask.globals[3] = 16'hFFFF;
      end
      FAULT: begin
        job.len     = rng.range(640, 1280);
        mask.win_en = 1'b1;
        mask.w      = 8'd6;
      end
      BAD_MASK, BAD_DESC: begin
        job.len     = rng.range(100, 1000);
        job.append  = 1'b1;
        mask.win_en = 1'b1;
        mask.n      = kind == BAD_MASK ? 8'd65 : 8'd0;
        mask.d      = 8'd1;
      end
      ACCURACY_DR07, MAX_RISE: begin
        job.len     = kind == ACCURACY_DR07 ? 1 : rng.range(129, 192);
        mask.win_en = 1'b1;
        mask.w      = 8'd2;
      end
      I8_HEADS: begin
        cfg.kv_heads = 256;
        job.head     = 8'd255;
        job.len      = rng.range(300, 1200);
        mask.win_en  = 1'b1;
        mask.w       = 8'd4;
      end
      // Tree jobs, their block pages added to the mask's
      TREE_FOUR_HEADS, TREE_ZERO_ROW, TREE_APPEND, TREE_LINE1_ERR: begin
        job.len     = rng.range(65, 3000);
        job.append  = kind inside {TREE_APPEND, TREE_LINE1_ERR};
        mask.win_en = 1'b1;
        mask.w      = 8'(rng.range(0, 3));
      end
      TREE_ONE_NODE: begin
        job.len = rng.range(1, 3000);
        mask.g  = 4'(rng.range(1, 4));
        for (int g = 0; g < 8; g++) mask.globals[g] = 16'(rng.range(0, job.len / 64));
      end
      TREE_BOUNDARY, TREE_F8_NAN: begin
        mask.win_en = 1'b1;
        mask.n      = 8'd2;
        mask.d      = 8'(rng.range(2, 6));
      end
      TREE_DILATED: begin
        job.len = rng.range(2000, 9000);
        mask.n  = 8'(rng.range(2, 5));
        mask.d  = 8'(rng.range(1, 24));
      end
      // Leaf words from line 2, with line 2 at the start of a 4 KiB page
      TREE_BITMAP: begin
        job.len      = rng.range(520, 700) * 64 + rng.range(1, 64);
        job.maskaddr = 64'(MASK_ADDR) + 64'h0F00;
        mask.bitmap  = 1'b1;
        for (int i = 0; i < 12; i++) begin
          if (rng.range(0, 1) == 0) begin
            mask.summary[i] = 1'b1;
            mask.leaves.push_back((64'h1 << rng.range(0, 63)) | (64'h1 << rng.range(0, 63)));
          end
        end
      end
      default:  ;
    endcase
    if (kind inside {[TREE_FOUR_HEADS : TREE_I8_SCALE]}) build_tree(kind);
    if (kind >= TREE_T1_TOKEN0) build_edge(kind);
    mask.store(mem, job.maskaddr[47:0], job.tree);

    // Data
    fill_q();
    if (job.append) fill_append_source();
    if (kind == MAX_RISE) begin
      job.scale = real_to_fp32(1.0);
      fill_pages();
      for (int t = 0; t < 4; t++) begin
        bit [47:0] base;
        base = page_base(tail_ppn);
        for (int d = q_first; d < q_first + q_width; d++) begin
          mem.write16(base + 48'(256 * t + 2 * d), 16'h0);
        end
        mem.write16(base + 48'(256 * t + 2 * q_first), real_to_bf16(60.0));
      end
      for (int r = 0; r < 16; r++) begin
        mem.write16(Q_ADDR + 48'(256 * r + 2 * q_first), real_to_bf16(1.0 + r / 16.0));
      end
    end else if (kind == ACCURACY_DR07) begin
      // Score 0.99609375 x 2 just below an integer, V = 1.0078125
      bit [47:0] base;
      job.scale = real_to_fp32(1.0);
      fill_pages();
      base = page_base(tail_ppn);
      for (int d = 0; d < 128; d++) mem.write16(base + 48'(2 * d), 16'h0);
      mem.write16(base + 48'(2 * q_first), real_to_bf16(0.99609375));
      for (int r = 0; r < 16; r++) begin
        mem.write16(Q_ADDR + 48'(256 * r + 2 * q_first), real_to_bf16(2.0));
      end
      for (int d = v_first; d < v_first + v_width; d++) begin
        mem.write16(base + 48'(16384 + 2 * d), real_to_bf16(1.0078125));
      end
    end else begin
      fill_pages();
    end
    if (job.tree && !(kind inside {TREE_BAD_T, TREE_LINE1_ERR_BAD_T, TREE_BAD_T_LEAF_ERR})) begin
      fill_block();
    end

    // Kind-specific memory
    case (kind)
      I8_APPEND_SAT: begin
        write_scales(job.query_page(), real_to_fp32(0.01), real_to_fp32(0.002));
        mem.write16(AP_ADDR + 48'(2 * q_first), real_to_bf16(3.0));
        mem.write16(AP_ADDR + 48'(2 * q_first + 2), 16'h7FC0);
        mem.write16(AP_ADDR + 48'(256 + 2 * v_first), real_to_bf16(-1.0));
      end
      I8_ZERO_VSCALE: begin
        int ppn;
        ppn = int'(mem.read32(BT_ADDR + 48'(4 * job.query_page())) & 32'h7FFF_FFFF);
        write_scales(job.query_page(), random_scale(), 32'd0);
        for (int t = 0; t < 64; t++) begin
          for (int d = 0; d < 128; d++) mem.write8(page_base(ppn) + 48'(8192 + 128 * t + d), 8'd0);
        end
      end
      FAULT: begin
        int unsigned pages[$];
        model.visited_pages(job, mask, pages);
        mem.write32(BT_ADDR + 48'(4 * pages[3]), 32'h0000_0042);
      end
      KV_ERR_APPEND: begin
        int unsigned pages[$];
        int ppn;
        model.visited_pages(job, mask, pages);
        ppn = int'(mem.read32(BT_ADDR + 48'(4 * pages[0])) & 32'h7FFF_FFFF);
        mem.rd_err[(page_base(ppn)+48'h7C00)>>6] = 1'b1;
      end
      BAD_DESC: job.qaddr = 64'(Q_ADDR) + 64'h20;
      DESC_READ_ERR: desc_err = 1'b1;
      APPEND_WRITE_ERR: begin
        e_tail = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
        mem.wr_err[(e_tail.append_v_addr+48'd64)>>6] = 1'b1;
      end
      I8_SCALE_ERR: begin
        int unsigned pages[$];
        model.visited_pages(job, mask, pages);
        mem.rd_err[(SC_ADDR+48'(8*(pages[1]*cfg.kv_heads+job.head)))>>6] = 1'b1;
      end
      RESULT_ERR: mem.wr_err[(OUT_ADDR+48'h800)>>6] = 1'b1;
      LEAF_ERR: mem.rd_err[(MASK_ADDR+48'h80)>>6] = 1'b1;
      LEAF_UNNEEDED_ERR: begin
        mem.rd_err[(MASK_ADDR+48'h80)>>6] = 1'b1;
        mem.rd_err[(MASK_ADDR+48'hC0)>>6] = 1'b1;
      end
      // Subnormal K scale on the query page and subnormal V scales on every
      // page, so reading them as zero leaves every result at zero
      I8_SUBNORMAL_SCALES: begin
        int unsigned qp;
        qp = job.query_page();
        write_scales(qp, 32'(rng.range(1, 32'h007F_FFFF)), 32'(rng.range(1, 32'h007F_FFFF)));
        for (int p = 0; p < int'(qp); p++) begin
          bit [31:0] entry;
          entry = mem.read32(BT_ADDR + 48'(4 * p));
          if (entry[31]) write_scales(p, random_scale(), 32'(rng.range(1, 32'h007F_FFFF)));
        end
      end
      // Products on the E4M3 grid: 58 x 8 = 464 ties to 448, 60 x 8 = 480
      // saturates, 2^-13 x 8 = 2^-10 ties to zero, 7.5 x 2^-12 x 8 ties up
      // to 2^-6, and a NaN, a negative zero and a subnormal element
      F8_APPEND_SAT: begin
        bit [15:0] specials[8];
        specials = '{
          real_to_bf16(58.0), real_to_bf16(60.0), 16'h7FC0, 16'h8000, 16'h0001,
          real_to_bf16(fp_pow2(-13)), real_to_bf16(7.5 * fp_pow2(-12)), real_to_bf16(-1.0)
        };
        write_scales(job.query_page(), real_to_fp32(0.125), real_to_fp32(1.0 / 3.0));
        foreach (specials[i]) mem.write16(AP_ADDR + 48'(2 * (q_first + i)), specials[i]);
        mem.write16(AP_ADDR + 48'(256 + 2 * v_first), real_to_bf16(200.0));
      end
      // NaN V codes and subnormal codes in token 0 of the first visited page
      F8_NAN_V: begin
        int unsigned pages[$];
        bit [47:0] base;
        model.visited_pages(job, mask, pages);
        base = page_base(int'(mem.read32(BT_ADDR + 48'(4 * pages[0])) & 32'h7FFF_FFFF));
        mem.write8(base + 48'(8192 + v_first), 8'h7F);
        mem.write8(base + 48'(8192 + v_first + 2), 8'hFF);
        mem.write8(base + 48'(8192 + v_first + 1), 8'h81);
        mem.write8(base + 48'(q_first), 8'h01);
      end
      F8_NAN_K: begin
        int unsigned pages[$];
        model.visited_pages(job, mask, pages);
        mem.write8(page_base(int'(mem.read32(BT_ADDR + 48'(4 * pages[$])) & 32'h7FFF_FFFF)) +
                   48'(q_first + 1), 8'hFF);
      end
      // Zero K scale on the query page, so the K row saturates, and negative
      // subnormal V scales below it
      F8_ZERO_SCALES: begin
        int unsigned qp;
        qp = job.query_page();
        write_scales(qp, 32'h0000_0000, random_scale());
        for (int p = 0; p < int'(qp); p++) write_scales(p, random_scale(), 32'h807F_FFFF);
        mem.write16(AP_ADDR + 48'(2 * q_first), 16'h8000);
      end
      // A K scale above 2^126 with x = 0x7F70 gives 0x3A, and a negative NaN
      // V scale gives +0 the code 0x80. Both scales lie outside the range of
      // the accuracy bound.
      F8_SCALE_RANGE: begin
        write_scales(job.query_page(), 32'h7F40_0000, 32'hFFC0_0000);
        mem.write16(AP_ADDR + 48'(2 * q_first), 16'h7F70);
        mem.write16(AP_ADDR + 48'(256 + 2 * v_first), 16'h0000);
      end
      F8_BAD_SCADDR: job.scaddr = 64'(SC_ADDR) + 64'h8;
      SUBNORMAL: begin
        mem.write16(Q_ADDR + 48'(2 * q_first), 16'h0045);
        mem.write16(Q_ADDR + 48'(256 + 2 * q_first), 16'h8001);
        for (int p = 0; p <= int'(job.query_page()); p++) begin
          bit [31:0] entry;
          entry = mem.read32(BT_ADDR + 48'(4 * p));
          if (entry[31]) begin
            mem.write16(page_base(int'(entry[30:0])) + 48'(2 * q_first), 16'h0010);
            mem.write16(page_base(int'(entry[30:0])) + 48'(16384 + 2 * v_first), 16'h807F);
          end
        end
      end
      // A NaN K code in node T - 1 and a NaN V code in node T - 2, and both
      // in a token before the block on the page visited for the block alone
      TREE_F8_NAN: begin
        int unsigned first;
        first = job.len - 32'(mask.t);
        mem.write8(token_base(job.len - 1) + 48'(q_first + 1), 8'hFF);
        mem.write8(token_base(job.len - 2) + 48'(8192 + v_first), 8'h7F);
        mem.write8(token_base(first - 1) + 48'(8192 + v_first + 1), 8'hFF);
        mem.write8(token_base(first - 1) + 48'(q_first), 8'h7F);
      end
      TREE_LINE1_ERR: mem.rd_err[(job.maskaddr[47:0]+48'd64)>>6] = 1'b1;
      // A NaN V scale on page qp - 1, which only the rows that see its nodes
      // use
      TREE_I8_SCALE: write_scales(job.query_page() - 1, random_scale(), 32'hFFC0_0000);
      // NaN K and infinite V in tokens 0 and 52 of page qp - 1, before the block
      TREE_T16_PLUS5, TREE_ALL_EMPTY: begin
        for (int k = 0; k < 2; k++) begin
          bit [47:0] base;
          base = token_base(64 * (job.query_page() - 1) + 32'(52 * k));
          mem.write16(base + 48'(2 * q_first), 16'h7FC0);
          mem.write16(base + 48'(16384 + 2 * v_first), 16'h7F80);
        end
      end
      // Line 3 holds leaf words 8 to 15, needed only when c is 9
      TREE_QP512_C8, TREE_QP512_C9: mem.rd_err[(job.maskaddr[47:0]+48'd192)>>6] = 1'b1;
      TREE_QP16383, TREE_QP16383_LINE33: mem.rd_err[(job.maskaddr[47:0]+48'(64*33))>>6] = 1'b1;
      // A NaN V before the block, which every row sees, and a NaN K in node 3
      TREE_NAN_SELECTED: begin
        mem.write16(token_base(job.len - 15) + 48'(16384 + 2 * v_first), 16'h7FC0);
        mem.write16(token_base(job.len - 5) + 48'(2 * (q_first + 1)), 16'h7FC0);
      end
      TREE_KV_ERR_BLOCK: mem.rd_err[(page_base(tail_ppn+1)+48'h7C00)>>6] = 1'b1;
      TREE_LINE1_ERR_BAD_T: mem.rd_err[(job.maskaddr[47:0]+48'd64)>>6] = 1'b1;
      TREE_BAD_T_LEAF_ERR, TREE_LINE2_ERR_UNNEEDED: begin
        mem.rd_err[(job.maskaddr[47:0]+48'd128)>>6] = 1'b1;
      end
      default: ;
    endcase
    return $sformatf("%02d_%s", index, name.tolower());
  endfunction

  // ---- File compare ----
  function automatic string read_text(string path);
    int    fd;
    string line;
    string text;
    text = "";
    fd   = $fopen(path, "r");
    if (fd == 0) return "";
    while ($fgets(line, fd)) text = {text, line};
    $fclose(fd);
    return text;
  endfunction

  function automatic int first_difference(string a, string b);
    int line;
    line = 1;
    for (int i = 0; i < a.len() && i < b.len(); i++) begin
      if (a[i] != b[i]) return line;
      if (a[i] == "\n") line++;
    end
    return a.len() == b.len() ? 0 : line;
  endfunction

  // ---- Sequence ----
  initial begin
    string dir;
    bit    write_mode;
    int    statuses   [4];
    int    appends;
    int    results;
    int    merges;
    int    trees;
    int    empty_rows;
    errors     = 0;
    trees      = 0;
    empty_rows = 0;
    statuses   = '{0, 0, 0, 0};
    appends    = 0;
    results    = 0;
    merges     = 0;
    write_mode = $test$plusargs("write");
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    model = new();
    rng   = new(64'h5EED_0000_A3A7_0001);

    for (int index = 0; index < CASES; index++) begin
      aw_expect        e;
      string           name;
      string           path;
      string           text;
      bit              desc_err;
      bit              urgent;
      bit       [15:0] ring_index;
      whole = null;
      name  = build(index, desc_err, urgent, ring_index);
      e     = model.predict(mem, cfg, job, desc_err, urgent, ring_index);
      if (whole != null) begin
        e.whole = whole;
        e.parts = parts;
        model.whole_context_bound(mem, e, parts, whole, e.whole_bound);
      end
      path = {dir, "/", name, ".json"};
      text = model.case_json(name, mem, cfg, job, e);
      statuses[e.status]++;
      appends += e.append_written;
      results += e.writes_results;
      merges += e.merge && e.writes_results;
      trees += e.tree && e.writes_results;
      if (e.tree && e.writes_results) foreach (e.row_empty[r]) empty_rows += e.row_empty[r];
      if (write_mode) begin
        model.dump_case(path, mem, cfg, job, e);
        $display("wrote %s: status %0d, pages %0d, %0d tokens, %0d bytes", path, e.status, e.pages,
                 e.tokens, text.len());
      end else begin
        string committed;
        int    line;
        committed = read_text(path);
        line      = first_difference(text, committed);
        if (committed == "") begin
          errors++;
          $display("MISSING %s", path);
        end else if (line != 0) begin
          errors++;
          $display("MISMATCH %s differs from the prediction at line %0d", path, line);
        end else begin
          $display("same    %s: status %0d, pages %0d", path, e.status, e.pages);
        end
      end
    end

    // Every status and both outcomes of an ok job appear
    foreach (statuses[s]) begin
      if (statuses[s] == 0) begin
        errors++;
        $display("MISMATCH no case ends with status %0d", s);
      end
    end
    if (appends < 4 || results < 12 || merges < 6) begin
      errors++;
      $display("MISMATCH only %0d appends, %0d result sets and %0d merged result sets", appends,
               results, merges);
    end
    if (trees < 6 || empty_rows == 0) begin
      errors++;
      $display("MISMATCH only %0d tree result sets and %0d tree rows that see no token", trees,
               empty_rows);
    end
    $display("%0d cases, %0d mismatches", CASES, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end
endmodule
