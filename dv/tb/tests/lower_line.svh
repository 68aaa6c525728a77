// ============================================================================
// lower_line.svh : Latency of pages in a lower block-table line
// ============================================================================

  // ---------------------------------------------------------------------------
  // Masks
  // ---------------------------------------------------------------------------

  localparam int LOWER_WINDOW  = 0;
  localparam int LOWER_LEAF    = 1;
  localparam int LOWER_DILATED = 2;
  localparam int LOWER_GLOBAL  = 3;
  localparam int LOWER_TREE    = 4;

  // Every summary bit up to the query page's is set, so every leaf line of
  // the extent is needed. The leaf words are empty but in the leaf case.
  function automatic aw_maskd lower_line_mask(int kind, int qp, int lower);
    aw_maskd m = env.window_mask(kind == LOWER_WINDOW ? 1 : 0);
    set_summary(m, 0, qp / 64, 1'b1);
    case (kind)
      LOWER_LEAF: m.leaves[lower/64] = 64'h1 << (lower % 64);
      LOWER_DILATED: begin
        m.n = 8'd1;
        m.d = 8'(qp - lower);
      end
      LOWER_GLOBAL: begin
        m.g = 4'd1;
        m.globals[0] = 16'(lower);
      end
      default: ;
    endcase
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  // Two-page jobs whose lower page sits in an earlier block-table line than
  // the query page, each with and without append and with MASKADDR at
  // offsets 0 and 3,968 of a 4 KiB page, in the measurement mode
  task automatic test_latency_lower_line();
    string       names  [5] = '{"window", "leaf", "dilated", "global", "tree"};
    int          queries[5][4] = '{
        '{10240, 11632, 13056, 16368},
        '{15000, 15555, 16000, 16383},
        '{10240, 12000, 14001, 16383},
        '{10256, 13000, 15000, 16383},
        '{10240, 11632, 14400, 16368}
    };
    int          offsets[2] = '{0, 3968};
    tb_mem_cfg.set_measure();
    foreach (names[kind])
      for (int q = 0; q < 4; q++)
        for (int append = 0; append < 2; append++)
          foreach (offsets[o]) begin
            int          qp = queries[kind][q];
            int          lower;
            int unsigned len;
            aw_maskd     m;
            aw_tb_job    j;
            bit   [47:0] region = env.alloc(2 * 4096, 4096);
            string       name;

            // Lower page and LEN
            case (kind)
              LOWER_LEAF: lower = $urandom_range(0, 255);
              LOWER_DILATED: lower = qp - $urandom_range(qp % 16 + 1, 64);
              LOWER_GLOBAL: lower = $urandom_range(0, 1) ? qp - qp % 16 - 1 :
                                                           $urandom_range(0, qp - qp % 16 - 1);
              default: lower = qp - 1;
            endcase
            len = 64 * qp + (kind == LOWER_TREE ? $urandom_range(1, 15) : $urandom_range(1, 64));
            m = lower_line_mask(kind, qp, lower);
            name = $sformatf("lower_%s_qp%0d_page%0d_append%0d_offset%0d", names[kind], qp,
                             lower, append, offsets[o]);
            if (kind == LOWER_TREE)
              j = tree_job_new(len, 16, 1'(append), m, TREE_MAP_FOUR, name);
            else j = env.make_job(env.new_seq(qp + 2), len, 1'(append), m, 1'b0, name);
            j.job.maskaddr = 64'(region + 48'(offsets[o]));
            store_mask(j);

            submit_one(j);
            wait_idle();
            if (kind == LOWER_TREE) expect_tree(j, 2, 2);
            else expect_outcome(j, AW_ST_OK, 2);
            expect_start_read(j);
            check_budget($sformatf("LATENCY_LOWER_LINE %s qp=%0d page=%0d append=%0d offset=%0d",
                                   names[kind], qp, lower, append, offsets[o]), 2,
                         j.record_cycle - j.doorbell_cycle, 520 * 2 + 1500);
          end
  endtask
