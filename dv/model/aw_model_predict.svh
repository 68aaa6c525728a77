// ============================================================================
// aw_model_predict.svh : Visited pages, statuses, appends and records
// ============================================================================

// ---- Visited pages ----
// Pages that rules 1 to 4 of the mask select, from 0 to the query page
function void aw_model::selected_pages(aw_job job, aw_maskd mask, ref bit hit[]);
  int unsigned qp;
  qp  = job.query_page();
  hit = new[qp + 1];

  // Window
  if (mask.win_en) begin
    for (int unsigned p = qp >= 32'(mask.w) ? qp - 32'(mask.w) : 0; p <= qp; p++) hit[p] = 1'b1;
  end

  // Dilated pages
  for (int unsigned k = 1; k <= mask.n; k++) if (k * mask.d <= qp) hit[qp-k*mask.d] = 1'b1;

  // Global pages
  for (int g = 0; g < mask.g && g < AW_MH_GLOBALS; g++) begin
    if (32'(mask.globals[g]) <= qp) hit[mask.globals[g]] = 1'b1;
  end

  // Bitmap
  if (mask.bitmap) begin
    int unsigned k;
    k = 0;
    for (int unsigned i = 0; i <= qp / AW_PAGE_TOKENS; i++) begin
      if (mask.summary[i]) begin
        bit [63:0] leaf;
        leaf = k < mask.leaves.size() ? mask.leaves[k] : '0;
        for (int unsigned j = 0; j < 64; j++) begin
          if (leaf[j] && AW_PAGE_TOKENS * i + j <= qp) hit[AW_PAGE_TOKENS*i+j] = 1'b1;
        end
        k++;
      end
    end
  end
endfunction

function bit aw_model::page_selected(aw_job job, aw_maskd mask, int unsigned page);
  bit hit[];
  if (job.len == 0 || page > job.query_page()) return 1'b0;
  selected_pages(job, mask, hit);
  return hit[page];
endfunction

// A tree job also visits the pages of its block: the query page, and the
// page below it when the block starts there
function void aw_model::visited_pages(aw_job job, aw_maskd mask, ref int unsigned pages[$]);
  bit          hit[];
  int unsigned qp;
  pages.delete();
  if (job.len == 0) return;
  qp = job.query_page();
  selected_pages(job, mask, hit);
  if (job.tree || job.rsvd[1]) begin
    hit[qp] = 1'b1;
    if (qp > 0 && job.len < AW_PAGE_TOKENS * qp + 32'(mask.t)) hit[qp-1] = 1'b1;
  end
  for (int unsigned p = 0; p <= qp; p++) if (hit[p]) pages.push_back(p);
endfunction

// ---- Tree block ----
// Node number of token 0 of a page, 64p - (LEN - T), on a page that holds a
// block token, and AW_J0_NONE on any other page and in a job without TREE
function int aw_model::tree_j0(aw_job job, aw_maskd mask, int unsigned page);
  longint j0;
  if (!(job.tree || job.rsvd[1]) || job.len == 0) return AW_J0_NONE;
  j0 = longint'(AW_PAGE_TOKENS) * longint'(page) - (longint'(job.len) - longint'(mask.t));
  if (j0 <= longint'(AW_J0_NONE) || j0 >= longint'(mask.t)) return AW_J0_NONE;
  return int'(j0);
endfunction

// Visited pages with their token fields
function void aw_model::tree_pages(aw_job job, aw_maskd mask, ref int unsigned pages[$],
                                   ref bit block_only[$], ref int j0[$]);
  bit hit[];
  visited_pages(job, mask, pages);
  block_only.delete();
  j0.delete();
  if (job.len > 0) selected_pages(job, mask, hit);
  foreach (pages[i]) begin
    block_only.push_back((job.tree || job.rsvd[1]) && !hit[pages[i]]);
    j0.push_back(tree_j0(job, mask, pages[i]));
  end
endfunction

// Visibility vector of token t of a visited page, bit r for row r. Tokens at
// or past the valid count are seen by no row.
function bit [15:0] aw_model::token_rows(aw_job job, aw_maskd mask, int unsigned page,
                                         bit block_only, int t);
  int unsigned        qp;
  int unsigned        valid;
  int                 j0;
  bit          [15:0] seen;
  if (job.len == 0) return '0;
  qp    = job.query_page();
  valid = page == qp ? job.len - AW_PAGE_TOKENS * qp : AW_PAGE_TOKENS;
  if (t < 0 || t >= int'(valid)) return '0;
  j0 = tree_j0(job, mask, page);
  if (t + j0 < 0) return block_only ? '0 : '1;
  for (int r = 0; r < AW_ROWS; r++) seen[r] = mask.rows[r][t+j0];
  return seen;
endfunction

// ---- Prediction ----
function aw_expect aw_model::predict(aw_mem mem, aw_cfg cfg, aw_job job, bit desc_read_err,
                                     bit ring_urgent, bit [15:0] ring_index);
  aw_expect           e;
  aw_maskd            mask;
  bit          [ 1:0] status;
  int unsigned        pages;
  int unsigned        qp;
  int unsigned        tail_saturations;
  bit                 done;
  bit                 kv_fail_below_tail;
  bit                 tail_known;
  bit          [47:0] addr;
  bit          [31:0] kscale;
  bit          [31:0] vscale;

  // A copy with KIND and TREE taken from the packed bits
  job             = job.copy();
  e               = new();
  e.job           = job.copy();
  e.desc_read_err = desc_read_err;
  e.ring_urgent   = ring_urgent;
  e.ring_index    = ring_index;
  touched.delete();
  written.delete();
  walk_mem = mem;
  walk_cfg = cfg;
  walk_job = job;
  page_addr.delete();
  page_kscale.delete();
  page_vscale.delete();
  page_scale_ok.delete();
  status             = AW_ST_OK;
  pages              = 0;
  done               = 1'b0;
  kv_fail_below_tail = 1'b0;
  tail_saturations   = 0;
  qp                 = job.query_page();

  // Descriptor read and check
  if (desc_read_err) begin
    e.fail_op = AW_OP_DESC_READ;
    e.status = AW_ST_BUSERR;
    e.record = make_record(32'd0, AW_ST_BUSERR, ring_urgent, ring_index, 0, 0);
    return e;
  end
  if (job.is_merge()) begin
    predict_merge(e);
    return e;
  end
  if (desc_bad(cfg, job)) begin
    status       = AW_ST_BADDESC;
    done         = 1'b1;
    e.fail_op    = AW_OP_DESC_CHECK;
    e.desc_check = desc_failed_check(cfg, job);
  end
  e.out_addr = job.outaddr[47:0];
  for (int i = 0; i < AW_OUT_BEATS; i++) e.out_old[i] = mem.read_line(e.out_addr + 48'(64 * i));

  // Mask header, check and leaf lines. The header read of a tree job holds
  // line 1 with the row words, and its leaf words start one line higher.
  e.tree = job.tree;
  if (!done && job.len > 0) begin
    // Every line of the start read is listed for dumps, though only the
    // header and the needed leaf lines decide the status.
    if (collect) void'(read_lines(job.maskaddr[47:0], mask_read_lines(job)));
    if (read_lines(job.maskaddr[47:0], mask_header_lines(job))) begin
      status    = AW_ST_BUSERR;
      done      = 1'b1;
      e.fail_op = AW_OP_MASK_READ;
    end else begin
      mask = new();
      mask.load(mem, job.maskaddr[47:0], job.tree);
      if (job.tree) begin
        e.tree_t = mask.t;
        e.rows   = mask.rows;
      end
      if (mask.bad(job.tree, job.len)) begin
        status       = AW_ST_BADDESC;
        done         = 1'b1;
        e.fail_op    = AW_OP_MASK_CHECK;
        e.mask_check = mask.failed_check(job.tree, job.len);
      end else begin
        tree_pages(job, mask, e.visited, e.block_only, e.j0);
        if (mask.bitmap) begin
          int unsigned        leaves;
          bit          [47:0] leaf_addr;
          leaves    = mask.leaf_index(qp / AW_PAGE_TOKENS + 1);
          leaf_addr = job.maskaddr[47:0] + 48'(AW_BEAT_BYTES * mask_leaf_line(job));
          // A leaf line fails the job only when it holds a needed leaf word
          if (leaves > 0 && read_lines(leaf_addr, (leaves - 1) / AW_MH_LEAVES_PER_BEAT + 1)) begin
            status    = AW_ST_BUSERR;
            done      = 1'b1;
            e.fail_op = AW_OP_LEAF_READ;
          end
        end
      end
    end
  end

  // Append source and Q
  if (!done && job.append && read_lines(job.apaddr[47:0], AW_APSRC_BEATS)) begin
    status    = AW_ST_BUSERR;
    done      = 1'b1;
    e.fail_op = AW_OP_APPEND_SRC;
  end
  if (!done && (job.len > 0 || len_zero_reads_q) && read_lines(job.qaddr[47:0], 64)) begin
    status    = AW_ST_BUSERR;
    done      = 1'b1;
    e.fail_op = AW_OP_Q_READ;
  end

  // Visited pages in ascending order
  if (!done) begin
    foreach (e.visited[i]) begin
      bit [1:0] step;
      bit       in_range;
      step = translate(e.visited[i], addr, kscale, vscale);
      page_addr.push_back(addr);
      page_kscale.push_back(scale_value(kscale));
      page_vscale.push_back(scale_value(vscale));
      in_range = scale_in_range(kscale) && scale_in_range(vscale);
      page_scale_ok.push_back(!walk_cfg.eight_bit() || in_range);
      if (!page_scale_ok[$]) e.scale_out_of_range = 1'b1;
      if (step != AW_ST_OK) begin
        status    = step;
        pages     = i;
        done      = 1'b1;
        e.fail_op = translate_op(step, e.visited[i]);
        break;
      end
      if (job.append && e.visited[i] == qp) begin
        append_data(e, addr, kscale, vscale);
        tail_saturations = e.saturations;
        if (append_write(e)) begin
          status                 = AW_ST_BUSERR;
          pages                  = i;
          done                   = 1'b1;
          e.fail_op              = AW_OP_APPEND_WRITE;
          e.saturations_optional = cfg.eight_bit();
          break;
        end
        e.append_written = 1'b1;
      end
      if (read_lines(addr, kv_lines())) begin
        e.fail_op          = AW_OP_KV_READ;
        status             = AW_ST_BUSERR;
        pages              = i;
        done               = 1'b1;
        kv_fail_below_tail = job.append && e.visited[i] < qp;
        break;
      end
    end
  end

  // Append into a query page that the mask skips
  if (!done && job.append && (e.visited.size() == 0 || e.visited[$] != qp)) begin
    bit [1:0] step;
    step = translate(qp, addr, kscale, vscale);
    if (step != AW_ST_OK) begin
      status    = step;
      pages     = e.visited.size();
      done      = 1'b1;
      e.fail_op = translate_op(step, qp);
    end else begin
      append_data(e, addr, kscale, vscale);
      tail_saturations = e.saturations;
      if (append_write(e)) begin
        e.fail_op              = AW_OP_APPEND_WRITE;
        status                 = AW_ST_BUSERR;
        pages                  = e.visited.size();
        done                   = 1'b1;
        e.saturations_optional = cfg.eight_bit();
      end else begin
        e.append_written = 1'b1;
      end
    end
  end

  // Results
  if (!done) begin
    pages = e.visited.size();
    if (write_lines(e.out_addr, AW_OUT_BEATS * AW_BEAT_BYTES)) begin
      status    = AW_ST_BUSERR;
      e.fail_op = AW_OP_RESULT_WRITE;
    end else if (e.visited.size() == 0) begin
      e.zero_results = 1'b1;
    end else begin
      e.writes_results = 1'b1;
      compute(e);
    end
  end

  // An append that the failed KV read of a lower page may not have stopped.
  // It needs every later translation up to the query page and its writes.
  if (kv_fail_below_tail) begin
    bit reachable;
    reachable = 1'b1;
    for (int i = pages + 1; i < e.visited.size(); i++) begin
      if (translate(e.visited[i], addr, kscale, vscale) != AW_ST_OK) begin
        reachable = 1'b0;
        break;
      end
    end
    if (reachable && e.visited[$] != qp && translate(qp, addr, kscale, vscale) != AW_ST_OK) begin
      reachable = 1'b0;
    end
    if (reachable) begin
      append_data(e, addr, kscale, vscale);
      if (!append_write(e)) begin
        e.append_optional      = 1'b1;
        e.saturations_optional = cfg.eight_bit();
        tail_saturations       = e.saturations;
      end
    end
  end

  // Untouched append slot of a job that stopped before its append. A
  // descriptor that fails its check names no slot to watch, because its slot
  // address can land on a page of another sequence (HEAD at or above
  // KV_HEADS, for example).
  if (job.append && !desc_bad(cfg, job) && !e.append_written && !e.append_optional) begin
    bit save_collect;
    save_collect = collect;
    collect      = 1'b0;
    if (translate(qp, addr, kscale, vscale) == AW_ST_OK) begin
      append_data(e, addr, kscale, vscale);
      e.append_unchanged = !range_wr_err(e.append_k_addr, e.append_k.size()) &&
          !range_wr_err(e.append_v_addr, e.append_v.size());
    end
    collect = save_collect;
  end

  // Record
  e.status = status;
  e.pages = pages;
  e.saturations = e.append_written || e.append_optional || e.saturations_optional ? tail_saturations : 0;
  e.out_unchanged = done && !addr_bad(job.outaddr, 6);
  e.record = make_record(job.tag, status, ring_urgent, ring_index, pages, e.saturations);
  return e;
endfunction
