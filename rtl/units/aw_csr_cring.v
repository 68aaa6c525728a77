// ============================================================================
// aw_csr_cring.v : job ends, output tickets and completion ring
// ============================================================================

module aw_csr_cring #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    regs_cring_base,
    regs_cring_size,
    regs_cring_cons,
    ring_end_valid,
    ring_end_ctx,
    ring_end_status,
    ring_ctx_tag,
    ring_ctx_urgent,
    ring_ctx_merge,
    ring_ctx_index,
    ring_ctx_age,
    ring_ctx_out_addr,
    sched_end_valid,
    csr_end_ready,
    sched_end_ctx,
    sched_end_status,
    sched_end_pages,
    sched_end_mode,
    append_sat_count,
    csr_tkt_valid,
    out_tkt_ready,
    csr_tkt_ctx,
    csr_tkt_mode,
    csr_tkt_out_addr,
    csr_tkt_rec_addr,
    csr_tkt_record,
    out_rec_done,
    out_rec_done_ctx,
    out_rec_done_err,
    out_rec_done_rewritten,
    cring_free,
    cring_free_ctx,
    cring_prod,
    cring_reserved,
    cring_post,
    cring_post_failed,
    cring_post_recerr,
    cring_post_pages,
    cring_post_sat,
    cring_post_index
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire [AW_ADDR_W-1:0] regs_cring_base;
  input wire [AW_RING_SIZE_W-1:0] regs_cring_size;
  input wire [AW_RING_IDX_W-1:0] regs_cring_cons;
  input wire ring_end_valid;
  input wire [AW_CTX_W-1:0] ring_end_ctx;
  input wire [AW_STATUS_W-1:0] ring_end_status;
  input wire [AW_CTX_NUM*AW_TAG_W-1:0] ring_ctx_tag;
  input wire [AW_CTX_NUM-1:0] ring_ctx_urgent;
  input wire [AW_CTX_NUM-1:0] ring_ctx_merge;
  input wire [AW_CTX_NUM*AW_RING_IDX_W-1:0] ring_ctx_index;
  input wire [AW_CTX_NUM*AW_CYCLES_W-1:0] ring_ctx_age;
  input wire [AW_CTX_NUM*AW_ADDR_W-1:0] ring_ctx_out_addr;
  input wire sched_end_valid;
  output wire csr_end_ready;
  input wire [AW_CTX_W-1:0] sched_end_ctx;
  input wire [AW_STATUS_W-1:0] sched_end_status;
  input wire [AW_IDX_W-1:0] sched_end_pages;
  input wire [AW_MODE_W-1:0] sched_end_mode;
  input wire [AW_CTX_NUM*AW_SAT_W-1:0] append_sat_count;
  output wire csr_tkt_valid;
  input wire out_tkt_ready;
  output wire [AW_CTX_W-1:0] csr_tkt_ctx;
  output wire [AW_MODE_W-1:0] csr_tkt_mode;
  output wire [AW_ADDR_W-1:0] csr_tkt_out_addr;
  output wire [AW_ADDR_W-1:0] csr_tkt_rec_addr;
  output wire [AW_REC_W-1:0] csr_tkt_record;
  input wire out_rec_done;
  input wire [AW_CTX_W-1:0] out_rec_done_ctx;
  input wire out_rec_done_err;
  input wire out_rec_done_rewritten;
  output wire cring_free;
  output wire [AW_CTX_W-1:0] cring_free_ctx;
  output wire [AW_RING_IDX_W-1:0] cring_prod;
  output wire [AW_RING_IDX_W-1:0] cring_reserved;
  output wire cring_post;
  output wire cring_post_failed;
  output wire cring_post_recerr;
  output wire [AW_REC_PAGES_W-1:0] cring_post_pages;
  output wire [AW_REC_SAT_W-1:0] cring_post_sat;
  output wire [AW_RING_IDX_W-1:0] cring_post_index;

  localparam REC_SHIFT = $clog2(AW_REC_BYTES);
  localparam REC_OFFSET_W = AW_RING_IDX_W + REC_SHIFT;
  localparam QUEUE_W = AW_CTX_W + 1;

  // ---- Record slot offset ----
  function [REC_OFFSET_W-1:0] rec_offset;
    input [AW_RING_IDX_W-1:0] index;
    input [AW_RING_SIZE_W-1:0] size;
    integer i;
    reg [AW_RING_IDX_W-1:0] wrapped;
    begin
      for (i = 0; i < AW_RING_IDX_W; i = i + 1) begin
        wrapped[i] = index[i] & (i < size);
      end
      rec_offset = {wrapped, {REC_SHIFT{1'b0}}};
    end
  endfunction

  // ---- End capture ----
  // Ends from aw_sched and the unit's own ends (bad descriptor, descriptor
  // read error) can arrive together. Both are queued in one cycle, the
  // scheduler's first, so tickets keep the order in which ends are taken.
  reg open_q;
  reg [AW_STATUS_W-1:0] end_status_q[0:AW_CTX_NUM-1];
  reg [AW_IDX_W-1:0] end_pages_q[0:AW_CTX_NUM-1];
  reg [AW_MODE_W-1:0] end_mode_q[0:AW_CTX_NUM-1];
  reg [AW_CTX_NUM-1:0] end_own_q;
  reg [AW_REC_SAT_W-1:0] sat_q[0:AW_CTX_NUM-1];
  reg [AW_RING_IDX_W-1:0] rec_index_q[0:AW_CTX_NUM-1];

  wire sched_fire = sched_end_valid & open_q;
  integer c;

  assign csr_end_ready = open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < AW_CTX_NUM; c = c + 1) begin
      if (sched_fire && (sched_end_ctx == c[AW_CTX_W-1:0])) begin
        end_status_q[c] <= sched_end_status;
        end_pages_q[c]  <= sched_end_pages;
        end_mode_q[c]   <= sched_end_mode;
        end_own_q[c]    <= 1'b0;
      end else if (ring_end_valid && (ring_end_ctx == c[AW_CTX_W-1:0])) begin
        end_status_q[c] <= ring_end_status;
        end_pages_q[c]  <= {AW_IDX_W{1'b0}};
        end_mode_q[c]   <= AW_MODE_NONE;
        end_own_q[c]    <= 1'b1;
      end
    end
  end

  // ---- End queue ----
  reg [AW_CTX_W-1:0] queue_q[0:AW_CTX_NUM-1];
  reg [AW_CTX_W-1:0] queue_head_q;
  reg [QUEUE_W-1:0] queue_count_q;

  wire [AW_CTX_W-1:0] queue_tail = queue_head_q + queue_count_q[AW_CTX_W-1:0];
  wire [AW_CTX_W-1:0] queue_tail_next = queue_tail + {{(AW_CTX_W - 1) {1'b0}}, sched_fire};
  wire [AW_CTX_W-1:0] head_ctx = queue_q[queue_head_q];
  wire queue_any = (queue_count_q != {QUEUE_W{1'b0}});

  // ---- Completion entry reservation ----
  // An entry is free while reserved - CRING_CONS is below 2^SIZE. The full
  // flag is registered and so trails both indices by a cycle. That is safe,
  // because no entry is reserved in the cycle after a reservation, and a
  // stale CRING_CONS can only make the ring look fuller.
  reg [AW_RING_IDX_W-1:0] reserved_q;
  reg [AW_RING_IDX_W-1:0] prod_q;
  reg ring_full_q;
  reg [AW_ADDR_W-1:0] rec_addr_q;
  reg tkt_valid_q;

  wire [AW_RING_IDX_W-1:0] ring_used = reserved_q - regs_cring_cons;
  wire [AW_RING_IDX_W:0] ring_entries = {{AW_RING_IDX_W{1'b0}}, 1'b1} << regs_cring_size;
  wire ring_full = ({1'b0, ring_used} >= ring_entries);
  wire tkt_load = ~tkt_valid_q & queue_any & ~ring_full_q;
  wire tkt_fire = tkt_valid_q & out_tkt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= {AW_CTX_W{1'b0}};
      queue_count_q <= {QUEUE_W{1'b0}};
      reserved_q    <= {AW_RING_IDX_W{1'b0}};
      ring_full_q   <= 1'b1;
    end else begin
      ring_full_q <= ring_full;
      if (tkt_load) begin
        queue_head_q <= queue_head_q + 1'b1;
        reserved_q   <= reserved_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {{(QUEUE_W - 1) {1'b0}}, sched_fire} +
          {{(QUEUE_W - 1) {1'b0}}, ring_end_valid} - {{(QUEUE_W - 1) {1'b0}}, tkt_load};
    end
  end

  always @(posedge clk) begin
    if (sched_fire) begin
      queue_q[queue_tail] <= sched_end_ctx;
    end
    if (ring_end_valid) begin
      queue_q[queue_tail_next] <= ring_end_ctx;
    end
  end

  // ---- Record address ----
  // Registered like the full flag. CRING_BASE and CRING_SIZE change only
  // while no job is in flight. The base bits above the offset take the
  // carry as a select between two precomputed values, so the 48-bit carry
  // chain stays out of the cycle.
  wire [REC_OFFSET_W:0] rec_low = {1'b0, regs_cring_base[REC_OFFSET_W-1:0]} +
      {1'b0, rec_offset(reserved_q, regs_cring_size)};
  wire [AW_ADDR_W-REC_OFFSET_W-1:0] rec_high = regs_cring_base[AW_ADDR_W-1:REC_OFFSET_W];
  wire [AW_ADDR_W-REC_OFFSET_W-1:0] rec_high_carry = rec_high + 1'b1;

  always @(posedge clk) begin
    rec_addr_q <= {rec_low[REC_OFFSET_W] ? rec_high_carry : rec_high, rec_low[REC_OFFSET_W-1:0]};
  end

  // ---- Ticket ----
  wire [AW_SAT_W-1:0] head_sat_count = append_sat_count[head_ctx*AW_SAT_W+:AW_SAT_W];
  // aw_append never starts a merge job, so its count for the context is
  // that of an earlier job and is not used.
  wire [AW_REC_SAT_W-1:0] head_sat = ((VARIANT == AW_VARIANT_B16) || end_own_q[head_ctx] ||
      ring_ctx_merge[head_ctx]) ?
      {AW_REC_SAT_W{1'b0}} : {{(AW_REC_SAT_W - AW_SAT_W) {1'b0}}, head_sat_count};
  wire [AW_CYCLES_W-1:0] head_cycles = ring_ctx_age[head_ctx*AW_CYCLES_W+:AW_CYCLES_W];

  reg [AW_REC_W-1:0] head_record;

  always @(*) begin
    head_record = {AW_REC_W{1'b0}};
    head_record[AW_REC_TAG_LSB+:AW_TAG_W] = ring_ctx_tag[head_ctx*AW_TAG_W+:AW_TAG_W];
    head_record[AW_REC_STATUS_LSB+:AW_STATUS_W] = end_status_q[head_ctx];
    head_record[AW_REC_RING_BIT] = ring_ctx_urgent[head_ctx];
    head_record[AW_REC_INDEX_LSB+:AW_REC_INDEX_W] =
        ring_ctx_index[head_ctx*AW_RING_IDX_W+:AW_RING_IDX_W];
    head_record[AW_REC_PAGES_LSB+:AW_REC_PAGES_W] = {
      {(AW_REC_PAGES_W - AW_IDX_W) {1'b0}}, end_pages_q[head_ctx]
    };
    head_record[AW_REC_SAT_LSB+:AW_REC_SAT_W] = head_sat;
    head_record[AW_REC_CYCLES_LSB+:AW_CYCLES_W] = head_cycles;
  end

  reg [ AW_CTX_W-1:0] tkt_ctx_q;
  reg [AW_MODE_W-1:0] tkt_mode_q;
  reg [AW_ADDR_W-1:0] tkt_out_addr_q;
  reg [AW_ADDR_W-1:0] tkt_rec_addr_q;
  reg [ AW_REC_W-1:0] tkt_record_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tkt_valid_q <= 1'b0;
    end else begin
      if (tkt_load) begin
        tkt_valid_q <= 1'b1;
      end else if (tkt_fire) begin
        tkt_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tkt_load) begin
      tkt_ctx_q <= head_ctx;
      tkt_mode_q <= end_mode_q[head_ctx];
      tkt_out_addr_q <= ring_ctx_out_addr[head_ctx*AW_ADDR_W+:AW_ADDR_W];
      tkt_rec_addr_q <= rec_addr_q;
      tkt_record_q <= head_record;
      sat_q[head_ctx] <= head_sat;
      rec_index_q[head_ctx] <= reserved_q;
    end
  end

  // ---- Record posted ----
  reg post_q;
  reg post_failed_q;
  reg post_recerr_q;
  reg [AW_CTX_W-1:0] post_ctx_q;
  reg [AW_REC_PAGES_W-1:0] post_pages_q;
  reg [AW_REC_SAT_W-1:0] post_sat_q;
  reg [AW_RING_IDX_W-1:0] post_index_q;

  wire [AW_STATUS_W-1:0] done_status = out_rec_done_rewritten ? AW_ST_BUSERR :
      end_status_q[out_rec_done_ctx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q        <= 1'b0;
      post_failed_q <= 1'b0;
      post_recerr_q <= 1'b0;
      post_ctx_q    <= {AW_CTX_W{1'b0}};
      prod_q        <= {AW_RING_IDX_W{1'b0}};
    end else begin
      post_q <= out_rec_done;
      if (out_rec_done) begin
        post_failed_q <= (done_status != AW_ST_OK);
        post_recerr_q <= out_rec_done_err;
        post_ctx_q    <= out_rec_done_ctx;
      end
      if (post_q) begin
        prod_q <= prod_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_rec_done) begin
      post_pages_q <= {{(AW_REC_PAGES_W - AW_IDX_W) {1'b0}}, end_pages_q[out_rec_done_ctx]};
      post_sat_q   <= sat_q[out_rec_done_ctx];
      post_index_q <= rec_index_q[out_rec_done_ctx];
    end
  end

  // ---- Outputs ----
  assign csr_tkt_valid = tkt_valid_q;
  assign csr_tkt_ctx = tkt_ctx_q;
  assign csr_tkt_mode = tkt_mode_q;
  assign csr_tkt_out_addr = tkt_out_addr_q;
  assign csr_tkt_rec_addr = tkt_rec_addr_q;
  assign csr_tkt_record = tkt_record_q;

  assign cring_free = post_q;
  assign cring_free_ctx = post_ctx_q;
  assign cring_prod = prod_q;
  assign cring_reserved = reserved_q;
  assign cring_post = post_q;
  assign cring_post_failed = post_failed_q;
  assign cring_post_recerr = post_recerr_q;
  assign cring_post_pages = post_pages_q;
  assign cring_post_sat = post_sat_q;
  assign cring_post_index = post_index_q;

endmodule
