// ============================================================================
// aw_model_core.svh : Job prediction in program order
// ============================================================================

// Sums of one page relative to its own row maxima
class aw_page_sum;
  real peak [16];
  real total[16];
  real acc  [16][128];
endclass

class aw_model;
  // A job with LEN 0 still reads its Q array, as every job that passes the
  // descriptor check does in program order.
  bit                 len_zero_reads_q             = 1'b1;

  // Rows of jobs without TREE are held to the bound on the weighted V
  // magnitudes (check_weighted_rows) instead of the relative bound
  bit                 weighted_bound;

  // Lines that the last prediction read and wrote, kept for dumps
  bit                 collect;
  bit                 touched         [aw_line_t];
  bit                 written         [aw_line_t];

  local real          bf16_value      [    65536];

  // Walk state of one prediction
  local aw_mem        walk_mem;
  local aw_cfg        walk_cfg;
  local aw_job        walk_job;

  // Translated visited pages
  local bit    [47:0] page_addr       [        $];
  local real          page_kscale     [        $];
  local real          page_vscale     [        $];
  local bit           page_scale_ok   [        $];

  // NaN elements met in the valid tokens of the job being computed, and in
  // the token loaded last
  local bit           walk_nan_k;
  local bit           walk_nan_v      [128];
  local bit           token_nan_k;
  local bit           token_nan_v     [128];

  // Query rows and softmax scale of the job being computed
  local real          walk_q          [ 16] [128];
  local real          walk_scale;

  function new();
    for (int i = 0; i < 65536; i++) bf16_value[i] = bf16_to_real(16'(i));
  endfunction

  extern function aw_expect predict(aw_mem mem, aw_cfg cfg, aw_job job, bit desc_read_err,
                                    bit ring_urgent, bit [15:0] ring_index);
  extern local function void predict_merge(aw_expect e);
  extern local function void merge_compute(aw_expect e);
  extern local function real partial_lse(aw_mem mem, bit [47:0] addr, int r);
  extern local function void check_merge_rows(aw_mem mem, aw_expect e, string name,
                                              ref bit pass, ref string msg, ref real worst_err,
                                              ref int notes);
  extern function void whole_context_bound(aw_mem mem, aw_expect merged, aw_expect parts[$],
                                           aw_expect whole, output real bound[16]);
  extern function bit check_whole_context(aw_mem mem, bit [47:0] out_addr, aw_expect whole,
                                          real bound[16], output string msg, output real worst);
  extern local function void print_row(aw_mem mem, aw_expect e, string name, int r);
  extern local function void check_weighted_rows(aw_mem mem, aw_expect e, string name,
                                                 ref bit pass, ref string msg,
                                                 ref real worst_err, ref int notes);
  extern local function void check_tree_rows(aw_mem mem, aw_expect e, string name, ref bit pass,
                                             ref string msg, ref int notes);
  extern function void note_record_write(aw_mem mem, aw_expect e, bit [47:0] record_addr);
  extern function void visited_pages(aw_job job, aw_maskd mask, ref int unsigned pages[$]);
  extern function bit page_selected(aw_job job, aw_maskd mask, int unsigned page);
  extern function void tree_pages(aw_job job, aw_maskd mask, ref int unsigned pages[$],
                                  ref bit block_only[$], ref int j0[$]);
  extern static function int tree_j0(aw_job job, aw_maskd mask, int unsigned page);
  extern static function bit [15:0] token_rows(aw_job job, aw_maskd mask, int unsigned page,
                                               bit block_only, int t);
  extern local function void selected_pages(aw_job job, aw_maskd mask, ref bit hit[]);
  extern function bit check(aw_mem mem, aw_cfg cfg, aw_expect e, output string msg,
                            output real worst_err);
  extern function void dump_case(string path, aw_mem mem, aw_cfg cfg, aw_job job, aw_expect e);
  extern function string case_json(string name, aw_mem mem, aw_cfg cfg, aw_job job, aw_expect e);
  extern local function string merge_json(aw_expect e);
  extern local function string whole_json(aw_expect e);
  extern local function string tree_json(aw_expect e);

  // ---- Descriptor check ----
  static function bit addr_bad(bit [63:0] addr, int align_bits);
    return addr[63:48] != 0 || (addr & ((64'd1 << align_bits) - 1)) != 0;
  endfunction

  // First failing check as the interface numbers them (1 to 8 for an
  // attention job, 9 to 13 for a merge job), or 0
  static function int desc_failed_check(aw_cfg cfg, aw_job job);
    if (job.is_merge()) return merge_failed_check(cfg, job);
    if (job.len > AW_CTX_LEN_MAX) return 1;
    if (job.len == 0 && job.append) return 2;
    if ((job.tree || job.rsvd[1]) && job.len == 0) return 3;
    if (32'(job.head) >= cfg.kv_heads) return 4;
    if (job.scale[30:23] == 8'hFF) return 5;
    if (addr_bad(job.qaddr, 6) || addr_bad(job.btaddr, 6)) return 6;
    if (addr_bad(job.maskaddr, 7) || addr_bad(job.outaddr, 6)) return 6;
    if (cfg.eight_bit() && addr_bad(job.scaddr, 6)) return 7;
    if (job.append && addr_bad(job.apaddr, 6)) return 8;
    return 0;
  endfunction

  static function bit desc_bad(aw_cfg cfg, aw_job job);
    return desc_failed_check(cfg, job) != 0;
  endfunction

  static function int merge_failed_check(aw_cfg cfg, aw_job job);
    if (job.len == 0 || job.len > AW_MERGE_K_MAX) return 9;
    if (job.append || job.tree || job.rsvd[1]) return 10;
    if (32'(job.head) >= cfg.kv_heads) return 11;
    if (addr_bad(job.qaddr, 6)) return 12;
    if (addr_bad(job.outaddr, 6)) return 13;
    return 0;
  endfunction

  // ---- Merge read bursts ----
  // The list is one burst of ceil(K / 8) lines, split at a 4 KiB boundary
  static function void merge_list_bursts(aw_job job, ref aw_burst_t bursts[$]);
    bit [47:0] addr;
    int        lines;
    int        first;
    addr  = job.qaddr[47:0];
    lines = (job.len + AW_MERGE_LINE_ENTRIES - 1) / AW_MERGE_LINE_ENTRIES;
    first = (4096 - addr[11:0]) / AW_BEAT_BYTES;
    if (first >= lines) begin
      bursts.push_back(aw_burst_t'{addr, lines, AW_OP_LIST_READ, -1, 1'b1});
    end else begin
      bursts.push_back(aw_burst_t'{addr, first, AW_OP_LIST_READ, -1, 1'b1});
      addr += 48'(AW_BEAT_BYTES * first);
      bursts.push_back(aw_burst_t'{addr, lines - first, AW_OP_LIST_READ, -1, 1'b1});
    end
  endfunction

  // The log-sum-exp line, then four 1 KiB result bursts, the one that holds
  // a 4 KiB boundary split there
  static function void merge_partial_bursts(bit [47:0] addr, int partial, bit need,
                                            ref aw_burst_t bursts[$]);
    bursts.push_back(aw_burst_t'{addr + 48'(AW_PART_LSE_OFFSET), 1, AW_OP_LSE_READ, partial, need});
    for (int n = 0; n < 4; n++) begin
      bit [47:0] start;
      bit [47:0] boundary;
      start    = addr + 48'(1024 * n);
      boundary = {start[47:12], 12'd0} + 48'd4096;
      if (start[11:0] != 0 && boundary - start < 48'd1024) begin
        int beats;
        beats = int'(boundary - start) / AW_BEAT_BYTES;
        bursts.push_back(aw_burst_t'{start, beats, AW_OP_PARTIAL_READ, partial, need});
        bursts.push_back(aw_burst_t'{boundary, 16 - beats, AW_OP_PARTIAL_READ, partial, need});
      end else begin
        bursts.push_back(aw_burst_t'{start, 16, AW_OP_PARTIAL_READ, partial, need});
      end
    end
  endfunction

  // ---- Mask lines read at job start ----
  // Lines 0 to 1 + qp / 512, the header and every leaf line that the summary
  // bits up to the query page's can need, and one line more for the row
  // words of a tree job. A job with LEN 0 reads none.
  static function int unsigned mask_read_lines(aw_job job);
    if (job.len == 0) return 0;
    return 1 + mask_leaf_line(job) + job.query_page() / (AW_PAGE_TOKENS * AW_MH_LEAVES_PER_BEAT);
  endfunction

  // Line of leaf word 0, and the lines of the mask header read
  static function int unsigned mask_leaf_line(aw_job job);
    return aw_maskd::leaf_line(job.tree || job.rsvd[1]);
  endfunction

  static function int unsigned mask_header_lines(aw_job job);
    return job.tree || job.rsvd[1] ? 2 : 1;
  endfunction

  // Bursts of the start read in issue order. Line 0 starts a burst, and a
  // burst ends after 16 lines, before a 4 KiB boundary or at the last line.
  static function void mask_read_bursts(aw_job job, ref bit [47:0] addrs[$], ref int beats[$]);
    int unsigned        lines;
    int unsigned        line;
    bit          [47:0] addr;
    int                 count;
    lines = mask_read_lines(job);
    line  = 0;
    addrs.delete();
    beats.delete();
    while (line < lines) begin
      addr  = job.maskaddr[47:0] + 48'(AW_BEAT_BYTES * line);
      count = 16;
      if (count > lines - line) count = lines - line;
      if (count > (4096 - addr[11:0]) / AW_BEAT_BYTES) count = (4096 - addr[11:0]) / AW_BEAT_BYTES;
      addrs.push_back(addr);
      beats.push_back(count);
      line += count;
    end
  endfunction

  // ---- Page scales ----
  // A subnormal scale reads as a zero of its sign, in the arithmetic and in
  // the append alike.
  static function real scale_value(bit [31:0] bits);
    return fp_decode(bits, 23, 8, 1'b1);
  endfunction

  // The accuracy bound holds only for used scales that are zero or between
  // 2^-64 and 2^64 in magnitude
  static function bit scale_in_range(bit [31:0] bits);
    real magnitude;
    magnitude = scale_value({1'b0, bits[30:0]});
    if (fp_is_nan(magnitude)) return 1'b0;
    return magnitude == 0.0 || (magnitude >= fp_pow2(-64) && magnitude <= fp_pow2(64));
  endfunction

  // ---- Line reads and writes ----
  // Returns 1 when any of the lines fails
  local function bit read_lines(bit [47:0] addr, int count);
    bit failed;
    failed = 1'b0;
    for (int i = 0; i < count; i++) begin
      bit [47:0] line_addr;
      line_addr = addr + 48'(AW_BEAT_BYTES * i);
      if (collect) touched[line_addr[47:6]] = 1'b1;
      if (walk_mem.line_rd_err(line_addr)) failed = 1'b1;
    end
    return failed;
  endfunction

  local function bit write_lines(bit [47:0] addr, int bytes);
    bit failed;
    failed = 1'b0;
    for (int i = 0; i < (bytes + AW_BEAT_BYTES - 1) / AW_BEAT_BYTES; i++) begin
      bit [47:0] line_addr;
      line_addr = addr + 48'(AW_BEAT_BYTES * i);
      if (collect) written[line_addr[47:6]] = 1'b1;
      if (walk_mem.line_wr_err(line_addr)) failed = 1'b1;
    end
    return failed;
  endfunction

  // ---- Translation ----
  local function bit range_wr_err(bit [47:0] addr, int bytes);
    for (int i = 0; i < (bytes + AW_BEAT_BYTES - 1) / AW_BEAT_BYTES; i++) begin
      if (walk_mem.line_wr_err(addr + 48'(AW_BEAT_BYTES * i))) return 1'b1;
    end
    return 1'b0;
  endfunction

  local function bit [47:0] bt_entry_addr(int unsigned page);
    return walk_job.btaddr[47:0] + 48'(AW_BT_ENTRY_BYTES * page);
  endfunction

  local function bit [47:0] scale_entry_addr(int unsigned page);
    return walk_job.scaddr[47:0] +
        48'(AW_SC_ENTRY_BYTES) * (48'(page) * 48'(walk_cfg.kv_heads) + 48'(walk_job.head));
  endfunction

  // Returns the status of the step and the page's address and scale bits
  local function bit [1:0] translate(int unsigned page, output bit [47:0] addr,
                                     output bit [31:0] kscale, output bit [31:0] vscale);
    bit        line_err;
    bit [31:0] entry;
    bit [63:0] scales;
    addr     = '0;
    kscale   = AW_FP_ONE;
    vscale   = AW_FP_ONE;
    line_err = read_lines(bt_entry_addr(page) & ~48'h3F, 1);
    if (walk_cfg.eight_bit()) begin
      line_err |= read_lines(scale_entry_addr(page) & ~48'h3F, 1);
    end
    if (line_err) return AW_ST_BUSERR;
    entry = walk_mem.read32(bt_entry_addr(page));
    if (!entry[AW_BT_VALID_BIT]) return AW_ST_FAULT;
    addr = walk_cfg.kv_base +
        ((48'(entry[AW_PPN_W-1:0]) * 48'(walk_cfg.kv_heads) + 48'(walk_job.head)) <<
         walk_cfg.page_shift());
    if (walk_cfg.eight_bit()) begin
      scales = walk_mem.read64(scale_entry_addr(page));
      kscale = scales[AW_SC_K_LSB+:32];
      vscale = scales[AW_SC_V_LSB+:32];
    end
    return AW_ST_OK;
  endfunction

  // Operation of a failed translation, from the line that failed first
  local function int translate_op(bit [1:0] step, int unsigned page);
    if (step == AW_ST_FAULT) return AW_OP_INVALID;
    if (walk_mem.line_rd_err(bt_entry_addr(page) & ~48'h3F)) return AW_OP_BT_LINE;
    return AW_OP_SCALE_LINE;
  endfunction

  // ---- Append data ----
  // -I8 element: clamp(rne(x r), -127, 127), NaN gives 0, both counted
  static function bit [7:0] quantize(bit [15:0] x, bit [31:0] recip, ref int unsigned saturations);
    real value;
    real product;
    real rounded;
    if (x[14:7] == 8'hFF && x[6:0] != 0) begin
      saturations++;
      return 8'd0;
    end
    value = bf16_to_real(x);
    if (value == 0.0) return 8'd0;
    product = value * fp32_to_real(recip);
    if (fp_is_nan(product)) begin
      saturations++;
      return 8'd0;
    end
    if (fp_is_inf(product)) begin
      saturations++;
      return product > 0.0 ? 8'sd127 : -8'sd127;
    end
    rounded = fp_rne_int(product);
    if (rounded > 127.0) begin
      saturations++;
      return 8'sd127;
    end
    if (rounded < -127.0) begin
      saturations++;
      return -8'sd127;
    end
    return 8'($rtoi(rounded));
  endfunction

  static function bit [31:0] reciprocal(real scale);
    bit [63:0] bits;
    bits = $realtobits(scale);
    if (scale == 0.0) return real_to_fp32(fp_inf(bits[63]));
    return real_to_fp32(1.0 / scale);
  endfunction

  // Reciprocal of a page scale as the append uses it. A subnormal scale reads
  // as zero and so gives an infinity of its sign.
  static function bit [31:0] scale_reciprocal(bit [31:0] scale);
    return reciprocal(scale_value(scale));
  endfunction

  // Nearest E4M3 magnitude of a nonzero product, ties to even, with the
  // exponent unbounded above. Normal results keep three fraction bits and
  // subnormal ones are multiples of 2^-9, so the step is 2^max(E - 3, -9).
  // Returns the rounded magnitude and whether the product lay on a tie.
  static function real e4m3_round(real magnitude, output bit tie);
    bit  [63:0] bits;
    int         exponent;
    real        step;
    real        units;
    bits     = $realtobits(magnitude);
    exponent = int'(bits[62:52]) - 1023;
    step     = fp_pow2(exponent - 3 > -9 ? exponent - 3 : -9);
    units    = magnitude / step;
    tie      = units - $floor(units) == 0.5;
    return fp_rne_int(units) * step;
  endfunction

  // E4M3 code of a magnitude on the grid, at most 448
  static function bit [6:0] e4m3_code(real magnitude);
    bit [63:0] bits;
    int        exponent;
    if (magnitude < fp_pow2(-6)) return 7'($rtoi(magnitude / fp_pow2(-9)));
    bits     = $realtobits(magnitude);
    exponent = int'(bits[62:52]) - 1023;
    return {4'(exponent + 7), 3'($rtoi(magnitude / fp_pow2(exponent - 3)) - 8)};
  endfunction

  // -F8 element, the first row of the append table that applies
  static function bit [7:0] quantize_e4m3(bit [15:0] x, bit [31:0] recip, bit scale_sign,
                                          ref aw_quant_tally_t tally);
    bit  sign;
    bit  x_inf;
    bit  recip_nan;
    bit  recip_inf;
    bit  recip_zero;
    bit  tie;
    real rounded;
    sign       = x[15] ^ scale_sign;
    x_inf      = x[14:0] == 15'h7F80;
    recip_nan  = recip[30:23] == 8'hFF && recip[22:0] != 0;
    recip_inf  = recip[30:0] == 31'h7F80_0000;
    recip_zero = recip[30:0] == 0;

    // Zero or subnormal x
    if (x[14:7] == 0) return {sign, 7'd0};

    // NaN x or NaN product
    if (bf16_is_nan(x) || recip_nan || (x_inf && recip_zero)) begin
      tally.saturations++;
      tally.nans++;
      return 8'h00;
    end

    // Infinite product
    if (x_inf || recip_inf) begin
      tally.saturations++;
      return {sign, 7'h7E};
    end

    // Exact product, rounded once
    if (recip_zero) return {sign, 7'd0};
    rounded = e4m3_round(bf16_to_real_exact({1'b0, x[14:0]}) * fp32_to_real({1'b0, recip[30:0]}),
                         tie);
    if (tie) tally.ties++;
    if (rounded > 448.0) begin
      tally.saturations++;
      return {sign, 7'h7E};
    end
    if (rounded != 0.0 && rounded < fp_pow2(-6)) tally.subnormals++;
    return {sign, e4m3_code(rounded)};
  endfunction

  // Fills the append bytes and addresses of e for the page at addr
  local function void append_data(aw_expect e, bit [47:0] addr, bit [31:0] kscale,
                                  bit [31:0] vscale);
    int unsigned slot;
    bit [31:0] krecip;
    bit [31:0] vrecip;
    bit [15:0] element;
    slot = (walk_job.len - 1) % AW_PAGE_TOKENS;
    e.append_k.delete();
    e.append_v.delete();
    e.saturations = 0;
    e.tally       = '{default: 0};
    if (walk_cfg.eight_bit()) begin
      e.append_k_addr = addr + 48'(AW_HEAD_DIM * slot);
      e.append_v_addr = addr + 48'(AW_HALF_BEATS_I8 * AW_BEAT_BYTES + AW_HEAD_DIM * slot);
      krecip = scale_reciprocal(kscale);
      vrecip = scale_reciprocal(vscale);
      for (int half = 0; half < 2; half++) begin
        for (int d = 0; d < AW_HEAD_DIM; d++) begin
          bit [7:0] code;
          element = walk_mem.read16(walk_job.apaddr[47:0] + 48'(256 * half + 2 * d));
          if (walk_cfg.variant == AW_VARIANT_F8) begin
            code = quantize_e4m3(element, half ? vrecip : krecip, half ? vscale[31] : kscale[31],
                                 e.tally);
          end else begin
            code = quantize(element, half ? vrecip : krecip, e.tally.saturations);
          end
          if (half) e.append_v.push_back(code);
          else e.append_k.push_back(code);
        end
      end
      e.saturations = e.tally.saturations;
    end else begin
      e.append_k_addr = addr + 48'(2 * AW_HEAD_DIM * slot);
      e.append_v_addr = addr + 48'(AW_HALF_BEATS_B16 * AW_BEAT_BYTES + 2 * AW_HEAD_DIM * slot);
      for (int b = 0; b < 256; b++) begin
        e.append_k.push_back(walk_mem.read8(walk_job.apaddr[47:0] + 48'(b)));
      end
      for (int b = 0; b < 256; b++) begin
        e.append_v.push_back(walk_mem.read8(walk_job.apaddr[47:0] + 48'(256 + b)));
      end
    end
    e.append_k_old.delete();
    e.append_v_old.delete();
    foreach (e.append_k[b]) e.append_k_old.push_back(walk_mem.read8(e.append_k_addr + 48'(b)));
    foreach (e.append_v[b]) e.append_v_old.push_back(walk_mem.read8(e.append_v_addr + 48'(b)));
  endfunction

  local function bit append_write(aw_expect e);
    return write_lines(e.append_k_addr, e.append_k.size()) |
        write_lines(e.append_v_addr, e.append_v.size());
  endfunction

  local function int unsigned kv_lines();
    return walk_cfg.eight_bit() ? 2 * AW_HALF_BEATS_I8 : 2 * AW_HALF_BEATS_B16;
  endfunction

  // ---- Results in FP64 ----
  // Key and value of token t of visited page i, with the appended token in
  // its slot when overlay is set. Its NaN elements are left in token_nan_k
  // and token_nan_v for the caller to note.
  local function void load_token(aw_expect e, int i, int t, bit overlay, output real key[128],
                                 output real value[128]);
    token_nan_k = 1'b0;
    foreach (token_nan_v[d]) token_nan_v[d] = 1'b0;
    if (walk_cfg.eight_bit()) begin
      for (int d = 0; d < 128; d++) begin
        bit [7:0] k8;
        bit [7:0] v8;
        if (overlay) begin
          k8 = e.append_k[d];
          v8 = e.append_v[d];
        end else begin
          k8 = walk_mem.read8(page_addr[i] + 48'(128 * t + d));
          v8 = walk_mem.read8(page_addr[i] + 48'(8192 + 128 * t + d));
        end
        if (walk_cfg.variant == AW_VARIANT_F8) begin
          if (e4m3_is_nan(k8)) token_nan_k = 1'b1;
          if (e4m3_is_nan(v8)) token_nan_v[d] = 1'b1;
          key[d]   = e4m3_to_real(k8) * page_kscale[i];
          value[d] = e4m3_to_real(v8) * page_vscale[i];
        end else begin
          key[d]   = real'($signed(k8)) * page_kscale[i];
          value[d] = real'($signed(v8)) * page_vscale[i];
        end
      end
    end else begin
      for (int l = 0; l < 4; l++) begin
        bit [511:0] kline;
        bit [511:0] vline;
        if (overlay) begin
          for (int b = 0; b < 64; b++) begin
            kline[8*b+:8] = e.append_k[64*l+b];
            vline[8*b+:8] = e.append_v[64*l+b];
          end
        end else begin
          kline = walk_mem.read_line(page_addr[i] + 48'(256 * t + 64 * l));
          vline = walk_mem.read_line(page_addr[i] + 48'(16384 + 256 * t + 64 * l));
        end
        for (int j = 0; j < 32; j++) begin
          if (bf16_is_nan(kline[16*j+:16])) token_nan_k = 1'b1;
          if (bf16_is_nan(vline[16*j+:16])) token_nan_v[32*l+j] = 1'b1;
          key[32*l+j]   = bf16_value[kline[16*j+:16]];
          value[32*l+j] = bf16_value[vline[16*j+:16]];
        end
      end
    end
  endfunction

  // A token that every row sees
  local function void note_token_nan();
    walk_nan_k |= token_nan_k;
    foreach (walk_nan_v[d]) walk_nan_v[d] |= token_nan_v[d];
  endfunction

  local function real token_score(int r, const ref real key[128]);
    real score;
    score = 0.0;
    for (int d = 0; d < 128; d++) score += walk_q[r][d] * key[d];
    return score * walk_scale;
  endfunction

  // One page on its own, for a physical page that the job visits again
  local function aw_page_sum page_sum(aw_expect e, int i, int unsigned valid);
    aw_page_sum sum;
    real        key  [128];
    real        value[128];
    real        score[16][64];
    sum = new();
    for (int r = 0; r < 16; r++) begin
      sum.peak[r]  = fp_inf(1'b1);
      sum.total[r] = 0.0;
      for (int d = 0; d < 128; d++) sum.acc[r][d] = 0.0;
    end
    for (int t = 0; t < valid; t++) begin
      load_token(e, i, t, 1'b0, key, value);
      note_token_nan();
      for (int r = 0; r < 16; r++) begin
        score[r][t] = token_score(r, key);
        if (score[r][t] > sum.peak[r]) sum.peak[r] = score[r][t];
      end
    end
    for (int t = 0; t < valid; t++) begin
      load_token(e, i, t, 1'b0, key, value);
      for (int r = 0; r < 16; r++) begin
        real weight;
        weight = $exp(score[r][t] - sum.peak[r]);
        sum.total[r] += weight;
        for (int d = 0; d < 128; d++) sum.acc[r][d] += weight * value[d];
      end
    end
    return sum;
  endfunction

  // Rows that see token t of visited page i. Every row sees every valid
  // token of a job without TREE and of a page without a block token.
  function bit [15:0] seen_rows(aw_expect e, int i, int t);
    bit [15:0] seen;
    int        node;
    if (!e.tree || (!e.block_only[i] && e.j0[i] == AW_J0_NONE)) return '1;
    node = t + e.j0[i];
    for (int r = 0; r < 16; r++) seen[r] = node >= 0 ? e.rows[r][node] : !e.block_only[i];
    return seen;
  endfunction

  local function void compute(aw_expect e);
    real         key           [128];
    real         value         [128];
    real         running_max   [ 16];
    real         row_sum       [ 16];
    real         acc           [ 16] [128];
    real         magnitude     [ 16] [128];
    bit          row_nan_k     [ 16];
    bit          row_nan_v     [ 16] [128];
    aw_page_sum  repeats       [bit [182:0]];
    int unsigned qp;
    int unsigned slot;
    qp         = walk_job.query_page();
    slot       = (walk_job.len - 1) % AW_PAGE_TOKENS;
    walk_scale = fp32_to_real(walk_job.scale);
    e.tokens   = 0;
    walk_nan_k = 1'b0;
    foreach (walk_nan_v[d]) walk_nan_v[d] = 1'b0;
    row_nan_k = '{default: 1'b0};
    row_nan_v = '{default: '{default: 1'b0}};
    e.row_out_of_range = '{default: 1'b0};

    for (int r = 0; r < 16; r++) begin
      for (int l = 0; l < 4; l++) begin
        bit [511:0] line;
        line = walk_mem.read_line(walk_job.qaddr[47:0] + 48'(256 * r + 64 * l));
        for (int j = 0; j < 32; j++) walk_q[r][32*l+j] = bf16_value[line[16*j+:16]];
      end
      running_max[r]  = fp_inf(1'b1);
      row_sum[r]      = 0.0;
      e.row_tokens[r] = 0;
      for (int d = 0; d < 128; d++) acc[r][d] = 0.0;
      for (int d = 0; d < 128; d++) magnitude[r][d] = 0.0;
    end
    e.weighted_bound = weighted_bound && !e.tree;

    foreach (e.visited[i]) begin
      int unsigned valid;
      bit          tail_append;
      bit          per_row;
      bit [182:0]  key_of_page;
      valid       = e.visited[i] == qp ? walk_job.len - AW_PAGE_TOKENS * qp : AW_PAGE_TOKENS;
      tail_append = walk_job.append && e.visited[i] == qp;
      per_row     = e.tree && (e.block_only[i] || e.j0[i] != AW_J0_NONE);
      key_of_page = {
        page_addr[i], 7'(valid), $realtobits(page_kscale[i]), $realtobits(page_vscale[i])
      };

      // A physical page seen before with the same scales is summed once on its
      // own, then merged. Pages with per-row visibility, and every page
      // when the weighted V magnitudes are needed, are summed token by token.
      if (!tail_append && !per_row && !weighted_bound && repeats.exists(key_of_page)) begin
        aw_page_sum sum;
        if (repeats[key_of_page] == null) repeats[key_of_page] = page_sum(e, i, valid);
        sum = repeats[key_of_page];
        for (int r = 0; r < 16; r++) begin
          real peak;
          real old_part;
          real new_part;
          peak     = sum.peak[r] > running_max[r] ? sum.peak[r] : running_max[r];
          old_part = row_sum[r] == 0.0 ? 0.0 : $exp(running_max[r] - peak);
          new_part = sum.total[r] == 0.0 ? 0.0 : $exp(sum.peak[r] - peak);
          row_sum[r] = row_sum[r] * old_part + sum.total[r] * new_part;
          for (int d = 0; d < 128; d++) acc[r][d] = acc[r][d] * old_part + sum.acc[r][d] * new_part;
          running_max[r] = peak;
          e.row_tokens[r] += valid;
          if (!page_scale_ok[i]) e.row_out_of_range[r] = 1'b1;
        end
        e.tokens += valid;
        continue;
      end
      if (!tail_append && !per_row) repeats[key_of_page] = null;

      for (int t = 0; t < valid; t++) begin
        bit [15:0] seen;
        load_token(e, i, t, tail_append && t == slot, key, value);
        seen = seen_rows(e, i, t);
        if (seen == '1) begin
          note_token_nan();
        end else begin
          for (int r = 0; r < 16; r++) begin
            if (!seen[r]) continue;
            row_nan_k[r] |= token_nan_k;
            for (int d = 0; d < 128; d++) row_nan_v[r][d] |= token_nan_v[d];
          end
        end

        // Online softmax, exact enough in FP64. A hidden token adds nothing
        // to its row.
        for (int r = 0; r < 16; r++) begin
          real score;
          real weight;
          if (!seen[r]) continue;
          score = token_score(r, key);
          if (score > running_max[r]) begin
            real alpha;
            alpha = row_sum[r] == 0.0 ? 0.0 : $exp(running_max[r] - score);
            row_sum[r] *= alpha;
            for (int d = 0; d < 128; d++) acc[r][d] *= alpha;
            if (weighted_bound) for (int d = 0; d < 128; d++) magnitude[r][d] *= alpha;
            running_max[r] = score;
          end
          weight = $exp(score - running_max[r]);
          row_sum[r] += weight;
          for (int d = 0; d < 128; d++) acc[r][d] += weight * value[d];
          if (weighted_bound)
            for (int d = 0; d < 128; d++)
              magnitude[r][d] += weight * (value[d] < 0.0 ? -value[d] : value[d]);
          e.row_tokens[r]++;
          if (!page_scale_ok[i]) e.row_out_of_range[r] = 1'b1;
        end
        e.tokens++;
      end
    end

    for (int r = 0; r < 16; r++) begin
      if (e.row_tokens[r] == 0) begin
        // A row that sees no token writes +0 and negative infinity
        e.row_empty[r] = 1'b1;
        for (int d = 0; d < 128; d++) e.result[r][d] = 0.0;
        e.lse[r] = fp_inf(1'b1);
        continue;
      end
      for (int d = 0; d < 128; d++) e.result[r][d] = acc[r][d] / row_sum[r];
      if (weighted_bound)
        for (int d = 0; d < 128; d++) e.magnitude[r][d] = magnitude[r][d] / row_sum[r];
      e.lse[r] = running_max[r] + $ln(row_sum[r]);
    end
    // A tree row leaves the range of the bound only through the scales of
    // the pages on which it sees a token
    if (e.tree) begin
      e.scale_out_of_range = 1'b0;
      for (int r = 0; r < 16; r++) begin
        e.row_nan_k[r] = walk_nan_k || row_nan_k[r];
        for (int d = 0; d < 128; d++) e.row_nan_v[r][d] = walk_nan_v[d] || row_nan_v[r][d];
      end
    end else begin
      e.nan_k = walk_nan_k;
      e.nan_v = walk_nan_v;
    end
  endfunction

  // ---- Record ----
  static function bit [127:0] make_record(bit [31:0] tag, bit [1:0] status, bit ring_urgent,
                                          bit [15:0] ring_index, int unsigned pages,
                                          int unsigned saturations);
    bit [127:0] record;
    record                                   = '0;
    record[AW_REC_TAG_LSB+:32]               = tag;
    record[AW_REC_STATUS_LSB+:AW_STATUS_W]   = status;
    record[AW_REC_RING_BIT]                  = ring_urgent;
    record[AW_REC_INDEX_LSB+:AW_REC_INDEX_W] = ring_index;
    record[AW_REC_PAGES_LSB+:AW_REC_PAGES_W] = 16'(pages);
    record[AW_REC_SAT_LSB+:AW_REC_SAT_W]     = 16'(saturations);
    return record;
  endfunction
endclass
