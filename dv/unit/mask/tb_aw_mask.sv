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

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic           rst_n;

  // ---- DUT ports ----
  logic           csr_start_valid;
  logic [    1:0] csr_start_ctx;
  logic           csr_start_urgent;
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
  logic           sched_pgq_pop;
  logic [    1:0] sched_pgq_pop_ctx;
  logic [CTX-1:0] sched_abort;
  logic           mask_err_valid;
  logic [    1:0] mask_err_ctx;
  logic [    1:0] mask_err_code;
  logic [   19:0] mask_err_rank;
  logic [CTX-1:0] mask_setup_done;
  logic [CTX-1:0] mask_ctx_busy;

  aw_mask #(
      .VARIANT(0)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_start_valid  (csr_start_valid),
      .csr_start_ctx    (csr_start_ctx),
      .csr_start_urgent (csr_start_urgent),
      .csr_start_desc   (csr_start_desc),
      .mask_rd_valid    (mask_rd_valid),
      .fetch_rd_ready   (fetch_rd_ready),
      .mask_rd_addr     (mask_rd_addr),
      .mask_rd_beats    (mask_rd_beats),
      .mask_rd_ctx      (mask_rd_ctx),
      .mask_rd_urgent   (mask_rd_urgent),
      .mask_rd_user     (mask_rd_user),
      .fetch_rd_valid   (fetch_rd_valid),
      .fetch_rd_data    (fetch_rd_data),
      .fetch_rd_err     (fetch_rd_err),
      .fetch_rd_last    (fetch_rd_last),
      .fetch_rd_ctx     (fetch_rd_ctx),
      .fetch_rd_user    (fetch_rd_user),
      .fetch_rd_beat    (fetch_rd_beat),
      .mask_pg_valid    (mask_pg_valid),
      .ptw_pg_ready     (ptw_pg_ready),
      .mask_pg_ctx      (mask_pg_ctx),
      .mask_pg_page     (mask_pg_page),
      .mask_pg_idx      (mask_pg_idx),
      .mask_pg_count    (mask_pg_count),
      .mask_pg_visit    (mask_pg_visit),
      .mask_pg_last     (mask_pg_last),
      .mask_pg_tail     (mask_pg_tail),
      .mask_pg_end      (mask_pg_end),
      .sched_pgq_pop    (sched_pgq_pop),
      .sched_pgq_pop_ctx(sched_pgq_pop_ctx),
      .sched_abort      (sched_abort),
      .mask_err_valid   (mask_err_valid),
      .mask_err_ctx     (mask_err_ctx),
      .mask_err_code    (mask_err_code),
      .mask_err_rank    (mask_err_rank),
      .mask_setup_done  (mask_setup_done),
      .mask_ctx_busy    (mask_ctx_busy)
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
  int header_delay = 0;
  int worst_gap = 0;
  int jobs_done = 0;
  int tokens_seen = 0;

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
    bit     active;
    bit     finished;
    int     len;
    bit     append;
    bit     urgent;
    longint addr;
    int     qp;
    // header
    bit     good;
    bit     expect_hdr_err;
    bit     expect_leaf_err;
    int     leaf_lines;
    int     final_line;
    // expected tokens
    int     exp_page[$];
    bit     exp_visit[$];
    bit     exp_tail[$];
    bit     exp_end[$];
    bit     exp_last[$];
    int     exp_count[$];
    int     got;
    bit     line_read[64];
    bit     header_read;
    bit     error_seen;
    bit     aborted;
    bit     abort_planned;
    int     abort_after;
    longint last_token_cycle;
    int     gap;
    bit     gap_open;
    longint start_cycle;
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

  function automatic bit header_valid(mask_t m);
    if (m.rsvd0 != 0 || m.rsvd1 != 0 || m.rsvd2 != 0) return 0;
    if (m.n > 64) return 0;
    if (m.n > 0 && (m.d == 0 || m.d > 64)) return 0;
    if (m.g > 8) return 0;
    for (int i = 0; i < m.g && i < 8; i++) if (global_field(m, i) >= 16384) return 0;
    return 1;
  endfunction

  // Visited pages from the rule: every page 0..qp tested against each source.
  function automatic void visited_pages(mask_t m, int len, ref int pages[$]);
    int qp;
    bit hit;
    pages.delete();
    if (len == 0) return;
    qp = (len - 1) / PAGE_TOKENS;
    for (int p = 0; p <= qp; p++) begin
      hit = 0;
      if (m.win_en && (qp - m.w <= p)) hit = 1;
      for (int k = 1; k <= m.n; k++) if (p == qp - k * m.d) hit = 1;
      for (int i = 0; i < m.g; i++) if (p == global_field(m, i)) hit = 1;
      if (m.bitmap && m.summary[p/64] && m.leaf_by_group[p/64][p%64]) hit = 1;
      if (hit) pages.push_back(p);
    end
  endfunction

  function automatic int leaves_needed(mask_t m, int qp);
    int count = 0;
    if (!m.bitmap) return 0;
    for (int i = 0; i <= qp / 64; i++) if (m.summary[i]) count++;
    return count;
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
    for (int i = 0; i < 8; i++) begin
      line0[64+16*i+:16] = m.global_high[i] | 16'(m.globals[i]);
    end
    line0[255:192] = m.rsvd2;
    line0[511:256] = m.summary;
    memory[base_line] = line0;
    k = 0;
    for (int i = 0; i < 33; i++) memory[base_line+1+i] = read_line(-1);
    for (int i = 0; i < 256; i++) begin
      if (m.summary[i]) begin
        line = memory[base_line+1+k/8];
        line[64*(k%8)+:64] = m.leaf_by_group[i];
        memory[base_line+1+k/8] = line;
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
    return m;
  endfunction

  // ============================================================================
  // ---- Driving a start ----
  // ============================================================================
  longint next_region = 64'h0000_1000_0000;

  task automatic start_job(int ctx, int len, bit append, bit urgent, mask_t m,
                           longint err_line = -1, int abort_after = -1);
    int pages[$];
    int qp;
    int k;
    longint addr;
    logic [511:0] desc;

    // Regions are 8 KiB apart with a random 128-byte offset, so a
    // descriptor sometimes crosses a 4 KiB boundary.
    addr = next_region + 128 * $urandom_range(0, 31) +
        (($urandom_range(0, 1) == 0) ? 4096 - 128 * $urandom_range(1, 8) : 0);
    next_region += 64'h4000;
    write_mask(m, addr);
    if (err_line >= 0) bad_line[(addr>>6)+err_line] = 1;

    jobs[ctx] = fresh_job();
    jobs[ctx].active = 1;
    jobs[ctx].len = len;
    jobs[ctx].append = append;
    jobs[ctx].urgent = urgent;
    jobs[ctx].addr = addr;
    jobs[ctx].start_cycle = cycle;
    jobs[ctx].abort_planned = (abort_after >= 0);
    jobs[ctx].abort_after = abort_after;
    qp = (len > 0) ? (len - 1) / 64 : 0;
    jobs[ctx].qp = qp;
    jobs[ctx].good = (len == 0) || header_valid(m);
    jobs[ctx].leaf_lines = (len > 0) ? (leaves_needed(m, qp) + 7) / 8 : 0;
    jobs[ctx].final_line = 1 + qp / 512;

    // expected error
    if (len > 0 && err_line == 0) begin
      jobs[ctx].expect_hdr_err = 1;
    end else if (len > 0 && !jobs[ctx].good) begin
      jobs[ctx].expect_hdr_err = 1;
    end else if (len > 0 && err_line >= 1 && err_line <= jobs[ctx].leaf_lines) begin
      jobs[ctx].expect_leaf_err = 1;
    end

    // expected tokens
    if (len > 0 && jobs[ctx].good) visited_pages(m, len, pages);
    if (!jobs[ctx].expect_hdr_err && !jobs[ctx].expect_leaf_err) begin
      for (int i = 0; i < pages.size(); i++) begin
        jobs[ctx].exp_page.push_back(pages[i]);
        jobs[ctx].exp_visit.push_back(1);
        jobs[ctx].exp_tail.push_back(append && pages[i] == qp);
        jobs[ctx].exp_last.push_back(i == pages.size() - 1);
        jobs[ctx].exp_end.push_back((i == pages.size() - 1) && !(append && pages[i] != qp));
        jobs[ctx].exp_count.push_back((pages[i] == qp) ? len - 64 * qp : 64);
      end
      if (append && (pages.size() == 0 || pages[pages.size()-1] != qp)) begin
        jobs[ctx].exp_page.push_back(qp);
        jobs[ctx].exp_visit.push_back(0);
        jobs[ctx].exp_tail.push_back(1);
        jobs[ctx].exp_last.push_back(0);
        jobs[ctx].exp_end.push_back(1);
        jobs[ctx].exp_count.push_back(len - 64 * qp);
      end else if (!append && pages.size() == 0) begin
        jobs[ctx].exp_page.push_back(-1);
        jobs[ctx].exp_visit.push_back(0);
        jobs[ctx].exp_tail.push_back(0);
        jobs[ctx].exp_last.push_back(0);
        jobs[ctx].exp_end.push_back(1);
        jobs[ctx].exp_count.push_back(-1);
      end
    end

    desc = '0;
    desc[84:64] = len[20:0];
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
      for (int i = 0; i < bursts.size(); i++) if (bursts[i].due <= cycle) ready_list.push_back(i);
      if (ready_list.size() > 0) begin
        int pick;
        longint line;
        if (current_burst >= 0 && current_burst < bursts.size() && bursts[current_burst].due <= cycle &&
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
              (jobs[c].exp_count[n] >= 0 && mask_pg_count != jobs[c].exp_count[n]))
            fail($sformatf(
                 "ctx %0d token %0d: got page %0d idx %0d count %0d v%0d l%0d t%0d e%0d, want page %0d count %0d v%0d l%0d t%0d e%0d",
                 c,
                 n,
                 mask_pg_page,
                 mask_pg_idx,
                 mask_pg_count,
                 mask_pg_visit,
                 mask_pg_last,
                 mask_pg_tail,
                 mask_pg_end,
                 jobs[c].exp_page[n],
                 jobs[c].exp_count[n],
                 jobs[c].exp_visit[n],
                 jobs[c].exp_last[n],
                 jobs[c].exp_tail[n],
                 jobs[c].exp_end[n]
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
        logic [1:0] want;
        want = bad_line.exists(jobs[c].addr >> 6) ? ST_BUSERR : ST_BADDESC;
        if (mask_err_code != want || mask_err_rank != RANK_HEADER)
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
                         int abort_after = -1);
    start_job(ctx, len, append, $urandom_range(0, 1), m, err_line, abort_after);
    wait_idle(ctx);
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
  // ---- Main ----
  // ============================================================================
  initial begin
    csr_start_valid = 1'b0;
    csr_start_ctx = '0;
    csr_start_urgent = 1'b0;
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

    // directed, full speed then with backpressure
    directed();
    $display("directed at full speed: worst gap %0d", worst_gap);
    ready_pct = 60;
    fetch_ready_pct = 50;
    pop_pct = 40;
    lat_max = 200;
    directed();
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

    $display("jobs %0d, tokens %0d, worst gap %0d cycles (limit %0d)", jobs_done, tokens_seen,
             worst_gap, GAP_LIMIT);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_aw_mask failed");
    end
  end

  // ---- Watchdog ----
  initial begin
    #(64'd400_000_000);
    $display("TEST FAILED (timeout)");
    $fatal(1, "tb_aw_mask timeout");
  end

endmodule
