// ============================================================================
// accuracy_cancel.svh : Accuracy bound on rows whose V values cancel
// ============================================================================

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  // Q holds 16 nonzero dimensions in [-1, 1] and K stays within [-1, 1], so
  // with a softmax scale of 0.5 every |c| x sum |q_d k_d| is below 12, as the
  // weighted bound of the model requires.
  localparam int  CANCEL_DIMS  = 16;
  localparam real CANCEL_SCALE = 0.5;

  // ---- Scale and element codes ----
  localparam bit [31:0] SCALE_TINY      = 32'h1F80_0000;  // 2^-64
  localparam bit [31:0] SCALE_TINY_NEG  = 32'h9F80_0000;  // -2^-64
  localparam bit [ 6:0] F8_ONE          = 7'h38;
  localparam bit [15:0] BF16_PLUS_ONE   = 16'h3F80;

  function automatic void cancel_q(aw_tb_job j);
    for (int r = 0; r < 16; r++) begin
      bit [511:0] line = '0;
      for (int d = 0; d < CANCEL_DIMS; d++) line[16*d+:16] = to_bf16(rand_real(1.0));
      tb_mem.write_line(j.job.qaddr[47:0] + 256 * r, line, '1);
      for (int offset = 64; offset < 256; offset += 64)
      tb_mem.write_line(j.job.qaddr[47:0] + 256 * r + offset, '0, '1);
    end
    j.job.scale = to_fp32(CANCEL_SCALE);
  endfunction

  // One K element within [-1, 1]: BF16, or an INT8 code for a K scale of
  // 1/127, or an E4M3 code below 2 for a K scale of 1/2
  function automatic bit [15:0] cancel_k_element();
    if (VARIANT == AW_VARIANT_F8)
      return {8'd0, 1'($urandom_range(0, 1)), 4'($urandom_range(0, 7)), 3'($urandom_range(0, 7))};
    if (VARIANT == AW_VARIANT_I8) return {8'd0, 8'($urandom_range(0, 254) - 127)};
    return to_bf16(rand_real(1.0));
  endfunction

  function automatic bit [31:0] cancel_kscale();
    return VARIANT == AW_VARIANT_F8 ? to_fp32(0.5) : to_fp32(1.0 / 127.0);
  endfunction

  // One K or V element of the variant at dimension d of token t
  function automatic void cancel_element(aw_tb_job j, int page, int half, int t, int d,
                                         bit [15:0] value);
    if (VARIANT == AW_VARIANT_B16) kv_element(j, page, half, t, d, value);
    else kv_code(j, page, half, t, d, value[7:0]);
  endfunction

  // K of the valid tokens of every visited page. Pages after the first take
  // the first page's K and redraw each element with the given chance, so
  // their scores differ from the first page's by a chosen amount.
  function automatic void cancel_k(aw_tb_job j, int valid, real redraw);
    bit [15:0] first[64][CANCEL_DIMS];
    foreach (j.visited[i]) begin
      for (int t = 0; t < valid; t++) begin
        for (int d = 0; d < 128; d++) begin
          bit [15:0] value = '0;
          if (d < CANCEL_DIMS) begin
            if (i == 0 || real'($urandom_range(0, 9999)) < redraw * 10000.0)
              value = cancel_k_element();
            else value = first[t][d];
            if (i == 0) first[t][d] = value;
          end
          cancel_element(j, j.visited[i], 0, t, d, value);
        end
      end
    end
  endfunction

  // ---- V patterns ----
  // Every column alternates in sign over the tokens, with magnitudes of 1 or
  // drawn at random. In -B16 the odd pages take the pattern negated, and in
  // the 8-bit variants a negative V scale does so.
  function automatic void cancel_v_alternate(aw_tb_job j, int valid, bit random_magnitude);
    foreach (j.visited[i])
      for (int t = 0; t < valid; t++)
        for (int d = 0; d < 128; d++) begin
          bit        negative = t % 2 != 0;
          bit [15:0] value;
          if (VARIANT == AW_VARIANT_B16) begin
            value = random_magnitude ? to_bf16(1.125 + rand_real(0.875)) : BF16_PLUS_ONE;
            value[15] = negative ^ (i % 2 != 0);
          end else if (VARIANT == AW_VARIANT_F8) begin
            value = {8'd0, negative, random_magnitude ? 7'($urandom_range(8, 126)) : F8_ONE};
          end else begin
            value = {8'd0, 8'(random_magnitude ? $urandom_range(1, 127) : 1)};
            if (negative) value[7:0] = -value[7:0];
          end
          cancel_element(j, j.visited[i], 1, t, d, value);
        end
  endfunction

  // The first page's V on every page. In -B16 the odd pages take it
  // negated, and in the 8-bit variants their V scale is negated instead.
  function automatic void cancel_v_repeat(aw_tb_job j, int valid);
    bit [15:0] first[64][128];
    foreach (j.visited[i])
      for (int t = 0; t < valid; t++)
        for (int d = 0; d < 128; d++) begin
          bit [15:0] value;
          if (i == 0)
            first[t][d] = VARIANT == AW_VARIANT_F8 ? {8'd0, rand_e4m3()} :
                VARIANT == AW_VARIANT_I8 ? 16'($urandom_range(0, 255)) : to_bf16(rand_real(2.0));
          value = first[t][d];
          if (VARIANT == AW_VARIANT_B16 && i % 2) value[15] = ~value[15];
          cancel_element(j, j.visited[i], 1, t, d, value);
        end
  endfunction

  // Independent draws of either sign
  function automatic void cancel_v_random(aw_tb_job j, int valid);
    foreach (j.visited[i])
      for (int t = 0; t < valid; t++)
        for (int d = 0; d < 128; d++)
          cancel_element(j, j.visited[i], 1, t, d,
                         VARIANT == AW_VARIANT_F8 ? {8'd0, rand_e4m3()} :
                         VARIANT == AW_VARIANT_I8 ? 16'($urandom_range(0, 255)) :
                         to_bf16(rand_real(2.0)));
  endfunction

  // V scales of the visited pages in turn, with the K scale of the variant
  function automatic void cancel_scales(aw_tb_job j, bit [31:0] vscales[$]);
    if (VARIANT == AW_VARIANT_B16) return;
    foreach (j.visited[i])
      scale_bits(j, j.visited[i], cancel_kscale(), vscales[i % vscales.size()]);
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  // Jobs whose rows see V values that cancel: V of +1 and -1 alternating
  // over the tokens (with a V scale of 2^-64 in the 8-bit variants, and
  // pages of opposite V scale), pages that repeat the first page's V with
  // the opposite sign and K redrawn by a chosen share, and a few tokens of
  // random V. Every row is held to the bound on the weighted V magnitudes,
  // and the log gives each row's error relative to its result and to that
  // bound. Rows beyond 2^-8 of their result are expected.
  task automatic test_accuracy_cancel();
    aw_tb_job batch          [$];
    int       pages          [$];
    real      redraw         [$];
    bit       [31:0] magnitude;
    real      worst_error    = 0.0;
    real      worst_ratio    = 0.0;
    real      worst_cancel   = 0.0;
    string    worst_error_at = "none";
    string    worst_ratio_at = "none";
    int       rows           = 0;
    tb_mem_cfg.set_random(100, 400, 20);
    env.model.weighted_bound = 1'b1;

    // ---- Alternating signs ----
    begin
      aw_tb_job j = window_job(64, 0, 1'b0, "cancel_alternate_1p");
      cancel_q(j);
      cancel_k(j, 64, 1.0);
      cancel_v_alternate(j, 64, 1'b0);
      cancel_scales(j, '{SCALE_TINY});
      batch.push_back(j);
      j = window_job(128, 1, 1'b0, "cancel_alternate_2p");
      cancel_q(j);
      cancel_k(j, 64, 1.0);
      cancel_v_alternate(j, 64, 1'b0);
      cancel_scales(j, '{SCALE_TINY, SCALE_TINY_NEG});
      batch.push_back(j);
      j = window_job(128, 1, 1'b0, "cancel_alternate_random_2p");
      cancel_q(j);
      cancel_k(j, 64, 1.0);
      cancel_v_alternate(j, 64, 1'b1);
      cancel_scales(j, '{SCALE_TINY, SCALE_TINY_NEG});
      batch.push_back(j);
    end

    // ---- Repeated pages of opposite sign ----
    pages  = '{2, 3, 4};
    redraw = '{1.0 / 16.0, 0.25, 1.0};
    foreach (pages[p]) begin
      aw_tb_job j = window_job(64 * pages[p], pages[p] - 1, 1'b0,
                               $sformatf("cancel_repeat_%0dp", pages[p]));
      magnitude = to_fp32(fp_pow2(-7) * (1.5 + rand_real(0.5)));
      cancel_q(j);
      cancel_k(j, 64, redraw[p]);
      cancel_v_repeat(j, 64);
      cancel_scales(j, '{magnitude, {1'b1, magnitude[30:0]}});
      batch.push_back(j);
    end

    // ---- Few tokens ----
    for (int len = 2; len <= 4; len++) begin
      aw_tb_job j = window_job(len, 0, 1'b0, $sformatf("cancel_few_%0d", len));
      magnitude = to_fp32(fp_pow2(-7) * (1.5 + rand_real(0.5)));
      cancel_q(j);
      cancel_k(j, len, 1.0);
      cancel_v_random(j, len);
      cancel_scales(j, '{$urandom_range(0, 1) ? magnitude : {1'b1, magnitude[30:0]}});
      batch.push_back(j);
    end

    submit(batch, 1'b0);
    wait_idle();

    // ---- Figures ----
    foreach (batch[i]) begin
      aw_tb_job j = batch[i];
      if (!j.predicted || j.exp.status != 0 || !j.exp.weighted_bound) begin
        env.error($sformatf("%s: no row checked against the weighted bound", j.name));
        continue;
      end
      for (int r = 0; r < 16; r++) begin
        real result_norm = 0.0;
        real weighted_norm = 0.0;
        for (int d = 0; d < 128; d++) begin
          result_norm += j.exp.result[r][d] * j.exp.result[r][d];
          weighted_norm += j.exp.magnitude[r][d] * j.exp.magnitude[r][d];
        end
        if (result_norm > 0.0 && $sqrt(weighted_norm / result_norm) > worst_cancel)
          worst_cancel = $sqrt(weighted_norm / result_norm);
        $display("ACCURACY_CANCEL %s row %0d: %0d tokens, ||u||/||o|| %.2f, error %.3f x 2^-8 of ||o||, %.3f x 2^-8 of ||u|| + 2||o||",
                 j.name, r, j.exp.row_tokens[r],
                 result_norm > 0.0 ? $sqrt(weighted_norm / result_norm) : -1.0,
                 j.exp.row_error[r], j.exp.row_bound_ratio[r]);
        if (j.exp.row_error[r] > worst_error) begin
          worst_error = j.exp.row_error[r];
          worst_error_at = $sformatf("%s row %0d", j.name, r);
        end
        if (j.exp.row_bound_ratio[r] > worst_ratio) begin
          worst_ratio = j.exp.row_bound_ratio[r];
          worst_ratio_at = $sformatf("%s row %0d", j.name, r);
        end
        rows++;
      end
    end
    $display("ACCURACY_CANCEL worst error %.3f x 2^-8 of ||o|| (%s), worst %.3f x 2^-8 of ||u|| + 2||o|| (%s), over %0d rows",
             worst_error, worst_error_at, worst_ratio, worst_ratio_at, rows);

    // A draw that no longer cancels would test nothing beyond accuracy_random
    if (worst_cancel < 8.0)
      env.error($sformatf("largest ||u||/||o|| of any row is %.2f, below 8", worst_cancel));
    env.model.weighted_bound = 1'b0;
  endtask
