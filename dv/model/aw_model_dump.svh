// ============================================================================
// aw_model_dump.svh : JSON case files for the NumPy cross-check
// ============================================================================

// Memory lines are listed as [line, first byte, bytes in address order], with
// zero bytes trimmed at both ends and all-zero lines left out. Doubles are
// written as the hex text of their bits, so a case reads back exactly.
function string aw_model::case_json(string name, aw_mem mem, aw_cfg cfg, aw_job job, aw_expect e);
  aw_expect        replay;
  string           text;
  string           items;
  bit              save_collect;
  bit       [41:0] line_keys    [$];
  bit       [41:0] write_keys   [$];

  // ---- Lines the job reads or writes ----
  save_collect = collect;
  collect      = 1'b1;
  replay       = predict(mem, cfg, job, e.desc_read_err, e.ring_urgent, e.ring_index);
  collect      = save_collect;
  foreach (touched[key]) line_keys.push_back(key);
  foreach (written[key]) write_keys.push_back(key);

  // ---- Inputs ----
  text = "{\n";
  text = {text, $sformatf("  \"case\": \"%s\",\n", name)};
  text = {
    text,
    $sformatf(
        "  \"variant\": %0d,\n  \"kv_base\": \"%012h\",\n  \"kv_heads\": %0d,\n",
        cfg.variant,
        cfg.kv_base,
        cfg.kv_heads
    )
  };
  text = {
    text,
    $sformatf(
        "  \"desc_read_err\": %0d,\n  \"ring_urgent\": %0d,\n  \"ring_index\": %0d,\n",
        e.desc_read_err,
        e.ring_urgent,
        e.ring_index
    )
  };
  text = {text, $sformatf("  \"descriptor\": \"%0128h\",\n", job.pack())};
  text = {text, $sformatf("  \"len\": %0d,\n", job.len)};

  text = {text, "  \"lines\": ["};
  items = "";
  foreach (line_keys[i]) begin
    bit    [511:0] line;
    int            first;
    int            last;
    string         bytes;
    line = mem.read_line({line_keys[i], 6'd0});
    if (line == 0) continue;
    first = 0;
    last  = 63;
    while (line[8*first+:8] == 0) first++;
    while (line[8*last+:8] == 0) last--;
    bytes = "";
    for (int b = first; b <= last; b++) bytes = {bytes, $sformatf("%02h", line[8*b+:8])};
    items = {
      items,
      items == "" ? "\n    " : ",\n    ",
      $sformatf("[\"%011h\", %0d, \"%s\"]", line_keys[i], first, bytes)
    };
  end
  text  = {text, items, "\n  ],\n"};

  items = "";
  foreach (line_keys[i]) begin
    if (mem.rd_err.exists(line_keys[i]) && mem.rd_err[line_keys[i]]) begin
      items = {items, items == "" ? "" : ", ", $sformatf("\"%011h\"", line_keys[i])};
    end
  end
  text  = {text, "  \"rd_err\": [", items, "],\n"};
  items = "";
  foreach (write_keys[i]) begin
    if (mem.wr_err.exists(write_keys[i]) && mem.wr_err[write_keys[i]]) begin
      items = {items, items == "" ? "" : ", ", $sformatf("\"%011h\"", write_keys[i])};
    end
  end
  text  = {text, "  \"wr_err\": [", items, "],\n"};

  // ---- Prediction ----
  text  = {text, "  \"expect\": {\n"};
  text  = {text, $sformatf("    \"status\": %0d,\n    \"pages\": %0d,\n", e.status, e.pages)};
  items = "";
  foreach (e.visited[i]) items = {items, i == 0 ? "" : ", ", $sformatf("%0d", e.visited[i])};
  text = {text, "    \"visited\": [", items, "],\n"};
  if (e.tree) text = {text, tree_json(e)};
  text = {text, $sformatf("    \"record\": \"%032h\",\n", e.record)};
  text = {
    text,
    $sformatf(
        "    \"writes_results\": %0d,\n    \"zero_results\": %0d,\n",
        e.writes_results,
        e.zero_results
    )
  };
  text = {
    text,
    $sformatf(
        "    \"append_written\": %0d,\n    \"append_optional\": %0d,\n",
        e.append_written,
        e.append_optional
    )
  };
  text = {
    text,
    $sformatf(
        "    \"saturations\": %0d,\n    \"saturations_optional\": %0d,\n",
        e.saturations,
        e.saturations_optional
    )
  };
  if (e.append_written || e.append_optional) begin
    string k_bytes;
    string v_bytes;
    k_bytes = "";
    v_bytes = "";
    foreach (e.append_k[b]) k_bytes = {k_bytes, $sformatf("%02h", e.append_k[b])};
    foreach (e.append_v[b]) v_bytes = {v_bytes, $sformatf("%02h", e.append_v[b])};
    text = {
      text,
      $sformatf(
          "    \"append_k_addr\": \"%012h\",\n    \"append_k\": \"%s\",\n", e.append_k_addr, k_bytes
      )
    };
    text = {
      text,
      $sformatf(
          "    \"append_v_addr\": \"%012h\",\n    \"append_v\": \"%s\",\n", e.append_v_addr, v_bytes
      )
    };
  end
  // NaN elements and the scale range are listed only where they apply. The
  // results are not listed after a NaN K element, which makes every one NaN,
  // nor for a scale outside the range of the bound, which leaves them
  // undefined. A tree job applies both rules row by row.
  if (e.writes_results && e.nan_k) text = {text, "    \"nan_k\": 1,\n"};
  items = "";
  foreach (e.nan_v[d]) begin
    if (e.writes_results && e.nan_v[d]) begin
      items = {items, items == "" ? "" : ", ", $sformatf("%0d", d)};
    end
  end
  if (items != "") text = {text, "    \"nan_v\": [", items, "],\n"};
  if (e.writes_results && e.scale_out_of_range) text = {text, "    \"scale_out_of_range\": 1,\n"};
  if (e.writes_results) begin
    items = "";
    for (int r = 0; r < AW_ROWS; r++) begin
      items = {items, r == 0 ? "" : ", ", $sformatf("\"%s\"", real_hex(e.lse[r]))};
    end
    text  = {text, "    \"lse\": [", items, "],\n"};
    items = "";
    for (int r = 0; r < AW_ROWS && !e.nan_k && !e.scale_out_of_range; r++) begin
      if (e.merge && e.row_nan[r]) continue;
      if (e.tree && (e.row_nan_k[r] || e.row_out_of_range[r])) continue;
      for (int d = 0; d < AW_HEAD_DIM; d++) begin
        if (e.result[r][d] != 0.0 || fp_is_nan(e.result[r][d])) begin
          items = {
            items,
            items == "" ? "\n      " : ",\n      ",
            $sformatf("[%0d, %0d, \"%s\"]", r, d, real_hex(e.result[r][d]))
          };
        end
      end
    end
    text = {text, "    \"result\": [", items, "\n    ],\n"};
  end
  if (e.merge) text = {text, merge_json(e)};
  text = {text, $sformatf("    \"tokens\": %0d\n  }\n}\n", e.tokens)};
  return text;
endfunction

// Tree items: T, the row words and the token fields of each visited page as
// read, and with results the rows that see no token, the rows that see a
// NaN K, the [row, dimension] pairs that see a NaN V and the rows outside
// the scale range
function string aw_model::tree_json(aw_expect e);
  string text;
  string items;
  text  = $sformatf("    \"tree\": 1,\n    \"t\": %0d,\n", e.tree_t);
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    items = {items, r == 0 ? "" : ", ", $sformatf("%0d", e.rows[r])};
  end
  text  = {text, "    \"rows\": [", items, "],\n"};
  items = "";
  foreach (e.block_only[i]) items = {items, i == 0 ? "" : ", ", $sformatf("%0d", e.block_only[i])};
  text  = {text, "    \"block_only\": [", items, "],\n"};
  items = "";
  foreach (e.j0[i]) items = {items, i == 0 ? "" : ", ", $sformatf("%0d", e.j0[i])};
  text = {text, "    \"j0\": [", items, "],\n"};
  if (!e.writes_results) return text;

  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    if (e.row_empty[r]) items = {items, items == "" ? "" : ", ", $sformatf("%0d", r)};
  end
  text  = {text, "    \"row_empty\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    if (e.row_nan_k[r]) items = {items, items == "" ? "" : ", ", $sformatf("%0d", r)};
  end
  text  = {text, "    \"row_nan_k\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      if (!e.row_nan_k[r] && e.row_nan_v[r][d]) begin
        items = {items, items == "" ? "" : ", ", $sformatf("[%0d, %0d]", r, d)};
      end
    end
  end
  text  = {text, "    \"row_nan_v\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    if (e.row_out_of_range[r]) items = {items, items == "" ? "" : ", ", $sformatf("%0d", r)};
  end
  text = {text, "    \"row_out_of_range\": [", items, "],\n"};
  return text;
endfunction

// Whole-context inputs of a merge and its bound: the whole context's FP64
// log-sum-exps and results, each partial job's FP64 log-sum-exps and result
// norms per row, and the bound per row
function string aw_model::whole_json(aw_expect e);
  string text;
  string items;
  text  = "    \"whole\": {\n";
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    items = {items, r == 0 ? "" : ", ", $sformatf("\"%s\"", real_hex(e.whole.lse[r]))};
  end
  text  = {text, "      \"lse\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      if (e.whole.result[r][d] != 0.0) begin
        items = {
          items,
          items == "" ? "\n        " : ",\n        ",
          $sformatf("[%0d, %0d, \"%s\"]", r, d, real_hex(e.whole.result[r][d]))
        };
      end
    end
  end
  text  = {text, "      \"result\": [", items, "\n      ],\n"};
  items = "";
  foreach (e.parts[p]) begin
    string lse_text;
    string norm_text;
    lse_text  = "";
    norm_text = "";
    for (int r = 0; r < AW_ROWS; r++) begin
      real norm;
      norm = 0.0;
      for (int d = 0; d < AW_HEAD_DIM; d++) norm += e.parts[p].result[r][d] ** 2;
      lse_text  = {lse_text, real_hex(e.parts[p].lse[r])};
      norm_text = {norm_text, real_hex($sqrt(norm))};
    end
    items = {
      items,
      p == 0 ? "\n        " : ",\n        ",
      $sformatf("[\"%s\", \"%s\"]", lse_text, norm_text)
    };
  end
  text  = {text, "      \"parts\": [", items, "\n      ],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    items = {items, r == 0 ? "" : ", ", $sformatf("\"%s\"", real_hex(e.whole_bound[r]))};
  end
  text = {text, "      \"bound\": [", items, "]\n    },\n"};
  return text;
endfunction

// Merge items of the prediction
function string aw_model::merge_json(aw_expect e);
  string text;
  string items;
  text = $sformatf("    \"merge\": 1,\n    \"fail_op\": %0d,\n", e.fail_op);
  text = {
    text,
    $sformatf(
        "    \"partial_check\": %0d,\n    \"fail_partial\": %0d,\n", e.partial_check, e.fail_partial
    )
  };
  items = "";
  foreach (e.partials[p]) begin
    items = {items, p == 0 ? "" : ", ", $sformatf("\"%012h\"", e.partials[p])};
  end
  text  = {text, "    \"partials\": [", items, "],\n"};
  items = "";
  foreach (e.reads[i]) begin
    items = {
      items,
      i == 0 ? "\n      " : ",\n      ",
      $sformatf(
          "[\"%012h\", %0d, %0d, %0d, %0d]",
          e.reads[i].addr,
          e.reads[i].beats,
          e.reads[i].op,
          e.reads[i].partial,
          e.reads[i].need
      )
    };
  end
  text = {text, "    \"reads\": [", items, "\n    ],\n"};
  if (!e.writes_results) return text;

  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    if (e.row_nan[r]) items = {items, items == "" ? "" : ", ", $sformatf("%0d", r)};
  end
  text  = {text, "    \"row_nan\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    if (e.row_empty[r]) items = {items, items == "" ? "" : ", ", $sformatf("%0d", r)};
  end
  text  = {text, "    \"row_empty\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      if (!e.row_nan[r] && e.result_nan[r][d]) begin
        items = {items, items == "" ? "" : ", ", $sformatf("[%0d, %0d]", r, d)};
      end
    end
  end
  text  = {text, "    \"result_nan\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    for (int d = 0; d < AW_HEAD_DIM; d++) begin
      if (!e.row_nan[r] && e.result_inf[r][d] != 0) begin
        items = {
          items, items == "" ? "" : ", ", $sformatf("[%0d, %0d, %0d]", r, d, e.result_inf[r][d])
        };
      end
    end
  end
  text = {text, "    \"result_inf\": [", items, "],\n"};
  items = "";
  for (int r = 0; r < AW_ROWS; r++) begin
    if (e.row_out_of_range[r]) items = {items, items == "" ? "" : ", ", $sformatf("%0d", r)};
  end
  text = {text, "    \"out_of_range\": [", items, "],\n"};
  if (e.whole != null) text = {text, whole_json(e)};
  return text;
endfunction

function void aw_model::dump_case(string path, aw_mem mem, aw_cfg cfg, aw_job job, aw_expect e);
  int    fd;
  string name;
  int    slash;
  name  = path;
  slash = -1;
  for (int i = 0; i < path.len(); i++) if (path[i] == "/") slash = i;
  name = path.substr(slash + 1, path.len() - 1);
  if (name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == ".json") begin
    name = name.substr(0, name.len() - 6);
  end
  fd = $fopen(path, "w");
  if (fd == 0) begin
    $display("dump_case: cannot open %s", path);
    return;
  end
  $fwrite(fd, "%s", case_json(name, mem, cfg, job, e));
  $fclose(fd);
endfunction
