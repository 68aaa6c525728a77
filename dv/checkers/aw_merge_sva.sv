// ============================================================================
// aw_merge_sva.sv : merge job, partial buffer and stream checker
// ============================================================================

module aw_merge_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          sched_merge_valid,
    input logic [   1:0] sched_merge_ctx,
    input logic          sched_merge_urgent,
    input logic [   6:0] sched_merge_count,
    input logic [  47:0] sched_merge_list,
    input logic          merge_rd_valid,
    input logic          fetch_rd_ready,
    input logic [  47:0] merge_rd_addr,
    input logic [   4:0] merge_rd_beats,
    input logic [   1:0] merge_rd_ctx,
    input logic          merge_rd_urgent,
    input logic [   7:0] merge_rd_user,
    input logic          fetch_rd_valid,
    input logic [ 511:0] fetch_rd_data,
    input logic          fetch_rd_err,
    input logic [   7:0] fetch_rd_user,
    input logic [   3:0] fetch_rd_beat,
    input logic          merge_dr_valid,
    input logic          fetch_dr_ready,
    input logic [  47:0] merge_dr_addr,
    input logic [   4:0] merge_dr_beats,
    input logic [   1:0] merge_dr_ctx,
    input logic          merge_dr_urgent,
    input logic [   1:0] merge_dr_buf,
    input logic [   5:0] merge_dr_offset,
    input logic          fetch_mbuf_wr_en,
    input logic [   1:0] fetch_mbuf_wr_buf,
    input logic [   5:0] fetch_mbuf_wr_addr,
    input logic          fetch_mbuf_wr_err,
    input logic          merge_err_valid,
    input logic [   1:0] merge_err_ctx,
    input logic [   1:0] merge_err_code,
    input logic [  19:0] merge_err_rank,
    input logic          merge_done,
    input logic [   1:0] merge_done_ctx,
    input logic          merge_done_ok,
    input logic          merge_out_valid,
    input logic          out_merge_ready,
    input logic [   1:0] merge_out_ctx,
    input logic [   3:0] merge_out_row,
    input logic [   1:0] merge_out_chunk,
    input logic [1023:0] merge_out_data,
    input logic          merge_out_last,
    input logic [ 511:0] merge_out_m,
    input logic [ 511:0] merge_out_l,
    input logic          ctl_cmd_valid,
    input logic          acc_cmd_ready,
    input logic          ctl_cmd_end,
    input logic          ctl_cmd_ok,
    input logic [   1:0] ctl_cmd_ctx,
    input logic [   1:0] ctl_cmd_buf,
    input logic [ 511:0] ctl_cmd_lse,
    input logic          acc_buf_rd_en,
    input logic [   3:0] ctl_buf_computing,
    input logic [   1:0] acc_buf_rd_buf,
    input logic          acc_buf_release,
    input logic [   1:0] acc_buf_release_buf,
    input logic          acc_done,
    input logic [   1:0] acc_done_ctx,

    // Owner states of aw_merge_ctl, bound by hierarchical name
    input logic [7:0] buf_state_q
);

  localparam int CTX = 4;
  localparam int BUFS = 4;
  localparam int WORDS = 64;
  localparam int ENTRIES = 64;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] COMPUTING = 2'd2;
  localparam logic [1:0] ST_BUSERR = 2'd2;
  localparam logic [1:0] ST_BADDESC = 2'd3;
  localparam logic [2:0] PH_LIST = 3'd1;
  localparam logic [2:0] PH_PARTIAL = 3'd4;
  localparam logic [1:0] STEP_LIST_READ = 2'd0;
  localparam logic [1:0] STEP_LIST_CHECK = 2'd1;
  localparam logic [1:0] STEP_PARTIAL = 2'd2;
  localparam int LSE_BIT = 7;

  // A job is taken in the cycle its queue entry is picked, and its first
  // list request appears two cycles later. Entries that arrived three or
  // more cycles before that request competed for the pick.
  localparam int TAKE_LEAD = 3;

  // ---- Reset ----
  // The first edge is skipped, since a random start can hold rst_n low
  // without a falling edge.
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |->
      !merge_rd_valid && !merge_dr_valid && !merge_err_valid && !merge_done && !merge_out_valid &&
      !ctl_cmd_valid && !acc_buf_rd_en && !acc_buf_release && buf_state_q == '0)
  else $error("aw_merge: port active or buffer owned in reset");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        merge_rd_valid,
        merge_dr_valid,
        merge_err_valid,
        merge_done,
        merge_out_valid,
        ctl_cmd_valid,
        acc_cmd_ready,
        acc_buf_rd_en,
        acc_buf_release,
        acc_done,
        buf_state_q
      }
  ))
  else $error("aw_merge: unknown control output");

  // ==========================================================================
  // ---- Handshakes ----
  // ==========================================================================
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_rd_valid && !fetch_rd_ready |=> merge_rd_valid &&
      $stable(
      {merge_rd_addr, merge_rd_beats, merge_rd_ctx, merge_rd_urgent, merge_rd_user}
  ))
  else $error("aw_merge: control read request dropped or changed before its grant");

  a_dr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_dr_valid && !fetch_dr_ready |=> merge_dr_valid &&
      $stable(
      {merge_dr_addr, merge_dr_beats, merge_dr_ctx, merge_dr_urgent, merge_dr_buf, merge_dr_offset}
  ))
  else $error("aw_merge: result burst request dropped or changed before its grant");

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_cmd_valid && !acc_cmd_ready |=> ctl_cmd_valid &&
      $stable(
      {ctl_cmd_end, ctl_cmd_ok, ctl_cmd_ctx, ctl_cmd_buf, ctl_cmd_lse}
  ))
  else $error("aw_merge: accumulator command dropped or changed before it was taken");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_out_valid && !out_merge_ready |=> merge_out_valid &&
      $stable(
      {merge_out_ctx, merge_out_row, merge_out_chunk, merge_out_data, merge_out_last}
  ))
  else $error("aw_merge: stream word dropped or changed before aw_out took it");

  // Each implication is an assertion of its own, because an 'and' of two
  // implications loses its disable iff in Verilator 5.
  a_rd_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_rd_ready |-> merge_rd_valid)
  else $error("aw_merge: control read grant without a request");

  a_dr_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_dr_ready |-> merge_dr_valid)
  else $error("aw_merge: result burst grant without a request");

  // ==========================================================================
  // ---- Job queue and running job ----
  // ==========================================================================
  logic   [CTX-1:0] queued;
  logic   [CTX-1:0] queued_urgent;
  longint           queued_at                                                  [CTX];
  logic   [    6:0] queued_count                                               [CTX];
  logic   [   47:0] queued_list                                                [CTX];
  longint           now = 0;

  logic             active;
  logic   [    1:0] job_ctx;
  logic   [    6:0] job_count;
  logic   [   47:0] job_list;
  logic             job_failed;

  wire              rd_fire = merge_rd_valid && fetch_rd_ready;
  wire              dr_fire = merge_dr_valid && fetch_dr_ready;
  wire              rd_lse = merge_rd_user[LSE_BIT];
  wire              job_start = merge_rd_valid && !rd_lse && !active;
  wire              hand_fire = ctl_cmd_valid && acc_cmd_ready && !ctl_cmd_end;
  wire              end_fire = ctl_cmd_valid && acc_cmd_ready && ctl_cmd_end;

  // ---- Priority of the picked entry ----
  logic             start_beaten;

  always_comb begin
    start_beaten = 1'b0;
    for (int ctx = 0; ctx < CTX; ctx++) begin
      if (queued[ctx] && ctx != merge_rd_ctx && queued_at[ctx] + TAKE_LEAD <= now &&
          ((queued_urgent[ctx] && !queued_urgent[merge_rd_ctx]) ||
           (queued_urgent[ctx] == queued_urgent[merge_rd_ctx] && queued_at[ctx] < queued_at[merge_rd_ctx]))) begin
        start_beaten = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued     <= '0;
      active     <= 1'b0;
      job_failed <= 1'b0;
    end else begin
      now <= now + 1;
      if (job_start) begin
        queued[merge_rd_ctx] <= 1'b0;
        active               <= 1'b1;
        job_ctx              <= merge_rd_ctx;
        job_count            <= queued_count[merge_rd_ctx];
        job_list             <= queued_list[merge_rd_ctx];
        job_failed           <= 1'b0;
      end
      if (merge_err_valid) job_failed <= 1'b1;
      if (merge_done) begin
        active     <= 1'b0;
        job_failed <= 1'b0;
      end
      if (sched_merge_valid) begin
        queued[sched_merge_ctx]        <= 1'b1;
        queued_urgent[sched_merge_ctx] <= sched_merge_urgent;
        queued_at[sched_merge_ctx]     <= now;
        queued_count[sched_merge_ctx]  <= sched_merge_count;
        queued_list[sched_merge_ctx]   <= sched_merge_list;
      end
    end
  end

  a_queue_idle_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_merge_valid |-> !queued[sched_merge_ctx] && !(active && job_ctx == sched_merge_ctx))
  else
    $error("aw_merge: merge job started for context %0d, which already holds one", sched_merge_ctx);

  a_queue_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_merge_valid |-> sched_merge_count >= 1 && sched_merge_count <= 64 && sched_merge_list[5:0] == 0)
  else $error("aw_merge: merge job with K %0d or an unaligned list", sched_merge_count);

  a_start_queued :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> queued[merge_rd_ctx])
  else $error("aw_merge: job started for context %0d without a queue entry", merge_rd_ctx);

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !start_beaten)
  else $error("aw_merge: context %0d taken ahead of an older or urgent merge", merge_rd_ctx);

  a_one_job_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_rd_valid && active |-> merge_rd_ctx == job_ctx && merge_rd_urgent == queued_urgent[job_ctx])
  else $error("aw_merge: control read of a job other than the running one");

  a_one_job_dr :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_dr_valid |-> active && merge_dr_ctx == job_ctx && merge_dr_urgent == queued_urgent[job_ctx])
  else $error("aw_merge: result burst of a job other than the running one");

  a_one_job_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cmd_valid |-> active && ctl_cmd_ctx == job_ctx)
  else $error("aw_merge: accumulator command of a job other than the running one");

  a_one_job_done :
  assert property (@(posedge clk) disable iff (!rst_n) merge_done |-> active && merge_done_ctx == job_ctx)
  else $error("aw_merge: merge_done of a job other than the running one");

  // ==========================================================================
  // ---- List read ----
  // ==========================================================================
  logic [63:0] list_entry                                            [ENTRIES];
  logic [ 3:0] list_issued;
  logic [ 3:0] list_got;

  wire  [ 3:0] list_lines = (job_count + 7) / 8;
  wire         list_beat = fetch_rd_valid && !fetch_rd_user[LSE_BIT];
  wire  [ 2:0] list_line = fetch_rd_user[2:0] + fetch_rd_beat[2:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_issued <= '0;
      list_got    <= '0;
    end else begin
      if (job_start) begin
        list_issued <= '0;
        list_got    <= '0;
      end
      if (rd_fire && !rd_lse) list_issued <= (job_start ? 4'd0 : list_issued) + 4'(merge_rd_beats);
      if (list_beat) begin
        list_got <= list_got + 1'b1;
        for (int entry = 0; entry < 8; entry++) begin
          list_entry[8*list_line+entry] <= fetch_rd_data[64*entry+:64];
        end
      end
    end
  end

  // Job fields are taken from the queue entry in the cycle of the first
  // list request, so that request is checked against the entry itself.
  wire [47:0] list_base = job_start ? queued_list[merge_rd_ctx] : job_list;
  wire [ 3:0] list_total = job_start ? 4'((queued_count[merge_rd_ctx] + 7) / 8) : list_lines;
  wire [ 3:0] list_before = job_start ? 4'd0 : list_issued;

  a_list_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_rd_valid && !rd_lse |-> merge_rd_user[7:3] == 0 && merge_rd_user[2:0] == list_before[2:0] &&
      merge_rd_addr == list_base + 48'(64 * merge_rd_user[2:0]) && merge_rd_beats >= 1 &&
      list_before + merge_rd_beats <= list_total &&
      merge_rd_addr[11:6] + merge_rd_beats <= 64)
  else
    $error(
        "aw_merge: list request at %h of %0d beats does not fit the list",
        merge_rd_addr,
        merge_rd_beats
    );

  a_list_before_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (merge_rd_valid && rd_lse) || merge_dr_valid |-> active && list_got == list_lines)
  else $error("aw_merge: partial read before the list passed");

  // ==========================================================================
  // ---- Partial buffers ----
  // ==========================================================================
  // For every buffer the checker keeps the partial it holds, the beats
  // issued and returned, the words covered by bursts and the words written.
  logic [     1:0] owner         [BUFS];
  logic [BUFS-1:0] fresh;
  logic [     6:0] part_of       [BUFS];
  logic [     6:0] issued        [BUFS];
  logic [     6:0] returned      [BUFS];
  logic [BUFS-1:0] lse_issued;
  logic [BUFS-1:0] lse_got;
  logic [    63:0] covered       [BUFS];
  logic [    63:0] written       [BUFS];
  logic [     6:0] next_off      [BUFS];
  logic [BUFS-1:0] errored;
  logic [BUFS-1:0] handed;
  logic [     6:0] parts_started;
  logic [     6:0] parts_handed;
  logic [     1:0] last_buf;

  always_comb begin
    for (int buffer = 0; buffer < BUFS; buffer++) owner[buffer] = buf_state_q[2*buffer+:2];
  end

  // A partial claims its buffer with its first request on either port.
  wire             lse_req = merge_rd_valid && rd_lse;
  wire  [     1:0] lse_req_buf = merge_rd_user[1:0];
  wire  [     6:0] lse_part = fresh[lse_req_buf] ? parts_started : part_of[lse_req_buf];
  wire  [     6:0] dr_part = fresh[merge_dr_buf] ? parts_started : part_of[merge_dr_buf];
  wire             lse_claim = lse_req && fresh[lse_req_buf];
  wire             dr_claim = merge_dr_valid && fresh[merge_dr_buf];
  wire             claim = lse_claim || dr_claim;
  wire  [     1:0] claim_buf = lse_claim ? lse_req_buf : merge_dr_buf;
  wire             job_failing = job_failed || merge_err_valid;

  logic [BUFS-1:0] filling;

  always_comb begin
    for (int buffer = 0; buffer < BUFS; buffer++)
    filling[buffer] = (buf_state_q[2*buffer+:2] == FILLING);
  end

  wire lse_beat = fetch_rd_valid && fetch_rd_user[LSE_BIT];
  wire err_beat = (lse_beat && fetch_rd_err) || (fetch_mbuf_wr_en && fetch_mbuf_wr_err);
  wire [1:0] lse_buf = fetch_rd_user[1:0];

  // ---- Log-sum-exp lines as read ----
  logic [511:0] lse_line[BUFS];

  always @(posedge clk) begin
    if (lse_beat) lse_line[lse_buf] <= fetch_rd_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < BUFS; buffer++) begin
        fresh[buffer]      <= 1'b1;
        issued[buffer]     <= '0;
        returned[buffer]   <= '0;
        lse_issued[buffer] <= 1'b0;
        lse_got[buffer]    <= 1'b0;
        covered[buffer]    <= '0;
        written[buffer]    <= '0;
        next_off[buffer]   <= '0;
        errored[buffer]    <= 1'b0;
        handed[buffer]     <= 1'b0;
      end
      parts_started <= '0;
      parts_handed  <= '0;
    end else begin
      if (job_start) begin
        parts_started <= '0;
        parts_handed  <= '0;
      end

      // first request of a partial claims its buffer
      if (claim) begin
        fresh[claim_buf]   <= 1'b0;
        part_of[claim_buf] <= parts_started;
        parts_started      <= parts_started + 1'b1;
        last_buf           <= claim_buf;
      end

      if (rd_fire && rd_lse) lse_issued[merge_rd_user[1:0]] <= 1'b1;
      if (dr_fire) begin
        issued[merge_dr_buf]   <= issued[merge_dr_buf] + 7'(merge_dr_beats);
        next_off[merge_dr_buf] <= 7'(merge_dr_offset) + 7'(merge_dr_beats);
        for (int word = 0; word < WORDS; word++) begin
          if (word >= merge_dr_offset && word < merge_dr_offset + merge_dr_beats) begin
            covered[merge_dr_buf][word] <= 1'b1;
          end
        end
      end
      if (lse_beat) begin
        lse_got[lse_buf] <= 1'b1;
        if (fetch_rd_err) errored[lse_buf] <= 1'b1;
      end
      if (fetch_mbuf_wr_en) begin
        returned[fetch_mbuf_wr_buf]                    <= returned[fetch_mbuf_wr_buf] + 1'b1;
        written[fetch_mbuf_wr_buf][fetch_mbuf_wr_addr] <= 1'b1;
        if (fetch_mbuf_wr_err) errored[fetch_mbuf_wr_buf] <= 1'b1;
      end
      if (hand_fire) begin
        handed[ctl_cmd_buf] <= 1'b1;
        parts_handed        <= parts_handed + 1'b1;
      end
      if (acc_buf_release) handed[acc_buf_release_buf] <= 1'b0;

      // a buffer that went FREE starts over
      for (int buffer = 0; buffer < BUFS; buffer++) begin
        if (owner[buffer] == FREE) begin
          fresh[buffer]      <= 1'b1;
          issued[buffer]     <= '0;
          returned[buffer]   <= '0;
          lse_issued[buffer] <= 1'b0;
          lse_got[buffer]    <= 1'b0;
          covered[buffer]    <= '0;
          written[buffer]    <= '0;
          next_off[buffer]   <= '0;
          errored[buffer]    <= 1'b0;
          handed[buffer]     <= 1'b0;
        end
      end
    end
  end

  // ---- One owner per buffer ----
  // Per-buffer conditions of the previous cycle are kept as packed vectors.
  logic [BUFS-1:0] close_ok;
  logic [BUFS-1:0] quiet;
  logic [BUFS-1:0] failing;
  logic [BUFS-1:0] alloc_ok;

  always_comb begin
    for (int buffer = 0; buffer < BUFS; buffer++) begin
      close_ok[buffer] = handed[buffer] && lse_got[buffer] && !errored[buffer] && !job_failing && !err_beat &&
          (written[buffer] | ((fetch_mbuf_wr_en && fetch_mbuf_wr_buf == buffer) ? 64'(1) << fetch_mbuf_wr_addr : 64'(0))) == '1;
      alloc_ok[buffer] = active && list_got == list_lines && !job_failing && !err_beat;
      quiet[buffer] = issued[buffer] == returned[buffer] && lse_issued[buffer] == lse_got[buffer] &&
          !(merge_dr_valid && merge_dr_buf == buffer) && !(merge_rd_valid && rd_lse && merge_rd_user[1:0] == buffer);
      failing[buffer] = errored[buffer] || job_failing;
    end
  end

  for (genvar buffer = 0; buffer < BUFS; buffer++) begin : g_buf
    a_one_owner_state :
    assert property (@(posedge clk) disable iff (!rst_n) owner[buffer] != 2'd3)
    else $error("aw_merge: buffer %0d in an undefined owner state", buffer);

    a_computing_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        owner[buffer] == FILLING ##1 owner[buffer] == COMPUTING |-> $past(
        close_ok[buffer]
    ))
    else
      $error(
          "aw_merge: buffer %0d became COMPUTING before it was handed over and complete", buffer
      );

    a_computing_from_filling :
    assert property (@(posedge clk) disable iff (!rst_n)
        owner[buffer] == FREE |=> owner[buffer] != COMPUTING)
    else $error("aw_merge: buffer %0d went from FREE to COMPUTING", buffer);

    // No allocation while the job has an error or before its list passed
    a_alloc_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        owner[buffer] == FREE ##1 owner[buffer] == FILLING |-> $past(
        alloc_ok[buffer]
    ))
    else $error("aw_merge: buffer %0d allocated while the job has an error", buffer);

    a_computing_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl_buf_computing[buffer] == (owner[buffer] == COMPUTING))
    else $error("aw_merge: ctl_buf_computing[%0d] differs from the owner state", buffer);

    a_computing_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        owner[buffer] == COMPUTING && !(acc_buf_release && acc_buf_release_buf == buffer) |=>
        owner[buffer] == COMPUTING)
    else $error("aw_merge: buffer %0d left COMPUTING without its release", buffer);

    // A buffer leaves FILLING for FREE only when every read issued for it
    // has returned and none is still offered, and only in a failed job.
    a_free_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        owner[buffer] == FILLING ##1 owner[buffer] == FREE |-> $past(
        quiet[buffer]
    ))
    else $error("aw_merge: buffer %0d went FREE with reads outstanding", buffer);

    a_free_after_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        owner[buffer] == FILLING ##1 owner[buffer] == FREE |-> $past(
        failing[buffer]
    ))
    else $error("aw_merge: buffer %0d went FREE from FILLING without an error", buffer);

  end

  // ---- Transfers only in the owner's state ----
  a_write_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_mbuf_wr_en |-> owner[fetch_mbuf_wr_buf] == FILLING)
  else
    $error(
        "aw_merge: result beat written to buffer %0d in state %0d",
        fetch_mbuf_wr_buf,
        owner[fetch_mbuf_wr_buf]
    );

  a_lse_filling :
  assert property (@(posedge clk) disable iff (!rst_n) lse_beat |-> owner[lse_buf] == FILLING)
  else
    $error(
        "aw_merge: log-sum-exp line written to buffer %0d in state %0d", lse_buf, owner[lse_buf]
    );

  a_write_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_mbuf_wr_en |-> returned[fetch_mbuf_wr_buf] < issued[fetch_mbuf_wr_buf] &&
      covered[fetch_mbuf_wr_buf][fetch_mbuf_wr_addr] && !written[fetch_mbuf_wr_buf][fetch_mbuf_wr_addr])
  else
    $error(
        "aw_merge: result beat for buffer %0d word %0d that it did not request",
        fetch_mbuf_wr_buf,
        fetch_mbuf_wr_addr
    );

  a_lse_issued :
  assert property (@(posedge clk) disable iff (!rst_n) lse_beat |-> lse_issued[lse_buf] && !lse_got[lse_buf])
  else $error("aw_merge: log-sum-exp line for buffer %0d that it did not request", lse_buf);

  a_read_computing :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_buf_rd_en |-> owner[acc_buf_rd_buf] == COMPUTING && handed[acc_buf_rd_buf])
  else
    $error(
        "aw_merge: accumulator read of buffer %0d in state %0d",
        acc_buf_rd_buf,
        owner[acc_buf_rd_buf]
    );

  a_lse_request_filling :
  assert property (@(posedge clk) disable iff (!rst_n) lse_req |-> owner[lse_req_buf] == FILLING)
  else
    $error(
        "aw_merge: log-sum-exp read requested for buffer %0d, which is not FILLING", lse_req_buf
    );

  a_dr_request_filling :
  assert property (@(posedge clk) disable iff (!rst_n) merge_dr_valid |-> owner[merge_dr_buf] == FILLING)
  else
    $error("aw_merge: result burst requested for buffer %0d, which is not FILLING", merge_dr_buf);

  a_one_new_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      lse_claim && dr_claim |-> lse_req_buf == merge_dr_buf)
  else $error("aw_merge: two partials started in one cycle");

  // ---- Result bursts ----
  a_dr_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_dr_valid |-> merge_dr_beats >= 1 && merge_dr_beats <= 16 && merge_dr_addr[5:0] == 0 &&
      merge_dr_addr[11:6] + merge_dr_beats <= 64 && merge_dr_offset + merge_dr_beats <= WORDS)
  else
    $error("aw_merge: result burst at %h of %0d beats is malformed", merge_dr_addr, merge_dr_beats);

  a_lse_first :
  assert property (@(posedge clk) disable iff (!rst_n) merge_dr_valid |-> lse_issued[merge_dr_buf])
  else $error("aw_merge: result burst of buffer %0d before its log-sum-exp request", merge_dr_buf);

  a_dr_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_dr_valid |-> 7'(merge_dr_offset) == (fresh[merge_dr_buf] ? 7'd0 : next_off[merge_dr_buf]))
  else $error("aw_merge: result burst of buffer %0d out of offset order", merge_dr_buf);

  a_dr_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_dr_valid |-> merge_dr_addr == list_entry[dr_part[5:0]][47:0] + 48'(64 * merge_dr_offset))
  else
    $error(
        "aw_merge: result burst of partial %0d at %h, not at its list address",
        dr_part,
        merge_dr_addr
    );

  a_lse_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      lse_req |-> merge_rd_beats == 1 && merge_rd_user[6:2] == 0 &&
      merge_rd_addr == list_entry[lse_part[5:0]][47:0] + 48'd4096)
  else
    $error(
        "aw_merge: log-sum-exp read of partial %0d at %h, not at its list address",
        lse_part,
        merge_rd_addr
    );

  // ---- Partials in list order ----
  // A partial's first request comes only once every read of the partial
  // before it has been issued, and never past K.
  a_parts_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> parts_started < job_count &&
      (parts_started == 0 || fresh[last_buf] || (issued[last_buf] == WORDS && lse_issued[last_buf])))
  else
    $error("aw_merge: partial %0d requested before every read of the previous one", parts_started);

  // A request counts as new when it was not held over from the cycle before
  logic rd_held;
  logic dr_held;

  always @(posedge clk) begin
    rd_held <= merge_rd_valid && !fetch_rd_ready;
    dr_held <= merge_dr_valid && !fetch_dr_ready;
  end

  a_no_new_rd_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) merge_rd_valid && !rd_held |-> !job_failing)
  else $error("aw_merge: control read requested after the job's error report");

  a_no_new_dr_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) merge_dr_valid && !dr_held |-> !job_failing)
  else $error("aw_merge: result burst requested after the job's error report");

  // ==========================================================================
  // ---- Hand-off and release ----
  // ==========================================================================
  a_hand_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_fire |-> owner[ctl_cmd_buf] == FILLING && !handed[ctl_cmd_buf] && lse_got[ctl_cmd_buf] &&
      !errored[ctl_cmd_buf] && !job_failing && !err_beat)
  else
    $error(
        "aw_merge: buffer %0d handed over without its log-sum-exp line, in error or twice",
        ctl_cmd_buf
    );

  a_hand_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_fire |-> !fresh[ctl_cmd_buf] && part_of[ctl_cmd_buf] == parts_handed)
  else
    $error(
        "aw_merge: partial %0d handed over in place of partial %0d",
        part_of[ctl_cmd_buf],
        parts_handed
    );

  a_hand_lse :
  assert property (@(posedge clk) disable iff (!rst_n) hand_fire |->
      ctl_cmd_lse == lse_line[ctl_cmd_buf])
  else
    $error("aw_merge: hand-off of buffer %0d with a log-sum-exp line it did not read", ctl_cmd_buf);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_buf_release |-> handed[acc_buf_release_buf] && owner[acc_buf_release_buf] == COMPUTING)
  else $error("aw_merge: buffer %0d released without a hand-off", acc_buf_release_buf);

  a_end_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_fire |-> (ctl_cmd_ok ? (parts_handed == job_count && !job_failing && !err_beat && !(|filling)) :
                    job_failing))
  else
    $error(
        "aw_merge: end command with ok %0d after %0d of %0d partials",
        ctl_cmd_ok,
        parts_handed,
        job_count
    );

  // ==========================================================================
  // ---- Errors and job end ----
  // ==========================================================================
  logic ended;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= 1'b0;
    end else if (job_start) begin
      ended <= 1'b0;
    end else if (end_fire) begin
      ended <= 1'b1;
    end
  end

  a_err_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_err_valid |-> active && merge_err_ctx == job_ctx && !merge_done)
  else $error("aw_merge: error report outside its job or in the cycle of merge_done");

  a_err_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_err_valid |->
      (merge_err_rank == {PH_LIST, 15'd0, STEP_LIST_READ} && merge_err_code == ST_BUSERR) ||
      (merge_err_rank == {PH_LIST, 15'd0, STEP_LIST_CHECK} && merge_err_code == ST_BADDESC) ||
      (merge_err_rank[19:17] == PH_PARTIAL && merge_err_rank[1:0] == STEP_PARTIAL &&
       merge_err_rank[16:2] < 15'(job_count) && merge_err_code == ST_BUSERR))
  else $error("aw_merge: error report with rank %h and code %0d", merge_err_rank, merge_err_code);

  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_done |-> ended && merge_done_ok == !job_failed)
  else $error("aw_merge: merge_done before the end command or with the wrong ok flag");

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_done |-> buf_state_q == '0 && !merge_rd_valid && !merge_dr_valid)
  else $error("aw_merge: merge_done with a buffer owned or a read offered");

  a_acc_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) acc_done |-> ended && acc_done_ctx == job_ctx)
  else $error("aw_merge: acc_done without an end command before it");

  // ==========================================================================
  // ---- Final streams ----
  // ==========================================================================
  // Every ok merge_done owes one stream of 64 words, in the order of the
  // merge_done pulses.
  logic [  1:0] owed_ctx                                      [$];
  logic [  6:0] out_words;
  logic [511:0] stream_m;
  logic [511:0] stream_l;

  wire          out_fire = merge_out_valid && out_merge_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_ctx.delete();
      out_words <= '0;
    end else begin
      if (out_fire) begin
        out_words <= merge_out_last ? 7'd0 : out_words + 1'b1;
        if (out_words == 0) begin
          stream_m <= merge_out_m;
          stream_l <= merge_out_l;
        end
        if (merge_out_last && owed_ctx.size() > 0) void'(owed_ctx.pop_front());
      end
      if (merge_done && merge_done_ok) owed_ctx.push_back(merge_done_ctx);
    end
  end

  a_stream_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_out_valid |-> owed_ctx.size() > 0 && merge_out_ctx == owed_ctx[0])
  else $error("aw_merge: stream word without an ok merge_done for its context");

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_out_valid |-> {merge_out_row, merge_out_chunk} == out_words[5:0] &&
      merge_out_last == (out_words == 7'd63))
  else
    $error(
        "aw_merge: stream word %0d with row %0d chunk %0d last %0d",
        out_words,
        merge_out_row,
        merge_out_chunk,
        merge_out_last
    );

  a_stream_rows_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_out_valid && out_words != 0 |-> merge_out_m == stream_m && merge_out_l == stream_l)
  else $error("aw_merge: row maxima or sums changed within a stream");

endmodule
