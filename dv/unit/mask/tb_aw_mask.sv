// ============================================================================
// tb_aw_mask.sv : Random and directed test of the page generator
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_mask;

  localparam CTX = 4;
  localparam CREDITS = 4;
  localparam GAP_LIMIT = 4;
  localparam int LEN_MAX = 1048576;
  localparam int PAGE_TOKENS = 64;

  // ---- Status codes and ranks ----
  localparam logic [1:0] ST_BUSERR = 2'd2;
  localparam logic [1:0] ST_BADDESC = 2'd3;
  localparam logic [19:0] RANK_HEADER = {3'd1, 15'd0, 2'd0};
  localparam logic [19:0] RANK_LEAVES = {3'd1, 15'd1, 2'd0};
  localparam int J0_NONE = -64;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic           rst_n;

  // ---- DUT ports ----
  logic           csr_start_valid;
  logic [    1:0] csr_start_ctx;
  logic           csr_start_urgent;
  logic           csr_start_alone;
  logic [  511:0] csr_start_desc;
  logic           mask_rd_valid;
  logic           fetch_rd_ready;
  logic [   47:0] mask_rd_addr;
  logic [    4:0] mask_rd_beats;
  logic [    1:0] mask_rd_ctx;
  logic           mask_rd_urgent;
  logic [    7:0] mask_rd_user;
  logic           fetch_rd_valid;
  logic [  511:0] fetch_rd_data;
  logic           fetch_rd_err;
  logic           fetch_rd_last;
  logic [    1:0] fetch_rd_ctx;
  logic [    7:0] fetch_rd_user;
  logic [    3:0] fetch_rd_beat;
  logic           mask_pg_valid;
  logic           ptw_pg_ready;
  logic [    1:0] mask_pg_ctx;
  logic [   13:0] mask_pg_page;
  logic [   14:0] mask_pg_idx;
  logic [    6:0] mask_pg_count;
  logic           mask_pg_visit;
  logic           mask_pg_last;
  logic           mask_pg_tail;
  logic           mask_pg_end;
  logic [    6:0] mask_pg_j0;
  logic           mask_pg_block_only;
  logic           sched_pgq_pop;
  logic [    1:0] sched_pgq_pop_ctx;
  logic [CTX-1:0] sched_abort;
  logic           mask_err_valid;
  logic [    1:0] mask_err_ctx;
  logic [    1:0] mask_err_code;
  logic [   19:0] mask_err_rank;
  logic           mask_tree_valid;
  logic [    1:0] mask_tree_ctx;
  logic [  255:0] mask_tree_rows;
  logic [CTX-1:0] mask_setup_done;
  logic [CTX-1:0] mask_ctx_busy;

  aw_mask #(
      .VARIANT(0)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_start_valid   (csr_start_valid),
      .csr_start_ctx     (csr_start_ctx),
      .csr_start_urgent  (csr_start_urgent),
      .csr_start_alone   (csr_start_alone),
      .csr_start_desc    (csr_start_desc),
      .mask_rd_valid     (mask_rd_valid),
      .fetch_rd_ready    (fetch_rd_ready),
      .mask_rd_addr      (mask_rd_addr),
      .mask_rd_beats     (mask_rd_beats),
      .mask_rd_ctx       (mask_rd_ctx),
      .mask_rd_urgent    (mask_rd_urgent),
      .mask_rd_user      (mask_rd_user),
      .fetch_rd_valid    (fetch_rd_valid),
      .fetch_rd_data     (fetch_rd_data),
      .fetch_rd_err      (fetch_rd_err),
      .fetch_rd_last     (fetch_rd_last),
      .fetch_rd_ctx      (fetch_rd_ctx),
      .fetch_rd_user     (fetch_rd_user),
      .fetch_rd_beat     (fetch_rd_beat),
      .mask_pg_valid     (mask_pg_valid),
      .ptw_pg_ready      (ptw_pg_ready),
      .mask_pg_ctx       (mask_pg_ctx),
      .mask_pg_page      (mask_pg_page),
      .mask_pg_idx       (mask_pg_idx),
      .mask_pg_count     (mask_pg_count),
      .mask_pg_visit     (mask_pg_visit),
      .mask_pg_last      (mask_pg_last),
      .mask_pg_tail      (mask_pg_tail),
      .mask_pg_end       (mask_pg_end),
      .mask_pg_j0        (mask_pg_j0),
      .mask_pg_block_only(mask_pg_block_only),
      .sched_pgq_pop     (sched_pgq_pop),
      .sched_pgq_pop_ctx (sched_pgq_pop_ctx),
      .sched_abort       (sched_abort),
      .mask_err_valid    (mask_err_valid),
      .mask_err_ctx      (mask_err_ctx),
      .mask_err_code     (mask_err_code),
      .mask_err_rank     (mask_err_rank),
      .mask_tree_valid   (mask_tree_valid),
      .mask_tree_ctx     (mask_tree_ctx),
      .mask_tree_rows    (mask_tree_rows),
      .mask_setup_done   (mask_setup_done),
      .mask_ctx_busy     (mask_ctx_busy)
  );

  // ============================================================================
  // ---- Test state ----
  // ============================================================================
  int errors = 0;
  longint cycle = 0;
  int ready_pct = 100;
  int fetch_ready_pct = 100;
  int pop_pct = 100;
  int lat_min = 1;
  int lat_max = 40;
  int interleave_pct = 20;
  int tree_pct = 25;
  int header_delay = 0;
  int rows_delay = 0;
  int worst_gap = 0;
  int jobs_done = 0;
  int tokens_seen = 0;
  int tree_jobs = 0;
  int tree_tokens = 0;
  int block_only_tokens = 0;
  int rows_passed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $display("[%0t] ERROR: %s", $time, text);
  endtask

  // ---- Memory: 64-byte lines by line address ----
  logic [511:0] memory[longint];
  bit bad_line[longint];

  function automatic logic [511:0] read_line(longint line);
    logic [511:0] value;
    if (memory.exists(line)) return memory[line];
    for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // ---- One job as the model sees it ----
  typedef struct {
    bit         active;
    bit         finished;
    int         len;
    bit         append;
    bit         urgent;
    longint     addr;
    int         qp;
    bit         tree;
    // header
    bit         good;
    bit         expect_hdr_err;
    logic [1:0] hdr_code;
    bit         expect_leaf_err;
    int         leaf_lines;
    int         final_line;
    int         next_line;
    int         burst_beats[$];
    bit         expect_rows;
    bit         rows_seen;
    // expected tokens
    int         exp_page[$];
    bit         exp_visit[$];
    bit         exp_tail[$];
    bit         exp_end[$];
    bit         exp_last[$];
    int         exp_count[$];
    int         exp_j0[$];
    bit         exp_block_only[$];
    int         got;
    bit         line_read[64];
    bit         header_read;
    bit         error_seen;
    bit         aborted;
    bit         abort_planned;
    int         abort_after;
    longint     last_token_cycle;
    int         gap;
    bit         gap_open;
    longint     start_cycle;
  } job_t;

  job_t jobs[CTX];
  int sched_queue[CTX];

  function automatic job_t fresh_job();
    job_t job;
    return job;
  endfunction

  // ============================================================================
  // ---- Independent visited-page model ----
  // ============================================================================
  // A header and its leaves as the test writes them into memory.
  typedef struct {
    bit           tree;
    int           t;
    logic [511:0] rows;
    bit           win_en;
    bit           bitmap;
    int           w;
    int           n;
    int           d;
    int           g;
    int           globals[8];
    logic [255:0] summary;
    logic [63:0]  leaf_by_group[256];
    logic [5:0]   rsvd0;
    logic [27:0]  rsvd1;
    logic [63:0]  rsvd2;
    logic [15:0]  global_high[8];
  } mask_t;

  function automatic int global_field(mask_t m, int i);
    return int'(m.global_high[i] | 16'(m.globals[i]));
  endfunction

  // T shares the low bits of the reserved field of a job without TREE
  function automatic int t_field(mask_t m);
    return int'(5'(m.t) | m.rsvd1[4:0]);
  endfunction

  function automatic bit header_valid(mask_t m, int len);
    if (m.rsvd0 != 0 || m.rsvd1[27:5] != 0 || m.rsvd2 != 0) return 0;
    if (m.tree && (t_field(m) == 0 || t_field(m) > 16 || t_field(m) > len)) return 0;
    if (!m.tree && t_field(m) != 0) return 0;
    if (m.n > 64) return 0;
    if (m.n > 0 && (m.d == 0 || m.d > 64)) return 0;
    if (m.g > 8) return 0;
    for (int i = 0; i < m.g && i < 8; i++) if (global_field(m, i) >= 16384) return 0;
    return 1;
  endfunction

  // Visited pages from the rule: every page 0..qp tested against each source.
  // selected tells whether the mask itself names the page, and a tree job
  // adds the pages that hold its block.
  function automatic void visited_pages(mask_t m, int len, ref int pages[$], ref bit selected[$]);
    int qp;
    bit hit;
    bit block;
    pages.delete();
    selected.delete();
    if (len == 0) return;
    qp = (len - 1) / PAGE_TOKENS;
    for (int p = 0; p <= qp; p++) begin
      hit = 0;
      if (m.win_en && (qp - m.w <= p)) hit = 1;
      for (int k = 1; k <= m.n; k++) if (p == qp - k * m.d) hit = 1;
      for (int i = 0; i < m.g; i++) if (p == global_field(m, i)) hit = 1;
      if (m.bitmap && m.summary[p/64] && m.leaf_by_group[p/64][p%64]) hit = 1;
      block = m.tree && (p == qp || (p == qp - 1 && len - t_field(m) < 64 * qp));
      if (hit || block) begin
        pages.push_back(p);
        selected.push_back(hit);
      end
    end
  endfunction

  // Node number of the page's token 0, or -64 off the block
  function automatic int page_j0(mask_t m, int len, int page);
    int qp = (len - 1) / PAGE_TOKENS;
    int j0 = 64 * page - (len - t_field(m));
    if (!m.tree || page < qp - 1 || j0 < -63) return J0_NONE;
    return j0;
  endfunction

  function automatic int leaves_needed(mask_t m, int qp);
    int count = 0;
    if (!m.bitmap) return 0;
    for (int i = 0; i <= qp / 64; i++) if (m.summary[i]) count++;
    return count;
  endfunction

  function automatic int first_leaf(bit tree);
    return tree ? 2 : 1;
  endfunction

  // ---- Writing a descriptor into memory ----
  task automatic write_mask(mask_t m, longint addr);
    logic [511:0] line0;
    logic [511:0] line;
    int k;
    longint base_line = addr >> 6;
    line0 = '0;
    line0[0] = m.win_en;
    line0[1] = m.bitmap;
    line0[7:2] = m.rsvd0;
    line0[15:8] = m.w[7:0];
    line0[23:16] = m.n[7:0];
    line0[31:24] = m.d[7:0];
    line0[35:32] = m.g[3:0];
    line0[63:36] = m.rsvd1;
    line0[40:36] = line0[40:36] | 5'(m.t);
    for (int i = 0; i < 8; i++) begin
      line0[64+16*i+:16] = m.global_high[i] | 16'(m.globals[i]);
    end
    line0[255:192] = m.rsvd2;
    line0[511:256] = m.summary;
    memory[base_line] = line0;
    k = 0;
    for (int i = 0; i < 34; i++) memory[base_line+1+i] = read_line(-1);
    if (m.tree) memory[base_line+1] = m.rows;
    for (int i = 0; i < 256; i++) begin
      if (m.summary[i]) begin
        line = memory[base_line+first_leaf(m.tree)+k/8];
        line[64*(k%8)+:64] = m.leaf_by_group[i];
        memory[base_line+first_leaf(m.tree)+k/8] = line;
        k++;
      end
    end
  endtask

  // ============================================================================
  // ---- Random shapes ----
  // ============================================================================
  function automatic mask_t random_mask(int len, int density);
    mask_t m;
    int qp = (len > 0) ? (len - 1) / 64 : 0;
    int bits;
    m.win_en = $urandom_range(0, 1);
    m.bitmap = (density > 0);
    m.w = ($urandom_range(0, 3) == 0) ? ($urandom_range(0, 1) ? 0 : 255) : $urandom_range(0, 255);
    m.n = ($urandom_range(0, 3) == 0) ? 64 : $urandom_range(0, 64);
    m.d = ($urandom_range(0, 3) == 0) ? ($urandom_range(0, 1) ? 1 : 64) : $urandom_range(1, 64);
    m.g = $urandom_range(0, 8);
    for (int i = 0; i < 8; i++) begin
      case ($urandom_range(
          0, 3
      ))
        0: m.globals[i] = $urandom_range(0, 16383);
        1: m.globals[i] = (i > 0) ? m.globals[$urandom_range(0, i-1)] : qp;
        2: m.globals[i] = $urandom_range(0, qp);
        default:
        m.globals[i] = (qp + $urandom_range(1, 40) > 16383) ? 16383 : qp + $urandom_range(1, 40);
      endcase
      m.global_high[i] = '0;
    end
    // a global at or above G may hold any value
    for (int i = m.g; i < 8; i++) m.global_high[i] = 16'($urandom);
    m.summary = '0;
    for (int i = 0; i < 256; i++) begin
      m.leaf_by_group[i] = '0;
      case (density)
        0: ;
        1: if ($urandom_range(0, 31) == 0) m.summary[i] = 1;
        2: if ($urandom_range(0, 3) == 0) m.summary[i] = 1;
        default: m.summary[i] = 1;
      endcase
      if (m.summary[i]) begin
        bits = $urandom_range(0, 5);
        case (bits)
          0: m.leaf_by_group[i] = '0;
          1: m.leaf_by_group[i] = 64'd1 << $urandom_range(0, 63);
          2: m.leaf_by_group[i] = {$urandom, $urandom};
          3:
          m.leaf_by_group[i] = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
          default:
          m.leaf_by_group[i] = 64'd1 << $urandom_range(0, 63) | 64'd1 << $urandom_range(0, 63);
        endcase
      end
    end
    m.rsvd0 = '0;
    m.rsvd1 = '0;
    m.rsvd2 = '0;
    m.tree = 0;
    m.t = 0;
    m.rows = read_line(-1);
    return m;
  endfunction

  // Tree block of T nodes with row words of every kind: zero, all ones,
  // single nodes and random bits, some set at or above T
  function automatic mask_t with_tree(mask_t m, int t);
    m.tree = 1;
    m.t = t;
    m.rows = read_line(-1);
    for (int r = 0; r < 16; r++) begin
      case ($urandom_range(
          0, 4
      ))
        0: m.rows[16*r+:16] = '0;
        1: m.rows[16*r+:16] = '1;
        2: m.rows[16*r+:16] = 16'd1 << $urandom_range(0, 15);
        default: m.rows[16*r+:16] = 16'($urandom);
      endcase
    end
    return m;
  endfunction

  // ============================================================================
  // ---- Driving a start ----
  // ============================================================================
  longint next_region = 64'h0000_1000_0000;

  task automatic start_job(int ctx, int len, bit append, bit urgent, mask_t m,
                           longint err_line = -1, int abort_after = -1, longint err_line2 = -1,
                           int offset = -1);
    int pages[$];
    bit selected[$];
    int qp;
    int leaf_first;
    longint addr;
    logic [511:0] desc;

    // Regions are 16 KiB apart with a random 128-byte offset, so a
    // descriptor sometimes crosses a 4 KiB boundary.
    if (offset >= 0) addr = next_region + offset;
    else
      addr = next_region + 128 * $urandom_range(
          0, 31
      ) + (($urandom_range(
          0, 1
      ) == 0) ? 4096 - 128 * $urandom_range(
          1, 8
      ) : 0);
    next_region += 64'h4000;
    write_mask(m, addr);
    if (err_line >= 0) bad_line[(addr>>6)+err_line] = 1;
    if (err_line2 >= 0) bad_line[(addr>>6)+err_line2] = 1;

    jobs[ctx] = fresh_job();
    jobs[ctx].active = 1;
    jobs[ctx].len = len;
    jobs[ctx].append = append;
    jobs[ctx].urgent = urgent;
    jobs[ctx].tree = m.tree;
    if (m.tree) tree_jobs++;
    jobs[ctx].addr = addr;
    jobs[ctx].start_cycle = cycle;
    jobs[ctx].abort_planned = (abort_after >= 0);
    jobs[ctx].abort_after = abort_after;
    qp = (len > 0) ? (len - 1) / 64 : 0;
    leaf_first = first_leaf(m.tree);
    jobs[ctx].qp = qp;
    jobs[ctx].good = (len == 0) || header_valid(m, len);
    jobs[ctx].leaf_lines = (len > 0) ? (leaves_needed(m, qp) + 7) / 8 : 0;
    jobs[ctx].final_line = leaf_first + qp / 512;
    jobs[ctx].expect_rows = m.tree && len > 0 && !bad_line.exists((addr >> 6) + 1);

    // expected error: a read error on the header read (line 0, and line 1
    // with TREE) outranks a failed check, which outranks a leaf line
    if (len > 0 && (bad_line.exists(
            addr >> 6
        ) || (m.tree && bad_line.exists(
            (addr >> 6) + 1
        )))) begin
      jobs[ctx].expect_hdr_err = 1;
      jobs[ctx].hdr_code = ST_BUSERR;
    end else if (len > 0 && !jobs[ctx].good) begin
      jobs[ctx].expect_hdr_err = 1;
      jobs[ctx].hdr_code = ST_BADDESC;
    end else if (len > 0) begin
      for (int i = 0; i < jobs[ctx].leaf_lines; i++)
      if (bad_line.exists((addr >> 6) + leaf_first + i)) jobs[ctx].expect_leaf_err = 1;
    end

    // expected tokens
    if (len > 0 && jobs[ctx].good) visited_pages(m, len, pages, selected);
    if (!jobs[ctx].expect_hdr_err && !jobs[ctx].expect_leaf_err) begin
      for (int i = 0; i < pages.size(); i++) begin
        jobs[ctx].exp_page.push_back(pages[i]);
        jobs[ctx].exp_visit.push_back(1);
        jobs[ctx].exp_tail.push_back(append && pages[i] == qp);
        jobs[ctx].exp_last.push_back(i == pages.size() - 1);
        jobs[ctx].exp_end.push_back((i == pages.size() - 1) && !(append && pages[i] != qp));
        jobs[ctx].exp_count.push_back((pages[i] == qp) ? len - 64 * qp : 64);
        jobs[ctx].exp_j0.push_back(page_j0(m, len, pages[i]));
        jobs[ctx].exp_block_only.push_back(!selected[i]);
      end
      if (append && (pages.size() == 0 || pages[pages.size()-1] != qp)) begin
        jobs[ctx].exp_page.push_back(qp);
        jobs[ctx].exp_visit.push_back(0);
        jobs[ctx].exp_tail.push_back(1);
        jobs[ctx].exp_last.push_back(0);
        jobs[ctx].exp_end.push_back(1);
        jobs[ctx].exp_count.push_back(len - 64 * qp);
        jobs[ctx].exp_j0.push_back(J0_NONE);
        jobs[ctx].exp_block_only.push_back(0);
      end else if (!append && pages.size() == 0) begin
        jobs[ctx].exp_page.push_back(-1);
        jobs[ctx].exp_visit.push_back(0);
        jobs[ctx].exp_tail.push_back(0);
        jobs[ctx].exp_last.push_back(0);
        jobs[ctx].exp_end.push_back(1);
        jobs[ctx].exp_count.push_back(-1);
        jobs[ctx].exp_j0.push_back(J0_NONE);
        jobs[ctx].exp_block_only.push_back(0);
      end
    end

    desc = '0;
    desc[84:64] = len[20:0];
    desc[86] = m.tree;
    desc[87] = append;
    desc[367:320] = addr[47:0];
    sched_queue[ctx] = 0;

    @(negedge clk);
    csr_start_valid = 1'b1;
    csr_start_ctx = ctx[1:0];
    csr_start_urgent = urgent;
    csr_start_desc = desc;
    @(negedge clk);
    csr_start_valid  = 1'b0;
    sched_abort[ctx] = 1'b0;
  endtask

  // ============================================================================
  // ---- Memory model: requests and returns ----
  // ============================================================================
  typedef struct {
    int     ctx;
    longint addr;
    int     beats;
    int     user;
    longint due;
    int     beat;
    longint hold_until;
  } burst_t;

  burst_t bursts[$];
  int current_burst = -1;

  always @(negedge clk) begin
    if (rst_n) fetch_rd_ready = ($urandom_range(1, 100) <= fetch_ready_pct);
  end

  // ---- Request check and capture ----
  always @(posedge clk) begin
    if (rst_n && mask_rd_valid && fetch_rd_ready) begin
      burst_t b;
      int ctx;
      longint offset;
      int first;
      ctx = mask_rd_ctx;
      b.ctx = ctx;
      b.addr = mask_rd_addr;
      b.beats = mask_rd_beats;
      b.user = mask_rd_user;
      b.due = cycle + $urandom_range(lat_min, lat_max);
      b.beat = 0;
      b.hold_until = 0;
      if (mask_rd_beats == 0 || mask_rd_beats > 16)
        fail($sformatf("ctx %0d burst of %0d beats", ctx, mask_rd_beats));
      if ((mask_rd_addr >> 12) != ((mask_rd_addr + 64 * mask_rd_beats - 1) >> 12))
        fail($sformatf("ctx %0d burst at %h crosses 4 KiB", ctx, mask_rd_addr));
      if (!jobs[ctx].active || jobs[ctx].len == 0)
        fail($sformatf("ctx %0d read with no job needing it", ctx));
      if (mask_rd_urgent !== jobs[ctx].urgent)
        fail($sformatf("ctx %0d read urgent flag wrong", ctx));
      offset = (mask_rd_addr - jobs[ctx].addr) >> 6;
      if (mask_rd_addr[5:0] != 0 || mask_rd_addr < jobs[ctx].addr)
        fail($sformatf("ctx %0d read address %h", ctx, mask_rd_addr));
      first = int'(offset);
      if (first == 0) begin
        if (jobs[ctx].header_read) fail($sformatf("ctx %0d reads the header twice", ctx));
        jobs[ctx].header_read = 1;
        b.due += header_delay;
      end else if (!jobs[ctx].header_read) begin
        fail($sformatf("ctx %0d reads line %0d before the header", ctx, first));
      end
      // Bursts follow each other from line 0 and end after 16 lines, before
      // a 4 KiB boundary or at the last line.
      begin
        int want_beats;
        want_beats = jobs[ctx].final_line - jobs[ctx].next_line + 1;
        if (want_beats > 16) want_beats = 16;
        if (want_beats > 64 - int'(mask_rd_addr[11:6])) want_beats = 64 - int'(mask_rd_addr[11:6]);
        if (first != jobs[ctx].next_line || mask_rd_user != first[7:0] ||
            mask_rd_beats != want_beats[4:0])
          fail($sformatf(
               "ctx %0d burst of %0d beats from line %0d (user %0d), want %0d from line %0d",
               ctx,
               mask_rd_beats,
               first,
               mask_rd_user,
               want_beats,
               jobs[ctx].next_line
               ));
        jobs[ctx].next_line = first + mask_rd_beats;
        jobs[ctx].burst_beats.push_back(mask_rd_beats);
      end
      for (int i = 0; i < mask_rd_beats; i++) begin
        if (first + i > jobs[ctx].final_line)
          fail($sformatf(
               "ctx %0d reads line %0d, reads 0..%0d", ctx, first + i, jobs[ctx].final_line));
        else if (jobs[ctx].line_read[first+i])
          fail($sformatf("ctx %0d reads line %0d twice", ctx, first + i));
        else jobs[ctx].line_read[first+i] = 1;
      end
      bursts.push_back(b);
    end
  end

  // ---- Returns: any due burst, beats in order, sometimes interleaved ----
  always @(negedge clk) begin
    int ready_list[$];
    ready_list.delete();
    fetch_rd_valid = 1'b0;
    fetch_rd_err   = 1'b0;
    fetch_rd_last  = 1'b0;
    if (rst_n) begin
      for (int i = 0; i < bursts.size(); i++)
      if (bursts[i].due <= cycle && bursts[i].hold_until <= cycle) ready_list.push_back(i);
      if (ready_list.size() > 0) begin
        int pick;
        longint line;
        if (current_burst >= 0 && current_burst < bursts.size() && bursts[current_burst].due <= cycle &&
            bursts[current_burst].hold_until <= cycle &&
            $urandom_range(
                1, 100
            ) > interleave_pct)
          pick = current_burst;
        else pick = ready_list[$urandom_range(0, ready_list.size()-1)];
        line = (bursts[pick].addr >> 6) + bursts[pick].beat;
        fetch_rd_valid = 1'b1;
        fetch_rd_data = read_line(line);
        fetch_rd_err = bad_line.exists(line);
        fetch_rd_ctx = bursts[pick].ctx[1:0];
        fetch_rd_user = bursts[pick].user[7:0];
        fetch_rd_beat = bursts[pick].beat[3:0];
        fetch_rd_last = (bursts[pick].beat == bursts[pick].beats - 1);
        // line 1 of a tree job is held back after the header on request
        if (rows_delay > 0 && bursts[pick].user == 0 && bursts[pick].beat == 0 &&
            jobs[bursts[pick].ctx].tree)
          bursts[pick].hold_until = cycle + rows_delay;
        bursts[pick].beat++;
        current_burst = pick;
        if (fetch_rd_last) begin
          bursts.delete(pick);
          current_burst = -1;
        end
      end
    end
  end

  // ============================================================================
  // ---- Token consumer, credits and gap measurement ----
  // ============================================================================
  always @(negedge clk) begin
    if (rst_n) ptw_pg_ready = ($urandom_range(1, 100) <= ready_pct);
  end

  // Pops from the scheduler's page queues. A queue of an aborted job is
  // dropped, not popped.
  always @(negedge clk) begin
    sched_pgq_pop = 1'b0;
    if (rst_n && $urandom_range(1, 100) <= pop_pct) begin
      int start;
      int c;
      start = $urandom_range(0, CTX - 1);
      for (int i = 0; i < CTX; i++) begin
        c = (start + i) % CTX;
        if (!sched_pgq_pop && sched_queue[c] > 0 && jobs[c].active && !jobs[c].aborted && !jobs[c].error_seen) begin
          sched_pgq_pop = 1'b1;
          sched_pgq_pop_ctx = c[1:0];
        end
      end
    end
  end

  // Gap: cycles since the context's last token in which the output was
  // ready, the context had credit and no other context's token moved. The
  // credit is counted before this cycle's pop, which the generator can
  // only use in the next cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        bit moved_other;
        moved_other = mask_pg_valid && ptw_pg_ready && (mask_pg_ctx != c);
        if (jobs[c].gap_open && ptw_pg_ready && !moved_other && sched_queue[c] < CREDITS)
          jobs[c].gap++;
      end
    end
    if (rst_n && mask_pg_valid && ptw_pg_ready) begin
      int c;
      int n;
      c = mask_pg_ctx;
      tokens_seen++;
      if (jobs[c].tree) tree_tokens++;
      if (mask_pg_block_only) block_only_tokens++;
      if (!jobs[c].active || jobs[c].finished) begin
        fail($sformatf("ctx %0d token with no job running", c));
      end else if (jobs[c].aborted) begin
        // a token already in flight may still leave after the abort
        if (jobs[c].got < jobs[c].exp_page.size() && mask_pg_page != jobs[c].exp_page[jobs[c].got] &&
            jobs[c].exp_visit[jobs[c].got])
          fail($sformatf("ctx %0d token after abort is not the next page", c));
        jobs[c].got++;
      end else begin
        n = jobs[c].got;
        if (sched_queue[c] >= CREDITS) fail($sformatf("ctx %0d token without credit", c));
        if (!mask_setup_done[c]) fail($sformatf("ctx %0d token before setup done", c));
        if (n >= jobs[c].exp_page.size()) begin
          fail($sformatf("ctx %0d extra token page %0d", c, mask_pg_page));
        end else begin
          if ((jobs[c].exp_page[n] >= 0 && mask_pg_page != jobs[c].exp_page[n]) ||
              mask_pg_idx != n[14:0] && jobs[c].exp_visit[n] ||
              mask_pg_visit != jobs[c].exp_visit[n] || mask_pg_tail != jobs[c].exp_tail[n] ||
              mask_pg_last != jobs[c].exp_last[n] || mask_pg_end != jobs[c].exp_end[n] ||
              (jobs[c].exp_count[n] >= 0 && mask_pg_count != jobs[c].exp_count[n]) ||
              $signed(
                  mask_pg_j0
              ) != jobs[c].exp_j0[n] || mask_pg_block_only != jobs[c].exp_block_only[n])
            fail($sformatf(
                 "ctx %0d token %0d: got page %0d idx %0d count %0d v%0d l%0d t%0d e%0d j0 %0d b%0d, want page %0d count %0d v%0d l%0d t%0d e%0d j0 %0d b%0d",
                 c,
                 n,
                 mask_pg_page,
                 mask_pg_idx,
                 mask_pg_count,
                 mask_pg_visit,
                 mask_pg_last,
                 mask_pg_tail,
                 mask_pg_end,
                 $signed(
                     mask_pg_j0
                 ),
                 mask_pg_block_only,
                 jobs[c].exp_page[n],
                 jobs[c].exp_count[n],
                 jobs[c].exp_visit[n],
                 jobs[c].exp_last[n],
                 jobs[c].exp_tail[n],
                 jobs[c].exp_end[n],
                 jobs[c].exp_j0[n],
                 jobs[c].exp_block_only[n]
                 ));
          if (!jobs[c].exp_visit[n] && (mask_pg_idx != (jobs[c].exp_visit.size() - 1)))
            fail($sformatf("ctx %0d closing token idx %0d", c, mask_pg_idx));
        end
        if (jobs[c].gap_open) begin
          if (jobs[c].gap > worst_gap) worst_gap = jobs[c].gap;
          if (jobs[c].gap > GAP_LIMIT)
            fail($sformatf("ctx %0d gap of %0d cycles before token %0d", c, jobs[c].gap, n));
        end
        jobs[c].gap = 0;
        jobs[c].gap_open = !mask_pg_end;
        jobs[c].got++;
        if (mask_pg_end) jobs[c].finished = 1;
        if (jobs[c].abort_planned && jobs[c].got == jobs[c].abort_after) begin
          jobs[c].aborted  = 1;
          jobs[c].gap_open = 0;
        end
      end
      sched_queue[c]++;
    end
    if (rst_n && sched_pgq_pop) sched_queue[sched_pgq_pop_ctx]--;
  end

  // abort raised in the cycle after the planned token
  always @(negedge clk) begin
    for (int c = 0; c < CTX; c++)
    if (jobs[c].active && jobs[c].aborted && !jobs[c].finished) sched_abort[c] = 1'b1;
  end

  // ---- Errors ----
  always @(posedge clk) begin
    if (rst_n && mask_err_valid) begin
      int c;
      c = mask_err_ctx;
      if (!jobs[c].active || jobs[c].error_seen)
        fail($sformatf("ctx %0d unexpected or repeated error", c));
      else if (jobs[c].expect_hdr_err) begin
        if (mask_err_code != jobs[c].hdr_code || mask_err_rank != RANK_HEADER)
          fail($sformatf("ctx %0d header error code %0d rank %h", c, mask_err_code, mask_err_rank));
      end else if (jobs[c].expect_leaf_err) begin
        if (mask_err_code != ST_BUSERR || mask_err_rank != RANK_LEAVES)
          fail($sformatf("ctx %0d leaf error code %0d rank %h", c, mask_err_code, mask_err_rank));
      end else
        fail($sformatf(
             "ctx %0d error %0d not expected, header %h",
             c,
             mask_err_code,
             memory[jobs[c].addr>>6][255:0]
             ));
      jobs[c].error_seen = 1;
      jobs[c].finished = 1;
      sched_abort[c] = 1'b1;
    end
  end

  // ---- Row words ----
  always @(posedge clk) begin
    if (rst_n && mask_tree_valid) begin
      int c;
      c = mask_tree_ctx;
      if (!jobs[c].active || !jobs[c].tree)
        fail($sformatf("ctx %0d row words without a tree job", c));
      else if (jobs[c].rows_seen) fail($sformatf("ctx %0d row words twice", c));
      else if (mask_setup_done[c]) fail($sformatf("ctx %0d row words after setup done", c));
      else if (mask_tree_rows !== memory[(jobs[c].addr>>6)+1][255:0])
        fail($sformatf(
             "ctx %0d row words %h, want line 1 %h",
             c,
             mask_tree_rows,
             memory[(jobs[c].addr>>6)+1][255:0]
             ));
      jobs[c].rows_seen = 1;
      rows_passed++;
    end
  end

  // ============================================================================
  // ---- Job completion ----
  // ============================================================================
  task automatic wait_idle(int ctx, int limit = 400000);
    int waited = 0;
    while (jobs[ctx].active) begin
      @(posedge clk);
      waited++;
      if (jobs[ctx].finished || jobs[ctx].aborted) begin
        if (!mask_ctx_busy[ctx] && sched_queue[ctx] == 0 || jobs[ctx].aborted && !mask_ctx_busy[ctx]) begin
          repeat (2) @(posedge clk);
          if (mask_ctx_busy[ctx]) continue;
          close_job(ctx);
        end
      end
      if (waited > limit) begin
        fail($sformatf(
             "ctx %0d job stuck: %0d of %0d tokens, busy %0d",
             ctx,
             jobs[ctx].got,
             jobs[ctx].exp_page.size(),
             mask_ctx_busy[ctx]
             ));
        close_job(ctx);
      end
    end
  endtask

  task automatic close_job(int ctx);
    if (!jobs[ctx].aborted) begin
      if ((jobs[ctx].expect_hdr_err || jobs[ctx].expect_leaf_err) && !jobs[ctx].error_seen)
        fail($sformatf("ctx %0d expected error not reported", ctx));
      if (!jobs[ctx].expect_hdr_err && !jobs[ctx].expect_leaf_err) begin
        if (jobs[ctx].got != jobs[ctx].exp_page.size())
          fail($sformatf(
               "ctx %0d got %0d tokens, want %0d", ctx, jobs[ctx].got, jobs[ctx].exp_page.size()));
        if (!mask_setup_done[ctx]) fail($sformatf("ctx %0d setup not done", ctx));
        for (int i = 0; i <= jobs[ctx].final_line && jobs[ctx].len > 0; i++)
        if (!jobs[ctx].line_read[i]) fail($sformatf("ctx %0d line %0d never read", ctx, i));
      end
      if (jobs[ctx].error_seen && mask_setup_done[ctx])
        fail($sformatf("ctx %0d setup done after error", ctx));
    end
    if (jobs[ctx].rows_seen != jobs[ctx].expect_rows)
      fail($sformatf("ctx %0d row words %0s", ctx, jobs[ctx].rows_seen ? "not expected" : "missing"
           ));
    jobs[ctx].active = 0;
    jobs_done++;
  endtask

  // ============================================================================
  // ---- Scenarios ----
  // ============================================================================
  function automatic mask_t empty_mask();
    mask_t m;
    m = random_mask(1, 0);
    m.win_en = 0;
    m.n = 0;
    m.g = 0;
    m.bitmap = 0;
    m.summary = '0;
    for (int i = 0; i < 8; i++) m.global_high[i] = '0;
    return m;
  endfunction

  task automatic run_one(int ctx, int len, bit append, mask_t m, longint err_line = -1,
                         int abort_after = -1, longint err_line2 = -1, int offset = -1);
    start_job(ctx, len, append, $urandom_range(0, 1), m, err_line, abort_after, err_line2, offset);
    wait_idle(ctx);
  endtask

  // ============================================================================
  // ---- Tree masks ----
  // ============================================================================
  // A one-node tree job at query page qp with its descriptor at a given
  // offset in a 4 KiB page, against the burst table of the specification
  task automatic run_bursts(int ctx, int qp, int offset, int want[$]);
    mask_t m;
    m = with_tree(empty_mask(), 1);
    run_one(ctx, 64 * qp + 1, 0, m, -1, -1, -1, offset);
    if (jobs[ctx].burst_beats != want)
      fail($sformatf(
           "qp %0d at offset %0d: bursts of %p beats, want %p",
           qp,
           offset,
           jobs[ctx].burst_beats,
           want
           ));
  endtask

  task automatic directed_tree();
    mask_t m;

    // block inside the query page, alone and selected by the window
    m = with_tree(empty_mask(), 5);
    run_one(0, 64 * 10 + 20, 0, m);
    m.win_en = 1;
    m.w = 0;
    run_one(1, 64 * 10 + 20, 1, m);
    m = with_tree(empty_mask(), 16);
    run_one(2, 64 * 7 + 16, 1, m);

    // block across a page boundary, each page selected or not
    m = with_tree(empty_mask(), 16);
    run_one(3, 64 * 10 + 5, 0, m);
    run_one(0, 64 * 10 + 5, 1, m);
    m.win_en = 1;
    m.w = 0;
    run_one(1, 64 * 10 + 5, 0, m);
    m.w = 1;
    run_one(2, 64 * 10 + 5, 1, m);
    m.w = 40;
    run_one(3, 64 * 10 + 5, 0, m);
    m.win_en = 0;
    m.g = 1;
    m.globals[0] = 9;
    run_one(0, 64 * 10 + 5, 0, m);
    m.g = 0;
    m.bitmap = 1;
    m.summary[0] = 1;
    m.leaf_by_group[0] = 64'h0000_0000_0000_0201;
    run_one(1, 64 * 10 + 5, 1, m);
    m = with_tree(empty_mask(), 2);
    run_one(2, 64 * 300 + 1, 0, m);
    m.n = 1;
    m.d = 1;
    run_one(3, 64 * 300 + 1, 1, m);

    // the whole context is the block, and a block from page 0 into page 1
    m = with_tree(empty_mask(), 7);
    run_one(0, 7, 1, m);
    m = with_tree(empty_mask(), 16);
    run_one(1, 16, 0, m);
    run_one(2, 65, 1, m);
    m = with_tree(empty_mask(), 1);
    run_one(3, 1, 0, m);

    // a mask that selects neither block page
    m = with_tree(empty_mask(), 12);
    m.n = 3;
    m.d = 5;
    m.g = 2;
    m.globals[0] = 3;
    m.globals[1] = 0;
    run_one(0, 64 * 40 + 4, 0, m);
    m.bitmap = 1;
    m.summary[0] = 1;
    m.leaf_by_group[0] = 64'h8000_0000_0000_0110;
    run_one(1, 64 * 40 + 4, 1, m);
    m = with_tree(empty_mask(), 9);
    m.bitmap = 1;
    m.summary = '1;
    for (int i = 0; i < 256; i++) m.leaf_by_group[i] = 64'd1 << (i % 61);
    run_one(2, LEN_MAX, 0, m, -1, -1, -1, 3968);
    m.leaf_by_group[255] = 64'hC000_0000_0000_0000;
    run_one(3, LEN_MAX, 1, m, -1, -1, -1, 0);

    // line addresses and bursts
    run_bursts(0, 511, 0, '{3});
    run_bursts(1, 511, 3968, '{2, 1});
    run_bursts(2, 512, 0, '{4});
    run_bursts(3, 512, 3968, '{2, 2});
    run_bursts(0, 16383, 0, '{16, 16, 2});
    run_bursts(1, 16383, 3968, '{2, 16, 16});

    // SLVERR on line 1: alone, over a failed check, with line 0, and with a
    // needed leaf line, also when that leaf line returns before the header
    m = with_tree(random_mask(640, 0), 4);
    run_one(2, 640, 1, m, 1);
    m.rsvd2 = 64'h1;
    run_one(3, 640, 0, m, 1);
    m = with_tree(empty_mask(), 4);
    run_one(0, 640, 0, m, 0, -1, 1);
    m = with_tree(random_mask(LEN_MAX, 3), 3);
    run_one(1, LEN_MAX, 1, m, 1, -1, 2);
    header_delay = 300;
    m = with_tree(random_mask(LEN_MAX, 3), 6);
    run_one(2, LEN_MAX, 0, m, 1, -1, 3, 3968);
    m = with_tree(random_mask(LEN_MAX, 3), 6);
    run_one(3, LEN_MAX, 1, m, 2, -1, -1, 3968);
    m = with_tree(random_mask(64 * 600, 0), 6);
    run_one(0, 64 * 600, 1, m, 3, -1, -1, 3968);
    header_delay = 0;

    // line 1 well behind the header: a good header, a failed check, a bad
    // T, SLVERR on line 1, and leaf lines in and out of need while it waits
    rows_delay = 40;
    m = with_tree(random_mask(LEN_MAX, 3), 8);
    run_one(1, LEN_MAX, 1, m, -1, -1, -1, 3968);
    m.rsvd0 = 6'h01;
    run_one(2, LEN_MAX, 0, m, -1, -1, -1, 3968);
    m = with_tree(empty_mask(), 0);
    run_one(3, 640, 1, m);
    m = with_tree(random_mask(LEN_MAX, 3), 8);
    run_one(0, LEN_MAX, 0, m, 1, -1, 5, 3968);
    m = with_tree(random_mask(LEN_MAX, 3), 8);
    run_one(1, LEN_MAX, 1, m, 3, -1, -1, 3968);
    m = with_tree(random_mask(LEN_MAX, 3), 8);
    run_one(2, LEN_MAX, 0, m, 33, -1, -1, 3968);
    m = with_tree(random_mask(64 * 700, 0), 2);
    run_one(3, 64 * 700, 1, m, 3, -1, -1, 3968);
    rows_delay = 0;

    // each bad T, the legal edges beside them, and T without TREE
    m = with_tree(empty_mask(), 0);
    run_one(1, 640, 0, m);
    m = with_tree(empty_mask(), 17);
    run_one(2, 640, 1, m);
    m = with_tree(empty_mask(), 31);
    run_one(3, 640, 0, m);
    m = with_tree(empty_mask(), 4);
    run_one(0, 3, 1, m);
    m = with_tree(empty_mask(), 16);
    run_one(1, 15, 0, m);
    m = with_tree(empty_mask(), 6);
    run_one(2, 6, 0, m);
    m   = empty_mask();
    m.t = 5;
    run_one(3, 640, 0, m);
    m = with_tree(empty_mask(), 3);
    m.rsvd1[5] = 1'b1;
    run_one(0, 640, 0, m);
    m = with_tree(empty_mask(), 3);
    m.rsvd1[27] = 1'b1;
    run_one(1, 640, 0, m);
    m = with_tree(empty_mask(), 0);
    run_one(2, 640, 0, m, 1);
    m = with_tree(random_mask(LEN_MAX, 3), 20);
    run_one(3, LEN_MAX, 0, m, 2);

    // abort in mid stream
    m = with_tree(empty_mask(), 16);
    m.win_en = 1;
    m.w = 255;
    run_one(0, 300 * 64 + 3, 0, m, -1, 10);
  endtask

  task automatic directed();
    mask_t  m;
    longint t0;

    // zero length: one closing token and no read
    m = random_mask(1, 2);
    run_one(0, 0, 0, m);

    // one bitmap bit at the last page of a full context
    m = empty_mask();
    m.bitmap = 1;
    m.summary[255] = 1;
    m.leaf_by_group[255] = 64'h8000_0000_0000_0000;
    t0 = cycle;
    run_one(1, LEN_MAX, 0, m);
    $display("single last-page bit: job took %0d cycles", cycle - t0);

    // the same with leaves for every summary bit, only the last set
    m = empty_mask();
    m.bitmap = 1;
    m.summary = '1;
    m.leaf_by_group[255] = 64'h8000_0000_0000_0000;
    run_one(2, LEN_MAX, 1, m);

    // window 0 and 255
    m = empty_mask();
    m.win_en = 1;
    m.w = 0;
    run_one(3, 1000 * 64 + 5, 0, m);
    m.w = 255;
    run_one(0, 1000 * 64, 1, m);
    m.w = 255;
    run_one(1, 100 * 64 + 1, 0, m);

    // dilated 64 pages at D 1 and D 64
    m   = empty_mask();
    m.n = 64;
    m.d = 1;
    run_one(2, LEN_MAX, 0, m);
    m.d = 64;
    run_one(3, LEN_MAX, 1, m);
    run_one(0, 30 * 64 * 64 + 17, 0, m);
    m.d = 7;
    run_one(1, 100 * 64, 0, m);

    // globals duplicated and above qp
    m = empty_mask();
    m.g = 8;
    m.globals = '{5, 5, 300, 2, 299, 5, 16383, 0};
    run_one(2, 200 * 64, 0, m);
    run_one(3, 300 * 64 + 1, 1, m);

    // append with nothing visited, and nothing at all
    m = empty_mask();
    run_one(0, 77, 1, m);
    run_one(1, 77, 0, m);
    run_one(2, 64, 1, m);

    // header checks
    m = empty_mask();
    m.rsvd0 = 6'h04;
    run_one(0, 640, 0, m);
    m = empty_mask();
    m.rsvd1 = 28'h0000100;
    run_one(1, 640, 0, m);
    m = empty_mask();
    m.rsvd2 = 64'h8000_0000_0000_0000;
    run_one(2, 640, 0, m);
    m   = empty_mask();
    m.n = 65;
    m.d = 1;
    run_one(3, 640, 0, m);
    m   = empty_mask();
    m.n = 1;
    m.d = 0;
    run_one(0, 640, 0, m);
    m   = empty_mask();
    m.n = 1;
    m.d = 65;
    run_one(1, 640, 0, m);
    m = empty_mask();
    m.n = 0;
    m.d = 200;
    m.win_en = 1;
    m.w = 3;
    run_one(2, 640, 0, m);
    m   = empty_mask();
    m.g = 9;
    run_one(3, 640, 0, m);
    m = empty_mask();
    m.g = 3;
    m.globals[1] = 16384;
    run_one(0, 640, 0, m);
    m = empty_mask();
    m.g = 2;
    m.globals[0] = 1;
    m.globals[1] = 2;
    m.global_high[5] = 16'hFFFF;
    run_one(1, 640, 1, m);

    // read errors: header, leaf line 1 needed and not needed, a later line
    m = random_mask(LEN_MAX, 3);
    run_one(2, LEN_MAX, 0, m, 0);
    m = random_mask(LEN_MAX, 3);
    run_one(3, LEN_MAX, 0, m, 1);
    m = random_mask(640, 0);
    run_one(0, 640, 0, m, 1);
    m = random_mask(LEN_MAX, 3);
    run_one(1, LEN_MAX, 0, m, 20);
    m = random_mask(LEN_MAX, 3);
    run_one(2, LEN_MAX, 0, m, 32);

    // read errors on leaf lines that return before the header, needed and not
    header_delay = 300;
    m = random_mask(LEN_MAX, 3);
    run_one(3, LEN_MAX, 0, m, 25);
    m = random_mask(LEN_MAX, 3);
    run_one(0, LEN_MAX, 1, m, 17);
    m = empty_mask();
    m.bitmap = 1;
    m.summary[3] = 1;
    m.summary[250] = 1;
    m.leaf_by_group[3] = 64'h10;
    m.leaf_by_group[250] = 64'h8000_0000_0000_0001;
    run_one(1, LEN_MAX, 0, m, 20);
    run_one(2, 250 * 64 * 64 + 1, 1, m, 32);
    m = random_mask(LEN_MAX, 2);
    run_one(3, LEN_MAX, 0, m);
    m = empty_mask();
    m.bitmap = 1;
    m.summary = '1;
    for (int i = 0; i < 256; i++) m.leaf_by_group[i] = '0;
    m.leaf_by_group[200] = 64'hFFFF_0000_0000_0000;
    run_one(0, (200 * 64 + 20) * 64 + 3, 0, m);
    m.leaf_by_group[200] = 64'hFFFF_0000_0000_0001;
    run_one(1, (200 * 64 + 20) * 64 + 3, 1, m);
    header_delay = 0;

    // zero leaves under set summary bits, qp in the middle of a group
    m = empty_mask();
    m.bitmap = 1;
    m.summary = '1;
    for (int i = 0; i < 256; i++) m.leaf_by_group[i] = '0;
    m.leaf_by_group[3]   = 64'h1;
    m.leaf_by_group[200] = 64'hFFFF_0000_0000_0001;
    m.leaf_by_group[201] = 64'h1;
    run_one(3, (200 * 64 + 20) * 64 + 3, 1, m);

    // LEN at multiples of 64 and one past
    m = random_mask(64 * 64, 2);
    run_one(0, 64 * 64, 0, m);
    run_one(1, 64 * 64 + 1, 1, m);
    run_one(2, 64, 0, m);
    run_one(3, 1, 1, m);

    // abort in mid stream
    m = empty_mask();
    m.win_en = 1;
    m.w = 255;
    run_one(0, 300 * 64, 0, m, -1, 10);
  endtask

  task automatic random_jobs(int count, int len_max, int seed_density);
    int started = 0;
    int ctx;
    bit any_idle;
    while (started < count) begin
      any_idle = 0;
      for (int c = 0; c < CTX; c++) if (!jobs[c].active) any_idle = 1;
      if (!any_idle) begin
        @(posedge clk);
        for (int c = 0; c < CTX; c++) begin
          if (jobs[c].active && (jobs[c].finished || jobs[c].aborted) && !mask_ctx_busy[c] &&
              (sched_queue[c] == 0 || jobs[c].aborted))
            close_job(c);
        end
        continue;
      end
      ctx = $urandom_range(0, CTX - 1);
      if (jobs[ctx].active) continue;
      begin
        mask_t m;
        int len;
        longint err_line = -1;
        int abort_after = -1;
        int density = (seed_density >= 0) ? seed_density : $urandom_range(0, 3);
        len = ($urandom_range(0, 9) == 0) ? 64 * $urandom_range(0, len_max / 64) :
            $urandom_range(0, len_max);
        if (len > LEN_MAX) len = LEN_MAX;
        m = random_mask(len, density);
        if (len > 0 && (len - 1) / 64 > 2000 && density >= 2) begin
          // keep long dense jobs short in tokens
          for (int i = 0; i < 256; i++)
          m.leaf_by_group[i] &= {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
        end
        if (len > 0 && $urandom_range(1, 100) <= tree_pct) begin
          int t = $urandom_range(1, (len < 16) ? len : 16);
          if ($urandom_range(0, 15) == 0) t = $urandom_range(0, 1) ? 0 : $urandom_range(17, 31);
          m = with_tree(m, t);
        end
        if ($urandom_range(0, 15) == 0) m.rsvd1[$urandom_range(0, 27)] = 1;
        if ($urandom_range(0, 15) == 0) err_line = $urandom_range(0, 6);
        if ($urandom_range(0, 15) == 0) abort_after = $urandom_range(1, 8);
        // LEN 0 with APPEND is a bad job descriptor and never starts
        start_job(ctx, len, (len > 0) && $urandom_range(0, 1), $urandom_range(0, 3) == 0, m,
                  err_line, abort_after);
        started++;
      end
    end
    for (int c = 0; c < CTX; c++) if (jobs[c].active) wait_idle(c);
  endtask

  // ============================================================================
  // ---- Bitmap jobs decoding side by side ----
  // ============================================================================
  // Summary bits set at random up to the query page's group, which is
  // always set. Leaves hold single pages: every leaf when spread is 0,
  // otherwise only spread leaves and the query page's.
  function automatic mask_t single_page_mask(int len, int summary_bits, int spread);
    mask_t m;
    int qp = (len - 1) / 64;
    int top = qp / 64;
    int placed = 1;
    int group;
    m = empty_mask();
    m.bitmap = 1;
    m.win_en = $urandom_range(0, 1);
    m.w = $urandom_range(0, 8);
    m.summary[top] = 1;
    while (placed < summary_bits && placed <= top) begin
      group = $urandom_range(0, top);
      if (!m.summary[group]) begin
        m.summary[group] = 1;
        placed++;
      end
    end
    for (int i = 0; i <= top; i++) begin
      if (m.summary[i] && i != top && spread == 0) m.leaf_by_group[i] = 64'd1 << $urandom_range(0, 63);
    end
    for (int i = 0; i < spread; i++) begin
      do group = $urandom_range(0, top - 1); while (!m.summary[group] && top > 0);
      if (top > 0) m.leaf_by_group[group] = 64'd1 << $urandom_range(0, 63);
    end
    m.leaf_by_group[top] = 64'd1 << (qp % 64);
    return m;
  endfunction

  // Four jobs per round, started in adjacent cycles on a memory that
  // returns lines 2 to 60 cycles late and interleaves bursts freely. The
  // first round has the shapes of four long jobs of one decode step.
  task automatic bitmap_gap_jobs(int rounds);
    mask_t m;
    int len;
    int shape;
    lat_min = 2;
    lat_max = 60;
    ready_pct = 100;
    pop_pct = 100;
    fetch_ready_pct = 100;
    for (int round = 0; round < rounds; round++) begin
      interleave_pct = $urandom_range(20, 100);
      for (int c = 0; c < CTX; c++) begin
        len = $urandom_range(1048518, 1048552);
        shape = (round == 0) ? c : $urandom_range(0, 4);
        case (shape)
          0: m = single_page_mask(len, 88, 3);
          1: begin
            m = single_page_mask(len, 256, 0);
            for (int i = 0; i < 255; i++) m.leaf_by_group[i] = '0;
          end
          2: m = single_page_mask(len, 1, 0);
          3: m = with_tree(single_page_mask(len, 91, $urandom_range(3, 60)), $urandom_range(1, 16));
          default: m = single_page_mask(len, $urandom_range(2, 256), 0);
        endcase
        start_job(c, len, $urandom_range(0, 1), c == 0, m);
      end
      for (int c = 0; c < CTX; c++) wait_idle(c);
    end
    tree_pct = 25;
    interleave_pct = 20;
  endtask

  // ============================================================================
  // ---- Main ----
  // ============================================================================
  initial begin
    csr_start_valid = 1'b0;
    csr_start_ctx = '0;
    csr_start_urgent = 1'b0;
    csr_start_alone  = 1'b0;
    csr_start_desc = '0;
    fetch_rd_ready = 1'b0;
    fetch_rd_valid = 1'b0;
    fetch_rd_data = '0;
    fetch_rd_err = 1'b0;
    fetch_rd_last = 1'b0;
    fetch_rd_ctx = '0;
    fetch_rd_user = '0;
    fetch_rd_beat = '0;
    ptw_pg_ready = 1'b0;
    sched_pgq_pop = 1'b0;
    sched_pgq_pop_ctx = '0;
    sched_abort = '0;
    for (int c = 0; c < CTX; c++) jobs[c] = fresh_job();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("bitmap_gap")) begin
      bitmap_gap_jobs(24);
      $display("jobs %0d, tokens %0d, worst gap %0d cycles (limit %0d)", jobs_done, tokens_seen,
               worst_gap, GAP_LIMIT);
      finish_run();
    end

    // directed, full speed then with backpressure
    directed();
    directed_tree();
    $display("directed at full speed: worst gap %0d", worst_gap);
    ready_pct = 60;
    fetch_ready_pct = 50;
    pop_pct = 40;
    lat_max = 200;
    directed();
    directed_tree();
    $display("directed with backpressure: worst gap %0d", worst_gap);

    // random, small contexts, four at a time
    ready_pct = 100;
    pop_pct = 100;
    fetch_ready_pct = 80;
    lat_max = 60;
    random_jobs(150, 64 * 64 * 2, -1);
    ready_pct = 70;
    pop_pct   = 50;
    random_jobs(150, 64 * 64 * 2, -1);

    // random, full size
    ready_pct = 90;
    pop_pct   = 90;
    lat_max   = 300;
    random_jobs(24, LEN_MAX, 1);
    random_jobs(8, LEN_MAX, 2);

    // tree jobs only, with their mask bursts returning side by side, so that
    // line 1 of several contexts arrives in adjacent cycles
    tree_pct = 100;
    interleave_pct = 90;
    lat_min = 1;
    lat_max = 6;
    random_jobs(150, 64 * 64 * 2, -1);
    tree_pct = 25;
    interleave_pct = 20;
    lat_max = 300;

    $display("jobs %0d, tokens %0d, worst gap %0d cycles (limit %0d)", jobs_done, tokens_seen,
             worst_gap, GAP_LIMIT);
    $display("tree jobs %0d, their tokens %0d, block-only tokens %0d, row words passed %0d",
             tree_jobs, tree_tokens, block_only_tokens, rows_passed);
    finish_run();
  end

  task automatic finish_run();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_aw_mask failed");
    end
  endtask

  // ---- Watchdog ----
  // 1,000,000 cycles: the longest run (+bitmap_gap) ends near 65,300
  initial begin
    #(64'd10_000_000);
    $display("TEST FAILED (timeout)");
    $fatal(1, "tb_aw_mask timeout");
  end

endmodule
