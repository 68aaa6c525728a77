// ============================================================================
// tb_aw_append.sv : Random append jobs with aborts, restarts and a reset
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_append #(
    parameter int VARIANT = 0
);

  import aw_append_ref_pkg::*;

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  localparam bit IsI8 = (VARIANT == AW_VARIANT_I8);
  localparam int RowBytes = IsI8 ? 128 : 256;
  localparam int RowBeats = RowBytes / 64;
  localparam longint VOffset = IsI8 ? 8192 : 16384;
  localparam longint PageBytes = 2 * VOffset;
  localparam int Elements = 2 * AW_HEAD_DIM;
  localparam int SourceBeats = AW_APSRC_BEATS;
  localparam int BeatElements = AW_DATA_W / AW_BF_W;
  localparam int Contexts = AW_CTX_NUM;
  localparam int CycleLimit = 400000;
  localparam int DrainLimit = 2000;
  localparam int ReportLimit = 10;

  // ---- Clock and device -----------------------------------------------------
  bit clk;
  always #5 clk = ~clk;

  logic                           rst_n;
  logic                           csr_start_valid;
  logic [           AW_CTX_W-1:0] csr_start_ctx;
  logic                           csr_start_urgent;
  logic [          AW_DATA_W-1:0] csr_start_desc;
  wire                            append_rd_valid;
  logic                           fetch_rd_ready;
  wire  [          AW_ADDR_W-1:0] append_rd_addr;
  wire  [         AW_BEATS_W-1:0] append_rd_beats;
  wire  [           AW_CTX_W-1:0] append_rd_ctx;
  wire                            append_rd_urgent;
  wire  [          AW_USER_W-1:0] append_rd_user;
  logic                           fetch_rd_valid;
  logic [          AW_DATA_W-1:0] fetch_rd_data;
  logic                           fetch_rd_err;
  logic                           fetch_rd_last;
  logic [           AW_CTX_W-1:0] fetch_rd_ctx;
  logic [          AW_USER_W-1:0] fetch_rd_user;
  logic [      AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  logic                           ptw_tail_valid;
  logic [           AW_CTX_W-1:0] ptw_tail_ctx;
  logic [           AW_IDX_W-1:0] ptw_tail_idx;
  logic [          AW_ADDR_W-1:0] ptw_tail_addr;
  logic [            AW_FP_W-1:0] ptw_tail_kscale;
  logic [            AW_FP_W-1:0] ptw_tail_vscale;
  logic [         AW_CTX_NUM-1:0] mask_setup_done;
  logic [         AW_CTX_NUM-1:0] sched_q_done;
  logic [         AW_CTX_NUM-1:0] sched_abort;
  wire                            append_wr_valid;
  logic                           out_append_wr_ready;
  wire  [           AW_CTX_W-1:0] append_wr_ctx;
  wire  [          AW_ADDR_W-1:0] append_wr_addr;
  wire  [         AW_BEATS_W-1:0] append_wr_beats;
  wire                            append_wd_valid;
  logic                           out_append_wd_ready;
  wire  [          AW_DATA_W-1:0] append_wd_data;
  wire  [          AW_STRB_W-1:0] append_wd_strb;
  wire                            append_wd_last;
  logic                           out_append_bresp_valid;
  logic                           out_append_bresp_err;
  wire  [         AW_CTX_NUM-1:0] append_ok;
  wire  [         AW_CTX_NUM-1:0] append_fail;
  wire  [         AW_CTX_NUM-1:0] append_src_done;
  wire                            append_err_valid;
  wire  [           AW_CTX_W-1:0] append_err_ctx;
  wire  [        AW_STATUS_W-1:0] append_err_code;
  wire  [          AW_RANK_W-1:0] append_err_rank;
  wire  [         AW_CTX_NUM-1:0] append_ctx_busy;
  wire  [AW_CTX_NUM*AW_SAT_W-1:0] append_sat_count;

  aw_append #(
      .VARIANT(VARIANT)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_start_valid       (csr_start_valid),
      .csr_start_ctx         (csr_start_ctx),
      .csr_start_urgent      (csr_start_urgent),
      .csr_start_desc        (csr_start_desc),
      .append_rd_valid       (append_rd_valid),
      .fetch_rd_ready        (fetch_rd_ready),
      .append_rd_addr        (append_rd_addr),
      .append_rd_beats       (append_rd_beats),
      .append_rd_ctx         (append_rd_ctx),
      .append_rd_urgent      (append_rd_urgent),
      .append_rd_user        (append_rd_user),
      .fetch_rd_valid        (fetch_rd_valid),
      .fetch_rd_data         (fetch_rd_data),
      .fetch_rd_err          (fetch_rd_err),
      .fetch_rd_last         (fetch_rd_last),
      .fetch_rd_ctx          (fetch_rd_ctx),
      .fetch_rd_user         (fetch_rd_user),
      .fetch_rd_beat         (fetch_rd_beat),
      .ptw_tail_valid        (ptw_tail_valid),
      .ptw_tail_ctx          (ptw_tail_ctx),
      .ptw_tail_idx          (ptw_tail_idx),
      .ptw_tail_addr         (ptw_tail_addr),
      .ptw_tail_kscale       (ptw_tail_kscale),
      .ptw_tail_vscale       (ptw_tail_vscale),
      .mask_setup_done       (mask_setup_done),
      .sched_q_done          (sched_q_done),
      .sched_abort           (sched_abort),
      .append_wr_valid       (append_wr_valid),
      .out_append_wr_ready   (out_append_wr_ready),
      .append_wr_ctx         (append_wr_ctx),
      .append_wr_addr        (append_wr_addr),
      .append_wr_beats       (append_wr_beats),
      .append_wd_valid       (append_wd_valid),
      .out_append_wd_ready   (out_append_wd_ready),
      .append_wd_data        (append_wd_data),
      .append_wd_strb        (append_wd_strb),
      .append_wd_last        (append_wd_last),
      .out_append_bresp_valid(out_append_bresp_valid),
      .out_append_bresp_err  (out_append_bresp_err),
      .append_ok             (append_ok),
      .append_fail           (append_fail),
      .append_src_done       (append_src_done),
      .append_err_valid      (append_err_valid),
      .append_err_ctx        (append_err_ctx),
      .append_err_code       (append_err_code),
      .append_err_rank       (append_err_rank),
      .append_ctx_busy       (append_ctx_busy),
      .append_sat_count      (append_sat_count)
  );

  // ---- Jobs -----------------------------------------------------------------
  // Times are absolute cycles. A job of a context is started only while the
  // context is idle in aw_append, as aw_csr does, and often within a few
  // cycles of the end of the previous one, so that a start meets the
  // quantizer still working on an abandoned append.
  typedef enum int {
    J_WAIT,
    J_RUN,
    J_DONE
  } job_state_e;

  job_state_e        state                 [Contexts];
  int                job_count             [Contexts];
  longint            start_at              [Contexts];
  longint            started               [Contexts];
  bit                append                [Contexts];
  longint            source                [Contexts];
  int                length                [Contexts];
  longint            tail_addr             [Contexts];
  int                tail_idx              [Contexts];
  bit         [31:0] kscale                [Contexts];
  bit         [31:0] vscale                [Contexts];
  bit         [15:0] element               [Contexts] [  Elements];
  bit         [ 7:0] expected_row          [Contexts] [2*RowBytes];
  int                expected_sat          [Contexts];
  longint            tail_at               [Contexts];
  bit                tail_sent             [Contexts];
  longint            mask_at               [Contexts];
  longint            q_at                  [Contexts];
  longint            abort_at              [Contexts];
  int                error_beat            [Contexts];
  int                bresp_error           [Contexts];
  int                writes                [Contexts];
  int                beats_read            [Contexts];

  int                jobs_per_context = 80;
  int                errors = 0;
  longint            cycle = 0;

  // ---- Statistics -----------------------------------------------------------
  int                appends_ok = 0;
  int                appends_failed = 0;
  int                appends_written = 0;
  int                plain_jobs = 0;
  int                quant_aborts = 0;
  int                quant_stalls = 0;
  int                tails_early = 0;
  int                resets_done = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= ReportLimit) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit [15:0] random_element();
    bit [15:0] edge_values[12] = '{
        16'h0000,
        16'h8000,
        16'h0001,
        16'h807F,
        16'h7F80,
        16'hFF80,
        16'h7FC1,
        16'h3F80,
        16'h3F00,
        16'h3FC0,
        16'h4020,
        16'h7F7F
    };
    if ($urandom_range(9) == 0) return edge_values[$urandom_range(11)];
    return {1'($urandom), 8'($urandom_range(134, 116)), 7'($urandom)};
  endfunction

  function automatic bit [31:0] random_scale();
    int pick = $urandom_range(19);
    if (pick == 0) return {1'($urandom), 31'd0};
    if (pick == 1) return {1'($urandom), 8'd0, 23'($urandom_range(1, 8388607))};
    return {1'($urandom), 8'($urandom_range(132, 120)), 23'd0};
  endfunction

  // ---- Job setup ------------------------------------------------------------
  task automatic new_job(int c, longint now);
    int saturations = 0;
    int line;
    append[c]    = ($urandom_range(9) != 0);
    line         = ($urandom_range(3) == 0) ? $urandom_range(63, 57) : $urandom_range(56);
    source[c]    = {28'($urandom), 8'($urandom), 6'(line), 6'd0};
    length[c]    = $urandom_range(1048576, 1);
    tail_addr[c] = {$urandom_range(65535), 32'($urandom)} & ~(PageBytes - 1);
    tail_idx[c]  = $urandom_range(32767);
    kscale[c]    = random_scale();
    vscale[c]    = random_scale();
    for (int e = 0; e < Elements; e++) element[c][e] = random_element();
    for (int e = 0; e < Elements; e++) begin
      if (IsI8) begin
        expected_row[c][e] = quantize(
            element[c][e], reciprocal(e < AW_HEAD_DIM ? kscale[c] : vscale[c]), saturations);
      end else begin
        expected_row[c][2*e]   = element[c][e][7:0];
        expected_row[c][2*e+1] = element[c][e][15:8];
      end
    end
    expected_sat[c] = IsI8 ? saturations : 0;

    // The tail often comes before the source is back, and the write
    // conditions often come after the quantizer has started, so that an
    // abort can meet either.
    start_at[c]     = now + (($urandom_range(9) < 7) ? $urandom_range(2) : $urandom_range(100, 3));
    tail_at[c]      = start_at[c] + $urandom_range(120, 1);
    mask_at[c]      = start_at[c] + $urandom_range(160, 1);
    q_at[c]         = start_at[c] + $urandom_range(160, 1);
    abort_at[c]     = ($urandom_range(5) == 0) ? tail_at[c] + $urandom_range(70) : -1;
    error_beat[c]   = ($urandom_range(24) == 0) ? $urandom_range(SourceBeats - 1) : -1;
    bresp_error[c]  = ($urandom_range(24) == 0) ? $urandom_range(2, 1) : 0;
    tail_sent[c]    = 1'b0;
    writes[c]       = 0;
    beats_read[c]   = 0;
    state[c]        = J_WAIT;
  endtask

  function automatic bit [AW_DATA_W-1:0] source_beat(int c, int beat);
    bit [AW_DATA_W-1:0] data;
    for (int e = 0; e < BeatElements; e++)
    data[e*AW_BF_W+:AW_BF_W] = element[c][beat*BeatElements+e];
    return data;
  endfunction

  function automatic bit [AW_DATA_W-1:0] descriptor(int c);
    bit [AW_DATA_W-1:0] desc = '0;
    desc[AW_DESC_LEN_LSB+:32] = length[c];
    desc[AW_DESC_APPEND_BIT] = append[c];
    desc[AW_DESC_APADDR_LSB+:AW_DESC_ADDR_FIELD_W] = source[c];
    return desc;
  endfunction

  // ---- Memory side ----------------------------------------------------------
  typedef struct {
    int     ctx;
    int     user;
    int     beats;
    longint due;
  } burst_t;

  typedef struct {
    int ctx;
    int row;
    int beat;
  } write_t;

  typedef struct {
    int     ctx;
    bit     err;
    longint due;
  } response_t;

  burst_t    read_queue    [$];
  int        read_beat;
  write_t    write_queue   [$];
  response_t response_queue[$];

  // ---- Outcome --------------------------------------------------------------
  // An append whose rows were addressed must end ok unless a response
  // carried an error. One that was never addressed must have failed through
  // its source or an abort. The count is the job's own in -I8 once the rows
  // were addressed, and 0 otherwise.
  task automatic finish_job(int c);
    int sat = append_sat_count[c*AW_SAT_W+:AW_SAT_W];
    if (append[c]) begin
      if (writes[c] == 2) begin
        appends_written++;
        if (append_ok[c] == (bresp_error[c] != 0))
          error(
              $sformatf(
              "context %0d: outcome ok=%0b with response error %0d", c, append_ok[c], bresp_error[c]
              ));
        if (sat != expected_sat[c])
          error($sformatf("context %0d: %0d saturations, expected %0d", c, sat, expected_sat[c]));
      end else begin
        if (writes[c] != 0)
          error($sformatf("context %0d: %0d row addresses at the outcome", c, writes[c]));
        if (!append_fail[c]) error($sformatf("context %0d: append not written but not failed", c));
        if (error_beat[c] < 0 && !(abort_at[c] >= 0 && cycle > abort_at[c]))
          error($sformatf("context %0d: append failed without a source error or abort", c));
        if (sat != 0)
          error($sformatf("context %0d: %0d saturations for an append never written", c, sat));
      end
      if (append_ok[c]) appends_ok++;
      else appends_failed++;
    end else begin
      plain_jobs++;
      if (append_ok[c] || append_fail[c] || sat != 0)
        error($sformatf("context %0d: outcome or saturations for a job without append", c));
    end
    job_count[c]++;
    if (job_count[c] < jobs_per_context) new_job(c, cycle);
    else state[c] = J_DONE;
  endtask

  // ---- One cycle ------------------------------------------------------------
  // Inputs are driven after the falling edge, and the handshakes of the
  // cycle are read one time step later.
  task automatic step();
    int start_ctx = -1;
    int tail_ctx = -1;
    @(negedge clk);
    cycle++;

    // control inputs
    csr_start_valid = 1'b0;
    ptw_tail_valid  = 1'b0;
    for (int c = 0; c < Contexts; c++) begin
      if (state[c] == J_WAIT && cycle >= start_at[c] && start_ctx < 0 && !append_ctx_busy[c])
        start_ctx = c;
      if (state[c] == J_RUN && append[c] && !tail_sent[c] && cycle >= tail_at[c] && tail_ctx < 0)
        tail_ctx = c;
      mask_setup_done[c] = (state[c] == J_RUN) && cycle >= mask_at[c];
      sched_q_done[c]    = (state[c] == J_RUN) && cycle >= q_at[c];
      sched_abort[c]     = (state[c] == J_RUN) && abort_at[c] >= 0 && cycle >= abort_at[c];
    end
    if (start_ctx >= 0) begin
      csr_start_valid  = 1'b1;
      csr_start_ctx    = start_ctx[AW_CTX_W-1:0];
      csr_start_urgent = 1'($urandom);
      csr_start_desc   = descriptor(start_ctx);
    end
    if (tail_ctx >= 0) begin
      ptw_tail_valid  = 1'b1;
      ptw_tail_ctx    = tail_ctx[AW_CTX_W-1:0];
      ptw_tail_idx    = tail_idx[tail_ctx][AW_IDX_W-1:0];
      ptw_tail_addr   = tail_addr[tail_ctx][AW_ADDR_W-1:0];
      ptw_tail_kscale = kscale[tail_ctx];
      ptw_tail_vscale = vscale[tail_ctx];
    end

    // memory inputs
    fetch_rd_ready = ($urandom_range(9) < 7);
    fetch_rd_valid = 1'b0;
    if (read_queue.size() > 0 && cycle >= read_queue[0].due && $urandom_range(3) != 0) begin
      burst_t burst = read_queue[0];
      int     beat = burst.user + read_beat;
      fetch_rd_valid = 1'b1;
      fetch_rd_ctx   = burst.ctx[AW_CTX_W-1:0];
      fetch_rd_user  = burst.user[AW_USER_W-1:0];
      fetch_rd_beat  = read_beat[AW_BEAT_IDX_W-1:0];
      fetch_rd_last  = (read_beat == burst.beats - 1);
      fetch_rd_data  = source_beat(burst.ctx, beat);
      fetch_rd_err   = (beat == error_beat[burst.ctx]);
    end
    out_append_wr_ready    = ($urandom_range(9) < 6);
    out_append_wd_ready    = ($urandom_range(9) < 7);
    out_append_bresp_valid = 1'b0;
    if (response_queue.size() > 0 && cycle >= response_queue[0].due) begin
      out_append_bresp_valid = 1'b1;
      out_append_bresp_err   = response_queue[0].err;
    end

    #1;
    if (!rst_n) return;

    // starts and tails
    if (start_ctx >= 0) begin
      state[start_ctx]   = J_RUN;
      started[start_ctx] = cycle;
    end
    if (tail_ctx >= 0) begin
      tail_sent[tail_ctx] = 1'b1;
      if (beats_read[tail_ctx] < SourceBeats) tails_early++;
    end

    // source reads
    if (append_rd_valid && fetch_rd_ready) begin
      int c = append_rd_ctx;
      if (state[c] != J_RUN || !append[c]) error($sformatf("source read for idle context %0d", c));
      if (append_rd_addr != source[c][AW_ADDR_W-1:0] + 64 * append_rd_user)
        error($sformatf(
              "context %0d: source read at %h for beat %0d of source %h",
              c,
              append_rd_addr,
              append_rd_user,
              source[c]
              ));
      read_queue.push_back('{c, int'(append_rd_user), int'(append_rd_beats),
                           cycle + $urandom_range(60, 2)});
    end
    if (fetch_rd_valid) begin
      beats_read[read_queue[0].ctx]++;
      read_beat++;
      if (fetch_rd_last) begin
        void'(read_queue.pop_front());
        read_beat = 0;
      end
    end

    // row writes
    if (append_wr_valid && out_append_wr_ready) begin
      int c = append_wr_ctx;
      int row = writes[c];
      longint slot = (length[c] - 1) % 64;
      if (state[c] != J_RUN || !append[c] || row > 1)
        error($sformatf("unexpected row write for context %0d", c));
      else begin
        if (append_wr_addr != tail_addr[c] + RowBytes * slot + row * VOffset)
          error($sformatf("context %0d: row %0d written at %h", c, row, append_wr_addr));
        if (append_wr_beats != RowBeats)
          error($sformatf("context %0d: row of %0d beats", c, append_wr_beats));
        for (int b = 0; b < RowBeats; b++) write_queue.push_back('{c, row, b});
      end
      writes[c]++;
    end
    if (append_wd_valid && out_append_wd_ready) begin
      if (write_queue.size() == 0) error("write data without an address");
      else begin
        write_t head = write_queue.pop_front();
        for (int b = 0; b < 64; b++) begin
          if (append_wd_data[b*8+:8] !== expected_row[head.ctx][head.row*RowBytes+head.beat*64+b]) begin
            error($sformatf(
                  "context %0d row %0d beat %0d byte %0d: %h, expected %h",
                  head.ctx,
                  head.row,
                  head.beat,
                  b,
                  append_wd_data[b*8+:8],
                  expected_row[head.ctx][head.row*RowBytes+head.beat*64+b]
                  ));
            break;
          end
        end
        if (append_wd_last != (head.beat == RowBeats - 1)) error("write last flag misplaced");
        if (head.beat == RowBeats - 1)
          response_queue.push_back('{head.ctx, bresp_error[head.ctx] == head.row + 1,
                                   cycle + $urandom_range(40, 1)});
      end
    end
    if (out_append_bresp_valid) void'(response_queue.pop_front());

    // quantizer events
    if (u_dut.quant_abort) quant_aborts++;
    if (u_dut.quant_out_valid && !u_dut.quant_wr) quant_stalls++;

    // outcomes
    for (int c = 0; c < Contexts; c++) begin
      if (state[c] == J_RUN && cycle > started[c] + 1 && !append_ctx_busy[c] &&
          (!append[c] || append_ok[c] || append_fail[c]) && (append[c] || cycle >= tail_at[c]))
        finish_job(c);
    end
  endtask

  // ---- Reset ----------------------------------------------------------------
  // Every job in flight is dropped, and the next ones start from the first
  // cycle after reset.
  task automatic reset_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    csr_start_valid = 1'b0;
    ptw_tail_valid = 1'b0;
    fetch_rd_valid = 1'b0;
    out_append_bresp_valid = 1'b0;
    repeat (3) @(negedge clk);
    read_queue.delete();
    read_beat = 0;
    write_queue.delete();
    response_queue.delete();
    for (int c = 0; c < Contexts; c++) begin
      if (state[c] != J_DONE) begin
        new_job(c, cycle);
        start_at[c] = cycle + 1;
      end
    end
    rst_n = 1'b1;
    resets_done++;
  endtask

  // ---- Sequence -------------------------------------------------------------
  initial begin
    bit all_done;
    longint reset_cycle;
    void'($value$plusargs("jobs=%d", jobs_per_context));
    rst_n = 1'b0;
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
    ptw_tail_valid = 1'b0;
    ptw_tail_ctx = '0;
    ptw_tail_idx = '0;
    ptw_tail_addr = '0;
    ptw_tail_kscale = '0;
    ptw_tail_vscale = '0;
    mask_setup_done = '0;
    sched_q_done = '0;
    sched_abort = '0;
    out_append_wr_ready = 1'b0;
    out_append_wd_ready = 1'b0;
    out_append_bresp_valid = 1'b0;
    out_append_bresp_err = 1'b0;
    read_beat = 0;
    for (int c = 0; c < Contexts; c++) begin
      job_count[c] = 0;
      new_job(c, 4);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    reset_cycle = 0;
    do begin
      step();
      all_done = 1'b1;
      for (int c = 0; c < Contexts; c++) if (state[c] != J_DONE) all_done = 1'b0;
      if (reset_cycle == 0 && job_count[0] >= jobs_per_context / 2) begin
        reset_cycle = cycle;
        reset_traffic();
      end
      for (int c = 0; c < Contexts; c++)
      if (state[c] == J_RUN && cycle > started[c] + DrainLimit)
        $fatal(
            1, "context %0d: job %0d not finished after %0d cycles", c, job_count[c], DrainLimit
        );
    end while (!all_done && cycle < CycleLimit);
    repeat (50) step();

    $display("%0d jobs in %0d cycles: %0d appends ok, %0d failed (%0d written), %0d without append",
             Contexts * jobs_per_context, cycle, appends_ok, appends_failed, appends_written,
             plain_jobs);
    $display(
        "%0d tails ahead of the source, %0d quantizer runs dropped, %0d cycles of quantized beats waiting, %0d resets",
        tails_early, quant_aborts, quant_stalls, resets_done);
    if (!all_done) error("jobs left unfinished");
    if (write_queue.size() != 0 || response_queue.size() != 0 || read_queue.size() != 0)
      error("memory requests left over");
    if (appends_written == 0 || appends_failed == 0 || tails_early == 0 || resets_done != 1)
      error("a job class or race was never reached");
    if (IsI8 && (quant_aborts == 0 || quant_stalls == 0))
      error("no quantizer run dropped or stalled");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
