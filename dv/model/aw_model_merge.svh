// ============================================================================
// aw_model_merge.svh : Merge jobs and the whole-context bound
// ============================================================================

// ---- Prediction ----
function void aw_model::predict_merge(aw_expect e);
  bit [ 1:0] status;
  int        pages;
  bit        done;
  int        count;
  aw_burst_t partial_reads[$];

  e.merge    = 1'b1;
  status     = AW_ST_OK;
  pages      = 0;
  done       = 1'b0;
  count      = int'(walk_job.len);
  e.out_addr = walk_job.outaddr[47:0];
  for (int i = 0; i < AW_OUT_BEATS; i++) begin
    e.out_old[i] = walk_mem.read_line(e.out_addr + 48'(64 * i));
  end

  // Descriptor check
  if (desc_bad(walk_cfg, walk_job)) begin
    status       = AW_ST_BADDESC;
    done         = 1'b1;
    e.fail_op    = AW_OP_DESC_CHECK;
    e.desc_check = desc_failed_check(walk_cfg, walk_job);
  end

  // Partial list, read whole and then checked
  if (!done) begin
    int lines;
    lines = (count + AW_MERGE_LINE_ENTRIES - 1) / AW_MERGE_LINE_ENTRIES;
    merge_list_bursts(walk_job, e.reads);
    if (read_lines(walk_job.qaddr[47:0], lines)) begin
      status    = AW_ST_BUSERR;
      done      = 1'b1;
      e.fail_op = AW_OP_LIST_READ;
    end else begin
      for (int i = 0; i < count; i++) begin
        bit [63:0] entry;
        entry = walk_mem.read64(walk_job.qaddr[47:0] + 48'(AW_LIST_ENTRY_BYTES * i));
        e.partials.push_back(entry[47:0]);
        if (e.partial_check < 0 && addr_bad(entry, 6)) e.partial_check = i;
      end
      if (e.partial_check >= 0) begin
        status    = AW_ST_BADDESC;
        done      = 1'b1;
        e.fail_op = AW_OP_LIST_CHECK;
      end
    end
  end

  // Partials in list order
  if (!done) begin
    foreach (e.partials[p]) begin
      bit lse_err;
      bit result_err;
      bit failed;
      partial_reads.delete();
      merge_partial_bursts(e.partials[p], p, 1'b1, partial_reads);
      lse_err    = read_lines(e.partials[p] + 48'(AW_PART_LSE_OFFSET), 1);
      result_err = !lse_err && read_lines(e.partials[p], AW_PART_RESULT_BEATS);
      if (!lse_err && !result_err) begin
        foreach (partial_reads[b]) e.reads.push_back(partial_reads[b]);
        continue;
      end

      // A partial's reads are issued in order, so the failing partial needs
      // every burst up to its first failing one, and the rest are optional
      status         = AW_ST_BUSERR;
      pages          = p;
      done           = 1'b1;
      e.fail_op      = lse_err ? AW_OP_LSE_READ : AW_OP_PARTIAL_READ;
      e.fail_partial = p;
      failed         = 1'b0;
      foreach (partial_reads[b]) begin
        partial_reads[b].need = !failed;
        for (int i = 0; i < partial_reads[b].beats; i++) begin
          if (walk_mem.line_rd_err(partial_reads[b].addr + 48'(AW_BEAT_BYTES * i))) failed = 1'b1;
        end
        e.reads.push_back(partial_reads[b]);
      end

      // Up to three later partials can hold the other buffers
      for (int later = p + 1; later < count && later < p + AW_MERGE_BUFS; later++) begin
        merge_partial_bursts(e.partials[later], later, 1'b0, e.reads);
      end
      break;
    end
  end

  // Results
  if (!done) begin
    pages = count;
    if (write_lines(e.out_addr, AW_OUT_BEATS * AW_BEAT_BYTES)) begin
      status    = AW_ST_BUSERR;
      e.fail_op = AW_OP_RESULT_WRITE;
    end else begin
      e.writes_results = 1'b1;
      merge_compute(e);
    end
  end

  e.status        = status;
  e.pages         = pages;
  e.saturations   = 0;
  e.out_unchanged = done && !addr_bad(walk_job.outaddr, 6);
  e.record = make_record(walk_job.tag, status, e.ring_urgent, e.ring_index, pages, 0);
endfunction

// ---- FP64 merge ----
// Each row is merged online in natural-log units. A partial counts by the
// FP32 product y = L x log2(e), so a finite L whose product overflows
// counts as that infinity. NaN and infinite elements follow the FP32 steps
// instead: a weight or a later alpha of +0 (exp2 of an FP32 difference below
// -126) turns an infinity into NaN, and so does the other infinity.
function void aw_model::merge_compute(aw_expect e);
  localparam bit [31:0] LOG2E = 32'h3FB8_AA3B;
  real fp32_min;
  real fp32_max;
  fp32_min             = fp_pow2(-126);
  fp32_max             = fp32_to_real(32'h7F7F_FFFF);
  e.merge_out_of_range = 1'b0;

  for (int r = 0; r < AW_ROWS; r++) begin
    real       peak;
    real       total;
    real       top;
    real       largest;
    real       acc         [128];
    bit        nan_state   [128];
    bit  [1:0] inf_state   [128];
    peak    = fp_inf(1'b1);
    top     = fp_inf(1'b1);
    largest = fp_inf(1'b1);
    total   = 0.0;
    for (int d = 0; d < 128; d++) begin
      acc[d]       = 0.0;
      nan_state[d] = 1'b0;
      inf_state[d] = 2'd0;
    end
    e.row_nan[r]          = 1'b0;
    e.row_out_of_range[r] = 1'b0;
    foreach (e.partials[p]) begin
      real lse;
      lse = partial_lse(walk_mem, e.partials[p], r);
      if (!fp_is_nan(lse) && !fp_is_inf(lse) && lse > largest) largest = lse;
    end

    foreach (e.partials[p]) begin
      bit  [31:0] y;
      real        lse;
      real        y_value;
      real        new_top;
      real        weight;
      bit         alpha_zero;
      bit         weight_zero;
      bit         finite;
      lse    = partial_lse(walk_mem, e.partials[p], r);
      y      = real_to_fp32(lse * fp32_to_real(LOG2E));
      finite = !fp_is_nan(lse) && !fp_is_inf(lse);

      // Classification of y. Every L but a finite one within 87 of the row's
      // largest, or negative infinity, leaves the range of the bound.
      if (!finite && !(fp_is_inf(lse) && lse < 0.0) || finite && largest - lse > 87.0) begin
        e.row_out_of_range[r] = 1'b1;
      end
      if (finite && y[30:23] == 8'hFF) e.row_out_of_range[r] = 1'b1;
      if (y[30:23] == 8'hFF && (y[22:0] != 0 || !y[31])) begin
        e.row_nan[r] = 1'b1;
        continue;
      end
      if (y == AW_FP_NEG_INF) continue;

      // FP32 weights that exp2 gives as +0
      y_value     = fp_decode(y, 23, 8, 1'b1);
      new_top     = y_value > top ? y_value : top;
      alpha_zero  = new_top != top && fp_decode(real_to_fp32(top - new_top), 23, 8, 1'b1) < -126.0;
      weight_zero = fp_decode(real_to_fp32(y_value - new_top), 23, 8, 1'b1) < -126.0;
      top         = new_top;
      for (int d = 0; d < 128; d++) begin
        if (alpha_zero && inf_state[d] != 0) begin
          nan_state[d] = 1'b1;
          inf_state[d] = 2'd0;
        end
      end

      // FP64 step, with the FP32 range of every nonzero product, A and l
      if (lse > peak) begin
        real alpha;
        alpha = total == 0.0 ? 0.0 : $exp(peak - lse);
        total *= alpha;
        for (int d = 0; d < 128; d++) begin
          acc[d] *= alpha;
          if (acc[d] != 0.0 && acc[d] < fp32_min && acc[d] > -fp32_min) begin
            e.row_out_of_range[r] = 1'b1;
          end
        end
        peak = lse;
      end
      weight = $exp(lse - peak);
      total += weight;
      if (weight < fp32_min || total > fp32_max) e.row_out_of_range[r] = 1'b1;
      for (int l = 0; l < 4; l++) begin
        bit [511:0] line;
        line = walk_mem.read_line(e.partials[p] + 48'(AW_OUT_ROW_BYTES * r + 64 * l));
        for (int j = 0; j < 32; j++) begin
          bit  [15:0] element;
          real        product;
          int         d;
          d       = 32 * l + j;
          element = line[16*j+:16];
          if (element[14:7] == 8'hFF) begin
            bit [1:0] other_sign;
            other_sign           = element[15] ? 2'd1 : 2'd2;
            e.row_out_of_range[r] = 1'b1;
            if (bf16_is_nan(element) || weight_zero || inf_state[d] == other_sign) begin
              nan_state[d] = 1'b1;
              inf_state[d] = 2'd0;
            end else if (!nan_state[d]) begin
              inf_state[d] = element[15] ? 2'd2 : 2'd1;
            end
            continue;
          end
          product = weight * bf16_value[element];
          acc[d] += product;
          if (product != 0.0 && (product < 0.0 ? -product : product) < fp32_min ||
              (acc[d] < 0.0 ? -acc[d] : acc[d]) > fp32_max ||
              acc[d] != 0.0 && (acc[d] < 0.0 ? -acc[d] : acc[d]) < fp32_min) begin
            e.row_out_of_range[r] = 1'b1;
          end
        end
      end
    end

    // Row output by the first special case that applies
    e.row_empty[r] = !e.row_nan[r] && fp_is_inf(peak);
    for (int d = 0; d < 128; d++) begin
      e.result_nan[r][d] = !e.row_nan[r] && nan_state[d];
      e.result_inf[r][d] = e.row_nan[r] ? 2'd0 : inf_state[d];
      if (e.row_nan[r] || nan_state[d]) e.result[r][d] = $bitstoreal(64'h7FF8_0000_0000_0000);
      else if (e.row_empty[r]) e.result[r][d] = 0.0;
      else if (inf_state[d] != 0) e.result[r][d] = fp_inf(inf_state[d] == 2'd2);
      else e.result[r][d] = acc[d] / total;
    end
    e.merge_out_of_range |= e.row_out_of_range[r];
    if (e.row_nan[r]) e.lse[r] = $bitstoreal(64'h7FF8_0000_0000_0000);
    else if (e.row_empty[r]) e.lse[r] = fp_inf(1'b1);
    else e.lse[r] = peak + $ln(total);
  end
endfunction

// Log-sum-exp of row r of the partial at addr, a subnormal read as zero
function real aw_model::partial_lse(aw_mem mem, bit [47:0] addr, int r);
  return fp_decode(mem.read32(addr + 48'(AW_PART_LSE_OFFSET + 4 * r)), 23, 8, 1'b1);
endfunction

// ---- Check of merge rows ----
function void aw_model::check_merge_rows(aw_mem mem, aw_expect e, string name, ref bit pass,
                                         ref string msg, ref real worst_err, ref int notes);
  localparam real ROW_LIMIT = 1.0 / 256.0;
  localparam real LSE_REL_LIMIT = 1.0 / 4096.0;
  localparam real LSE_ABS_LIMIT = 1.0 / 256.0;
  localparam bit [15:0] NAN_RESULT = 16'h7FC0;
  localparam bit [31:0] NAN_LSE = 32'h7FC0_0000;
  for (int r = 0; r < AW_ROWS; r++) begin
    bit  [31:0] lse_bits;
    real        lse;
    real        diff;
    real        norm;
    real        err;
    real        tolerance;
    int         wrong;
    bit         bad_value;
    lse_bits  = mem.read32(e.out_addr + 48'(AW_OUT_LSE_OFFSET + 4 * r));
    wrong     = 0;
    bad_value = 1'b0;
    diff      = 0.0;
    norm      = 0.0;

    // Rows marked NaN and rows without a finite log-sum-exp are exact
    if (e.row_nan[r] || e.row_empty[r]) begin
      for (int d = 0; d < AW_HEAD_DIM; d++) begin
        if (mem.read16(e.out_addr + 48'(AW_OUT_ROW_BYTES * r + 2 * d)) !=
            (e.row_nan[r] ? NAN_RESULT : 16'h0000)) wrong++;
      end
      if (lse_bits != (e.row_nan[r] ? NAN_LSE : AW_FP_NEG_INF)) wrong++;
      if (wrong != 0) begin
        pass = 1'b0;
        if (notes++ < 8) begin
          msg = {
            msg,
            $sformatf(
                "%s: row %0d is %s, yet %0d results and log-sum-exp differ (lse %08h)\n",
                name,
                r,
                e.row_nan[r] ? "marked NaN" : "without a finite log-sum-exp",
                wrong,
                lse_bits
            )
          };
        end
      end
      continue;
    end

    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      bit  [15:0] element;
      real        got;
      real        want;
      element = mem.read16(e.out_addr + 48'(AW_OUT_ROW_BYTES * r + 2 * d));
      if (e.result_nan[r][d]) begin
        if (element != NAN_RESULT) wrong++;
        continue;
      end
      if (e.result_inf[r][d] != 0) begin
        if (element != (e.result_inf[r][d] == 2'd1 ? 16'h7F80 : 16'hFF80)) wrong++;
        continue;
      end
      if (element[14:7] == 8'hFF) begin
        bad_value = 1'b1;
        continue;
      end
      got  = bf16_to_real_exact(element);
      want = e.result[r][d];
      diff += (got - want) * (got - want);
      norm += want * want;
    end
    // Outside the range of the bound only the exact outcomes are compared
    err = norm == 0.0 ? $sqrt(diff) : $sqrt(diff / norm);
    if (bad_value) err = 1.0e30;
    if (e.row_out_of_range[r]) err = 0.0;
    if (err / ROW_LIMIT > worst_err) worst_err = err / ROW_LIMIT;
    if (err > ROW_LIMIT || wrong != 0) begin
      pass = 1'b0;
      if (notes++ < 8) begin
        if (bad_value) msg = {msg, $sformatf("%s: merge row %0d holds Inf or NaN\n", name, r)};
        else if (wrong != 0)
          msg = {
            msg,
            $sformatf(
                "%s: merge row %0d has %0d results of NaN or infinite elements that differ\n",
                name,
                r,
                wrong
            )
          };
        else
          msg = {
            msg,
            $sformatf("%s: merge row %0d relative L2 err %.3f x 2^-8\n", name, r, err / ROW_LIMIT)
          };
      end
    end

    lse       = fp32_to_real(lse_bits);
    tolerance = e.lse[r] < 0.0 ? -e.lse[r] * LSE_REL_LIMIT : e.lse[r] * LSE_REL_LIMIT;
    if (tolerance < LSE_ABS_LIMIT) tolerance = LSE_ABS_LIMIT;
    if (!e.row_out_of_range[r] && (fp_is_nan(lse) || fp_is_inf(lse) ||
        lse - e.lse[r] > tolerance || e.lse[r] - lse > tolerance)) begin
      pass = 1'b0;
      if (notes++ < 8) begin
        msg = {
          msg,
          $sformatf(
              "%s: merge row %0d log-sum-exp %08h (%g), expected %g\n", name, r, lse_bits, lse,
              e.lse[r]
          )
        };
      end
    end
  end
endfunction

// ---- Bound against whole-context attention ----
// For partials that this block wrote over disjoint page sets of one
// context, row r of the merge may differ from FP64 attention over the whole
// context by 2^-8 ||m|| + sum_e q_e (2^-8 ||o_e|| + (exp(2 eps) - 1) ||O_e||),
// with m the FP64 merge, q_e = exp(lse_e - lse), o_e and lse_e the FP64
// prediction of partial e's job, O_e the partial read from mem, and eps the
// largest max(2^-8, 2^-12 |lse_e|) of the row. A zero o_e counts as norm 1,
// and a partial without tokens (lse_e negative infinity) adds nothing.
function void aw_model::whole_context_bound(aw_mem mem, aw_expect merged, aw_expect parts[$],
                                            aw_expect whole, output real bound[16]);
  for (int r = 0; r < AW_ROWS; r++) begin
    real merge_norm;
    real epsilon;
    real sum;
    merge_norm = 0.0;
    for (int d = 0; d < 128; d++) merge_norm += merged.result[r][d] * merged.result[r][d];
    epsilon = 1.0 / 256.0;
    foreach (parts[p]) begin
      real magnitude;
      if (fp_is_inf(parts[p].lse[r])) continue;
      magnitude = parts[p].lse[r] < 0.0 ? -parts[p].lse[r] : parts[p].lse[r];
      if (magnitude / 4096.0 > epsilon) epsilon = magnitude / 4096.0;
    end
    sum = $sqrt(merge_norm) / 256.0;
    foreach (parts[p]) begin
      real exact_norm;
      real written_norm;
      if (fp_is_inf(parts[p].lse[r]) && parts[p].lse[r] < 0.0) continue;
      exact_norm   = 0.0;
      written_norm = 0.0;
      for (int d = 0; d < 128; d++) begin
        real value;
        value = bf16_value[mem.read16(merged.partials[p] + 48'(AW_OUT_ROW_BYTES * r + 2 * d))];
        exact_norm += parts[p].result[r][d] * parts[p].result[r][d];
        written_norm += value * value;
      end
      exact_norm = exact_norm == 0.0 ? 1.0 : $sqrt(exact_norm);
      sum += $exp(parts[p].lse[r] - whole.lse[r]) *
          (exact_norm / 256.0 + ($exp(2.0 * epsilon) - 1.0) * $sqrt(written_norm));
    end
    bound[r] = sum;
  end
endfunction

// Compares the merged rows at out_addr with the whole context's FP64
// results. worst is the largest row error in units of its bound.
function bit aw_model::check_whole_context(aw_mem mem, bit [47:0] out_addr, aw_expect whole,
                                           real bound[16], output string msg, output real worst);
  bit pass;
  pass  = 1'b1;
  msg   = "";
  worst = 0.0;
  for (int r = 0; r < AW_ROWS; r++) begin
    real diff;
    real ratio;
    bit  bad_value;
    diff      = 0.0;
    bad_value = 1'b0;
    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      bit [15:0] element;
      real       got;
      element = mem.read16(out_addr + 48'(AW_OUT_ROW_BYTES * r + 2 * d));
      if (element[14:7] == 8'hFF) bad_value = 1'b1;
      got = bf16_to_real_exact(element);
      diff += (got - whole.result[r][d]) * (got - whole.result[r][d]);
    end
    diff = $sqrt(diff);
    if (bad_value || fp_is_nan(bound[r])) ratio = 1.0e30;
    else if (bound[r] == 0.0) ratio = diff == 0.0 ? 0.0 : 1.0e30;
    else ratio = diff / bound[r];
    if (ratio > worst) worst = ratio;
    if (ratio > 1.0) begin
      pass = 1'b0;
      msg = {
        msg,
        $sformatf(
            "row %0d L2 err %g against the whole context, bound %g%s\n",
            r,
            diff,
            bound[r],
            bad_value ? " (Inf or NaN result)" : ""
        )
      };
    end
  end
  return pass;
endfunction

// ---- Record write ----
// A failed record write leaves the record's fields as predicted
function void aw_model::note_record_write(aw_mem mem, aw_expect e, bit [47:0] record_addr);
  e.record_addr      = record_addr;
  e.record_write_err = mem.line_wr_err(record_addr);
endfunction
