// ============================================================================
// aw_merge_acc_sva.sv : merge accumulator pipeline and row state checker
// ============================================================================

module aw_merge_acc_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ctl_cmd_valid,
    input logic         acc_cmd_ready,
    input logic         ctl_cmd_end,
    input logic         ctl_cmd_ok,
    input logic [  1:0] ctl_cmd_buf,
    input logic         acc_buf_rd_en,
    input logic [  1:0] acc_buf_rd_buf,
    input logic [  5:0] acc_buf_rd_addr,
    input logic [  3:0] ctl_buf_computing,
    input logic         acc_buf_release,
    input logic [  1:0] acc_buf_release_buf,
    input logic         acc_done,
    input logic         merge_out_valid,
    input logic         out_merge_ready,
    input logic         merge_out_last,
    input logic         row_busy_q,
    input logic         read_now,
    input logic         read_bank,
    input logic [  5:0] read_addr,
    input logic         write_now,
    input logic         write_bank,
    input logic [  5:0] write_addr,
    input logic [511:0] m_q,
    input logic [511:0] l_q,
    input logic [ 15:0] nan_q
);

  // Cycles from a beat's buffer read to its accumulator write, and to the
  // release of its buffer after beat 63
  localparam int WRITE_DELAY = 11;
  localparam int RELEASE_DELAY = 3;

  wire cmd_fire = ctl_cmd_valid && acc_cmd_ready;
  wire hand_fire = cmd_fire && !ctl_cmd_end;
  wire end_fire = cmd_fire && ctl_cmd_end;
  wire out_fire = merge_out_valid && out_merge_ready;

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        acc_cmd_ready,
        acc_buf_rd_en,
        acc_buf_release,
        acc_done,
        merge_out_valid,
        read_now,
        write_now
      }
  ))
  else $error("aw_merge_acc: unknown control");

  // ---- Reset ----
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !acc_cmd_ready && !acc_buf_rd_en && !acc_buf_release && !acc_done && !merge_out_valid &&
      !read_now && !write_now)
  else $error("aw_merge_acc: port open in reset");

  // ---- Job phases ----
  // A job is open from its first command to acc_done, and an ok job then
  // streams until aw_out takes word 63.
  logic ended;
  logic end_ok;
  logic streaming;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended     <= 1'b0;
      end_ok    <= 1'b0;
      streaming <= 1'b0;
    end else begin
      if (end_fire) begin
        ended  <= 1'b1;
        end_ok <= ctl_cmd_ok;
      end
      if (acc_done) begin
        ended     <= 1'b0;
        streaming <= end_ok;
      end
      if (out_fire && merge_out_last) streaming <= 1'b0;
    end
  end

  a_no_command_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) (ended || streaming) |-> !acc_cmd_ready)
  else $error("aw_merge_acc: command port open between an end command and the end of its job");

  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) acc_done |-> ended)
  else $error("aw_merge_acc: acc_done without an end command");

  a_stream_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) merge_out_valid |-> streaming)
  else $error("aw_merge_acc: stream word outside the stream of an ok job");

  a_stream_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) streaming |-> !write_now && !acc_buf_rd_en)
  else $error("aw_merge_acc: beat read or accumulator write during a final stream");

  a_stream_rows_still :
  assert property (@(posedge clk) disable iff (!rst_n) streaming && $past(
      streaming
  ) |-> $stable(
      {m_q, l_q, nan_q}
  ))
  else $error("aw_merge_acc: row state changed during a final stream");

  // ---- Row state reset ----
  // After a failed job's acc_done and after the last word of a stream, every
  // row holds M = negative infinity, l = +0 and no NaN mark.
  a_rows_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_done && !end_ok) || (out_fire && merge_out_last) |=>
      m_q == {16{32'hFF80_0000}} && l_q == '0 && nan_q == '0)
  else $error("aw_merge_acc: row state not reset at the end of a job");

  a_take_rows_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hand_fire |-> !row_busy_q)
  else $error("aw_merge_acc: partial taken while the rows of the previous one issue");

  // ---- Hand-off order, beat order and releases ----
  // Partials are read in hand-off order, beats 0 to 63 of one buffer at a
  // time. A failed end drops each handed partial of which no beat has been
  // read, and a dropped buffer is released unread exactly when its bit of
  // ctl_buf_computing was high at the end command.
  logic [1:0] order       [$];
  logic [6:0] reads       [4];
  logic [3:0] handed;
  logic [3:0] release_due;

  logic [1:0] order_head;
  logic       order_empty;

  always @(*) begin
    order_empty = (order.size() == 0);
    order_head  = order_empty ? 2'd0 : order[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order.delete();
      handed      <= '0;
      release_due <= '0;
      for (int index = 0; index < 4; index++) reads[index] <= '0;
    end else begin
      if (acc_buf_rd_en) begin
        reads[acc_buf_rd_buf] <= reads[acc_buf_rd_buf] + 1'b1;
        if (acc_buf_rd_addr == 6'd63 && order.size() > 0) void'(order.pop_front());
      end
      if (end_fire && !ctl_cmd_ok) begin
        for (int index = order.size() - 1; index >= 0; index--) begin
          if (reads[order[index]] == 0 && !(acc_buf_rd_en && acc_buf_rd_buf == order[index])) begin
            if (ctl_buf_computing[order[index]]) release_due[order[index]] <= 1'b1;
            else handed[order[index]] <= 1'b0;
            order.delete(index);
          end
        end
      end
      if (acc_buf_release) begin
        handed[acc_buf_release_buf]      <= 1'b0;
        release_due[acc_buf_release_buf] <= 1'b0;
      end
      if (hand_fire) begin
        order.push_back(ctl_cmd_buf);
        handed[ctl_cmd_buf]      <= 1'b1;
        release_due[ctl_cmd_buf] <= 1'b0;
        reads[ctl_cmd_buf]       <= '0;
      end
    end
  end

  a_hand_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) hand_fire |-> !handed[ctl_cmd_buf])
  else $error("aw_merge_acc: buffer %0d handed again before its release", ctl_cmd_buf);

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_buf_rd_en |-> !order_empty && acc_buf_rd_buf == order_head &&
                        acc_buf_rd_addr == reads[acc_buf_rd_buf][5:0] &&
                        ctl_buf_computing[acc_buf_rd_buf])
  else
    $error(
        "aw_merge_acc: read of buffer %0d word %0d out of order or not COMPUTING",
        acc_buf_rd_buf,
        acc_buf_rd_addr
    );

  // Beat 63 reads, delayed to their release cycle
  logic [RELEASE_DELAY:1] last_read;
  logic [1:0] last_buf[1:RELEASE_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read <= '0;
    end else begin
      last_read <= {last_read[RELEASE_DELAY-1:1], acc_buf_rd_en && acc_buf_rd_addr == 6'd63};
    end
  end

  always @(posedge clk) begin
    last_buf[1] <= acc_buf_rd_buf;
    for (int stage = 2; stage <= RELEASE_DELAY; stage++) last_buf[stage] <= last_buf[stage-1];
  end

  a_release_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_buf_release && !release_due[acc_buf_release_buf] |->
      handed[acc_buf_release_buf] && reads[acc_buf_release_buf] == 7'd64 &&
      last_read[RELEASE_DELAY] && last_buf[RELEASE_DELAY] == acc_buf_release_buf)
  else $error("aw_merge_acc: buffer %0d released but not after its beat 63", acc_buf_release_buf);

  a_read_release_due :
  assert property (@(posedge clk) disable iff (!rst_n) last_read[RELEASE_DELAY] |-> acc_buf_release)
  else $error("aw_merge_acc: no release in the cycle after the data of beat 63");

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) acc_buf_release |-> handed[acc_buf_release_buf])
  else $error("aw_merge_acc: buffer %0d released twice or never handed", acc_buf_release_buf);

  a_done_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_done |-> order_empty && release_due == '0)
  else $error("aw_merge_acc: acc_done with a partial still held or a drop release owed");

  // ---- Accumulator banks ----
  // Each bank takes one access a cycle. A beat's write lands exactly 11
  // cycles after its buffer read, and no beat reads a word whose earlier
  // write is still in the pipeline.
  logic [WRITE_DELAY:1] issue_valid;
  logic [5:0] issue_word[1:WRITE_DELAY];
  logic write_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= '0;
    end else begin
      issue_valid <= {issue_valid[WRITE_DELAY-1:1], acc_buf_rd_en};
    end
  end

  always @(posedge clk) begin
    issue_word[1] <= acc_buf_rd_addr;
    for (int stage = 2; stage <= WRITE_DELAY; stage++) issue_word[stage] <= issue_word[stage-1];
  end

  always @(*) begin
    write_pending = 1'b0;
    for (int stage = 1; stage <= WRITE_DELAY; stage++) begin
      if (issue_valid[stage] && issue_word[stage] == acc_buf_rd_addr) write_pending = 1'b1;
    end
  end

  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_now && write_now && read_bank == write_bank))
  else $error("aw_merge_acc: read and write of bank %0d in one cycle", read_bank);

  a_read_words_used :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> !read_addr[5])
  else $error("aw_merge_acc: accumulator read past word 31 of its bank");

  a_write_words_used :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> !write_addr[5])
  else $error("aw_merge_acc: accumulator write past word 31 of its bank");

  a_beat_read_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_now && !streaming |-> acc_buf_rd_en && {read_addr[4:0], read_bank} == acc_buf_rd_addr)
  else $error("aw_merge_acc: accumulator read that is not the word of its beat");

  a_write_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_now |-> issue_valid[WRITE_DELAY] && issue_word[WRITE_DELAY] == {write_addr[4:0], write_bank})
  else $error("aw_merge_acc: accumulator write without its beat 11 cycles before");

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) acc_buf_rd_en |-> !write_pending)
  else $error("aw_merge_acc: word %0d read while its earlier write is in flight", acc_buf_rd_addr);

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) acc_done |-> issue_valid == '0 && !row_busy_q)
  else $error("aw_merge_acc: acc_done with a beat or a row still in flight");

endmodule
