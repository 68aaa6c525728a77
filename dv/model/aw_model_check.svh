// ============================================================================
// aw_model_check.svh : Comparison of memory with a job prediction
// ============================================================================

function bit aw_model::check(aw_mem mem, aw_cfg cfg, aw_expect e, output string msg,
                             output real worst_err);
  localparam real ROW_LIMIT = 1.0 / 256.0;
  localparam real LSE_REL_LIMIT = 1.0 / 4096.0;
  localparam real LSE_ABS_LIMIT = 1.0 / 256.0;
  localparam bit [15:0] NAN_RESULT = 16'h7FC0;
  localparam bit [31:0] NAN_LSE = 32'h7FC0_0000;
  bit            pass;
  int            notes;
  bit    [127:0] record;
  bit    [127:0] ignore;
  string         name;

  pass = 1'b1;
  msg = "";
  worst_err = 0.0;
  notes = 0;
  name = $sformatf("tag %08h", e.desc_read_err ? 32'd0 : e.job.tag);

  // ---- Record ----
  record = {mem.read64(e.record_addr + 48'd8), mem.read64(e.record_addr)};
  ignore = '0;
  ignore[AW_REC_CYCLES_LSB+:AW_CYCLES_W] = '1;
  if (e.saturations_optional && record[AW_REC_SAT_LSB+:AW_REC_SAT_W] == 0) begin
    ignore[AW_REC_SAT_LSB+:AW_REC_SAT_W] = '1;
  end
  if ((record & ~ignore) != (e.record & ~ignore)) begin
    pass = 1'b0;
    msg = {
      msg,
      $sformatf(
          "%s: record %032h, expected %032h (status %0d, pages %0d)\n",
          name,
          record,
          e.record,
          e.status,
          e.pages
      )
    };
  end
  if (record[AW_REC_CYCLES_LSB+:AW_CYCLES_W] == 0) begin
    pass = 1'b0;
    msg  = {msg, $sformatf("%s: record CYCLES is 0\n", name)};
  end

  // ---- Results with a NaN K element ----
  if (e.writes_results && e.nan_k) begin
    int wrong;
    wrong = 0;
    for (int r = 0; r < AW_ROWS; r++) begin
      for (int d = 0; d < AW_HEAD_DIM; d++) begin
        if (mem.read16(e.out_addr + 48'(AW_OUT_ROW_BYTES * r + 2 * d)) != NAN_RESULT) wrong++;
      end
      if (mem.read32(e.out_addr + 48'(AW_OUT_LSE_OFFSET + 4 * r)) != NAN_LSE) wrong++;
    end
    if (wrong != 0) begin
      pass = 1'b0;
      msg = {
        msg,
        $sformatf(
            "%s: NaN K element, yet %0d results and log-sum-exps are not the canonical NaN\n",
            name,
            wrong
        )
      };
    end
  end

  // ---- Results ----
  // Dimensions with a NaN V element must hold the canonical NaN, and the
  // bound applies over the others. Values are not compared when a used scale
  // lies outside the range of the bound.
  if (e.writes_results && e.merge) check_merge_rows(mem, e, name, pass, msg, worst_err, notes);
  // A tree row that sees no token or a NaN K is exact and checked on its own,
  // and one that sees a page with a scale outside the range is not compared.
  if (e.writes_results && e.tree) check_tree_rows(mem, e, name, pass, msg, notes);
  if (e.writes_results && !e.merge && !e.nan_k && !e.scale_out_of_range && e.weighted_bound)
    check_weighted_rows(mem, e, name, pass, msg, worst_err, notes);
  if (e.writes_results && !e.merge && !e.nan_k && !e.scale_out_of_range && !e.weighted_bound) begin
    for (int r = 0; r < AW_ROWS; r++) begin
      real        diff;
      real        norm;
      real        err;
      real        lse;
      real        tolerance;
      bit         nan;
      int         nan_wrong;
      bit  [31:0] lse_bits;
      diff      = 0.0;
      norm      = 0.0;
      nan       = 1'b0;
      nan_wrong = 0;
      if (e.tree && (e.row_empty[r] || e.row_nan_k[r] || e.row_out_of_range[r])) continue;
      for (int l = 0; l < 4; l++) begin
        bit [511:0] line;
        line = mem.read_line(e.out_addr + 48'(AW_OUT_ROW_BYTES * r + 64 * l));
        for (int j = 0; j < 32; j++) begin
          bit  [15:0] element;
          real        got;
          real        want;
          element = line[16*j+:16];
          if (e.tree ? e.row_nan_v[r][32*l+j] : e.nan_v[32*l+j]) begin
            if (element != NAN_RESULT) nan_wrong++;
            continue;
          end
          if (element[14:7] == 8'hFF) nan = 1'b1;
          got  = bf16_to_real_exact(element);
          want = e.result[r][32*l+j];
          if (!nan) diff += (got - want) * (got - want);
          norm += want * want;
        end
      end
      err = norm == 0.0 ? $sqrt(diff) : $sqrt(diff / norm);
      if (nan) err = 1.0e30;
      if (err > ROW_LIMIT && $test$plusargs("print_failed_rows")) print_row(mem, e, name, r);
      if (err / ROW_LIMIT > worst_err) worst_err = err / ROW_LIMIT;
      if (err > ROW_LIMIT) begin
        pass = 1'b0;
        if (notes++ < 8) begin
          msg = {
            msg,
            nan ? $sformatf(
                "%s: row %0d holds Inf or NaN\n", name, r
            ) : $sformatf(
                "%s: row %0d relative L2 err %.3f x 2^-8\n", name, r, err / ROW_LIMIT
            )
          };
        end
      end
      if (nan_wrong != 0) begin
        pass = 1'b0;
        if (notes++ < 8) begin
          msg = {
            msg,
            $sformatf(
                "%s: row %0d has %0d results of NaN V dimensions that are not 7fc0\n",
                name,
                r,
                nan_wrong
            )
          };
        end
      end

      lse_bits  = mem.read32(e.out_addr + 48'(AW_OUT_LSE_OFFSET + 4 * r));
      lse       = fp32_to_real(lse_bits);
      tolerance = e.lse[r] < 0.0 ? -e.lse[r] * LSE_REL_LIMIT : e.lse[r] * LSE_REL_LIMIT;
      if (tolerance < LSE_ABS_LIMIT) tolerance = LSE_ABS_LIMIT;
      if (fp_is_nan(lse) || lse - e.lse[r] > tolerance || e.lse[r] - lse > tolerance) begin
        pass = 1'b0;
        if (notes++ < 8) begin
          msg = {
            msg,
            $sformatf(
                "%s: row %0d log-sum-exp %08h (%g), expected %g\n", name, r, lse_bits, lse, e.lse[r]
            )
          };
        end
      end
    end
  end

  // ---- Jobs without visited tokens ----
  if (e.zero_results) begin
    for (int i = 0; i < AW_OUT_BEATS; i++) begin
      bit [511:0] line;
      bit [511:0] want;
      line = mem.read_line(e.out_addr + 48'(64 * i));
      want = '0;
      if (i == AW_OUT_BEATS - 1) for (int r = 0; r < AW_ROWS; r++) want[32*r+:32] = AW_FP_NEG_INF;
      if (line != want) begin
        pass = 1'b0;
        if (notes++ < 8) begin
          msg = {msg, $sformatf("%s: result line %0d is %0h, expected %0h\n", name, i, line, want)};
        end
      end
    end
  end

  // ---- Append ----
  if (e.append_written || e.append_optional || e.append_unchanged) begin
    bit new_match;
    bit old_match;
    new_match = 1'b1;
    old_match = 1'b1;
    foreach (e.append_k[b]) begin
      bit [7:0] got;
      got = mem.read8(e.append_k_addr + 48'(b));
      if (got != e.append_k[b]) new_match = 1'b0;
      if (got != e.append_k_old[b]) old_match = 1'b0;
    end
    foreach (e.append_v[b]) begin
      bit [7:0] got;
      got = mem.read8(e.append_v_addr + 48'(b));
      if (got != e.append_v[b]) new_match = 1'b0;
      if (got != e.append_v_old[b]) old_match = 1'b0;
    end
    if (e.append_written && !new_match) begin
      pass = 1'b0;
      msg = {
        msg,
        $sformatf(
            "%s: appended token at %h and %h differs\n", name, e.append_k_addr, e.append_v_addr
        )
      };
    end
    if (e.append_optional && !new_match && !old_match) begin
      pass = 1'b0;
      msg = {
        msg,
        $sformatf(
            "%s: append slot at %h holds neither the old nor the new token\n", name, e.append_k_addr
        )
      };
    end
    if (e.append_unchanged && !old_match) begin
      pass = 1'b0;
      msg = {
        msg, $sformatf("%s: job in error changed its append slot at %h\n", name, e.append_k_addr)
      };
    end
  end

  // ---- Result area of a job in error ----
  if (e.out_unchanged) begin
    for (int i = 0; i < AW_OUT_BEATS; i++) begin
      if (mem.read_line(e.out_addr + 48'(64 * i)) != e.out_old[i]) begin
        pass = 1'b0;
        msg = {
          msg, $sformatf("%s: job in error wrote result line %0d at %h\n", name, i, e.out_addr)
        };
        break;
      end
    end
  end
  return pass;
endfunction

// Rows held to the bound on the weighted V magnitudes u of the Awasa-ATTN
// Interface Specification, section 8.3, which is first order in 2^-8 and
// leaves out the FP32 rounding. The limit adds an allowance on
// ||u|| + ||o|| for those terms:
//   2^-14 a page     exp2 error of a weight and of every rescale after it
//   2^-14            second-order terms of the two BF16 roundings (2^-15),
//                    FP32 score rounding and the reciprocals (2^-22 each)
//   2^-23 a term     FP32 sums of A and l in any order, one rounding for
//                    each token and two for each page merge, doubled for
//                    the cross terms
// The score term holds only while |c| x sum |q_d k_d| stays below 12 over at
// most 16 nonzero products, which puts it under 2^-16. The test that sets
// weighted_bound draws its inputs so.
function void aw_model::check_weighted_rows(aw_mem mem, aw_expect e, string name, ref bit pass,
                                            ref string msg, ref real worst_err, ref int notes);
  localparam real UNIT = 1.0 / 256.0;
  localparam real LSE_REL_LIMIT = 1.0 / 4096.0;
  localparam real LSE_ABS_LIMIT = 1.0 / 256.0;
  localparam bit [15:0] NAN_RESULT = 16'h7FC0;
  int pages;
  pages = e.visited.size();
  for (int r = 0; r < AW_ROWS; r++) begin
    real        diff;
    real        result_norm;
    real        weighted_norm;
    real        allowance;
    real        limit;
    real        lse;
    real        tolerance;
    bit         special;
    int         nan_wrong;
    bit  [31:0] lse_bits;
    diff          = 0.0;
    result_norm   = 0.0;
    weighted_norm = 0.0;
    special       = 1'b0;
    nan_wrong     = 0;

    // ---- Norms over the dimensions without a NaN V element ----
    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      bit [15:0] element;
      real       got;
      element = mem.read16(e.out_addr + 48'(AW_OUT_ROW_BYTES * r + 2 * d));
      if (e.nan_v[d]) begin
        if (element != NAN_RESULT) nan_wrong++;
        continue;
      end
      if (element[14:7] == 8'hFF) special = 1'b1;
      got = bf16_to_real_exact(element);
      if (!special) diff += (got - e.result[r][d]) * (got - e.result[r][d]);
      result_norm   += e.result[r][d] * e.result[r][d];
      weighted_norm += e.magnitude[r][d] * e.magnitude[r][d];
    end
    diff          = $sqrt(diff);
    result_norm   = $sqrt(result_norm);
    weighted_norm = $sqrt(weighted_norm);

    // ---- Bound ----
    allowance = (fp_pow2(-14) * (pages + 1) + fp_pow2(-23) * (e.row_tokens[r] + 2 * pages)) *
        (weighted_norm + result_norm);
    limit = UNIT * (weighted_norm + 2.0 * result_norm) + allowance;
    e.row_error[r] = result_norm == 0.0 ? -1.0 : diff / result_norm / UNIT;
    e.row_bound_ratio[r] = weighted_norm + result_norm == 0.0 ? (diff == 0.0 ? 0.0 : 1.0e30) :
        diff / (UNIT * (weighted_norm + 2.0 * result_norm));
    if (special) begin
      e.row_error[r] = 1.0e30;
      e.row_bound_ratio[r] = 1.0e30;
    end
    if (e.row_error[r] > worst_err) worst_err = e.row_error[r];
    if (special || diff > limit || nan_wrong != 0) begin
      pass = 1'b0;
      if (notes++ < 8) begin
        msg = {
          msg,
          special ? $sformatf(
              "%s: row %0d holds Inf or NaN\n", name, r
          ) : nan_wrong != 0 ? $sformatf(
              "%s: row %0d has %0d results of NaN V dimensions that are not 7fc0\n",
              name,
              r,
              nan_wrong
          ) : $sformatf(
              "%s: row %0d error %g above the weighted bound %g (%.3f x 2^-8 of ||u|| + 2||o||)\n",
              name,
              r,
              diff,
              limit,
              e.row_bound_ratio[r]
          )
        };
      end
    end

    // ---- Log-sum-exp ----
    lse_bits  = mem.read32(e.out_addr + 48'(AW_OUT_LSE_OFFSET + 4 * r));
    lse       = fp32_to_real(lse_bits);
    tolerance = e.lse[r] < 0.0 ? -e.lse[r] * LSE_REL_LIMIT : e.lse[r] * LSE_REL_LIMIT;
    if (tolerance < LSE_ABS_LIMIT) tolerance = LSE_ABS_LIMIT;
    if (fp_is_nan(lse) || lse - e.lse[r] > tolerance || e.lse[r] - lse > tolerance) begin
      pass = 1'b0;
      if (notes++ < 8) begin
        msg = {
          msg,
          $sformatf(
              "%s: row %0d log-sum-exp %08h (%g), expected %g\n", name, r, lse_bits, lse, e.lse[r]
          )
        };
      end
    end
  end
endfunction

// Tree rows with exact outcomes: a row that sees no token writes +0 and
// negative infinity, and a row that sees a NaN K writes the canonical NaNs
function void aw_model::check_tree_rows(aw_mem mem, aw_expect e, string name, ref bit pass,
                                        ref string msg, ref int notes);
  for (int r = 0; r < AW_ROWS; r++) begin
    bit [15:0] want_result;
    bit [31:0] want_lse;
    bit [31:0] lse_bits;
    int        wrong;
    if (!e.row_empty[r] && !e.row_nan_k[r]) continue;
    want_result = e.row_empty[r] ? 16'h0000 : 16'h7FC0;
    want_lse    = e.row_empty[r] ? AW_FP_NEG_INF : 32'h7FC0_0000;
    wrong       = 0;
    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      if (mem.read16(e.out_addr + 48'(AW_OUT_ROW_BYTES * r + 2 * d)) != want_result) wrong++;
    end
    lse_bits = mem.read32(e.out_addr + 48'(AW_OUT_LSE_OFFSET + 4 * r));
    if (wrong != 0 || lse_bits != want_lse) begin
      pass = 1'b0;
      if (notes++ < 8) begin
        msg = {
          msg,
          $sformatf(
              "%s: tree row %0d %s has %0d results other than %04h and log-sum-exp %08h\n",
              name,
              r,
              e.row_empty[r] ? "sees no token, yet" : "sees a NaN K, yet",
              wrong,
              want_result,
              lse_bits
          )
        };
      end
    end
  end
endfunction

// Result row as written, for offline analysis of a failing row
function void aw_model::print_row(aw_mem mem, aw_expect e, string name, int r);
  string text;
  text = "";
  for (int l = 0; l < 4; l++) begin
    bit [511:0] line;
    line = mem.read_line(e.out_addr + 48'(AW_OUT_ROW_BYTES * r + 64 * l));
    for (int j = 0; j < 32; j++) text = {text, $sformatf(" %04h", line[16*j+:16])};
  end
  $display("ROW %s %0d%s", name, r, text);
endfunction
