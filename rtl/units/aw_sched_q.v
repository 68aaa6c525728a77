// ============================================================================
// aw_sched_q.v : Q array reads and the Q store
// ============================================================================

module aw_sched_q (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    start_qaddr,
    q_stop,
    sched_rd_valid,
    fetch_rd_ready,
    sched_rd_addr,
    sched_rd_beats,
    sched_rd_ctx,
    sched_rd_urgent,
    sched_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_ctx,
    rd_first_beat,
    fetch_rd_beat,
    q_done,
    q_busy,
    q_err_valid,
    q_err_ctx,
    qk_q_rd_en,
    qk_q_rd_addr,
    sched_q_rd_gnt,
    sched_q_rd_valid,
    sched_q_rd_data
);

  `include "aw_params.vh"
  `include "aw_codes.vh"

  localparam Q_BEATS = 64;
  localparam COUNT_W = 7;
  localparam BEAT_W = 6;
  localparam [COUNT_W-1:0] Q_BEATS_C = Q_BEATS;
  localparam [COUNT_W-1:0] BURST_C = AW_BURST_BEATS;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire csr_start_valid;
  input wire [AW_CTX_W-1:0] csr_start_ctx;
  input wire csr_start_urgent;
  input wire [AW_ADDR_W-1:0] start_qaddr;
  input wire [AW_CTX_NUM-1:0] q_stop;
  output wire sched_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] sched_rd_addr;
  output wire [AW_BEATS_W-1:0] sched_rd_beats;
  output wire [AW_CTX_W-1:0] sched_rd_ctx;
  output wire sched_rd_urgent;
  output wire [AW_USER_W-1:0] sched_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [BEAT_W-1:0] rd_first_beat;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  output wire [AW_CTX_NUM-1:0] q_done;
  output wire [AW_CTX_NUM-1:0] q_busy;
  output wire q_err_valid;
  output wire [AW_CTX_W-1:0] q_err_ctx;
  input wire qk_q_rd_en;
  input wire [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  output wire sched_q_rd_gnt;
  output wire sched_q_rd_valid;
  output wire [AW_DATA_W-1:0] sched_q_rd_data;

  // ---- Per-context read state ----
  reg  [           AW_CTX_NUM-1:0] urgent_q;
  reg  [           AW_CTX_NUM-1:0] err_q;
  reg  [ AW_CTX_NUM*AW_ADDR_W-1:0] addr_q;
  reg  [   AW_CTX_NUM*COUNT_W-1:0] issued_q;
  reg  [   AW_CTX_NUM*COUNT_W-1:0] recv_q;

  // ---- Burst request register ----
  reg                              req_valid_q;
  reg  [            AW_ADDR_W-1:0] req_addr_q;
  reg  [           AW_BEATS_W-1:0] req_beats_q;
  reg  [             AW_CTX_W-1:0] req_ctx_q;
  reg                              req_urgent_q;
  reg  [               BEAT_W-1:0] req_beat_q;
  reg                              advance_q;

  // ---- Store write stage ----
  reg                              wr_s1;
  reg                              wr_err_s1;
  reg  [             AW_CTX_W-1:0] wr_ctx_s1;
  reg  [               BEAT_W-1:0] wr_beat_s1;
  reg  [            AW_DATA_W-1:0] wr_data_s1;

  // ---- Store read stages ----
  reg                              rd_s1;
  reg                              rd_s2;
  reg  [            AW_DATA_W-1:0] rd_data_s2;

  // ---- Next burst per context ----
  // A burst is at most 16 beats, stops at the 4 KiB boundary and never
  // passes the end of the array.
  wire [AW_CTX_NUM*AW_BEATS_W-1:0] burst_beats;
  wire [           AW_CTX_NUM-1:0] want;

  genvar ctx;
  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_burst
      wire [COUNT_W-1:0] left = Q_BEATS_C - issued_q[ctx*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] to_boundary = Q_BEATS_C - {1'b0, addr_q[ctx*AW_ADDR_W+AW_BEAT_SHIFT+:BEAT_W]};
      wire [AW_BEATS_W-1:0] limit = (to_boundary < BURST_C) ? to_boundary[AW_BEATS_W-1:0] : BURST_C[AW_BEATS_W-1:0];
      assign burst_beats[ctx*AW_BEATS_W+:AW_BEATS_W] =
          (left < {{(COUNT_W - AW_BEATS_W) {1'b0}}, limit}) ? left[AW_BEATS_W-1:0] : limit;
      assign want[ctx] = (left != {COUNT_W{1'b0}}) && !q_stop[ctx] &&
          !(csr_start_valid && (csr_start_ctx == ctx));
    end
  endgenerate

  // ---- Request pick ----
  // Urgent contexts first, then the lowest number.
  wire    [AW_CTX_NUM-1:0] urgent_want = want & urgent_q;
  wire    [AW_CTX_NUM-1:0] pick_set = (|urgent_want) ? urgent_want : want;
  wire    [AW_CTX_NUM-1:0] pick = pick_set & ~(pick_set - 1'b1);
  wire                     load = !req_valid_q && (|pick_set);

  reg     [  AW_CTX_W-1:0] pick_ctx;
  integer                  index;
  always @* begin
    pick_ctx = {AW_CTX_W{1'b0}};
    for (index = 0; index < AW_CTX_NUM; index = index + 1) begin
      if (pick[index]) begin
        pick_ctx = index[AW_CTX_W-1:0];
      end
    end
  end

  wire [AW_BEATS_W-1:0] pick_beats = burst_beats[pick_ctx*AW_BEATS_W+:AW_BEATS_W];
  wire [ AW_ADDR_W-1:0] pick_addr = addr_q[pick_ctx*AW_ADDR_W+:AW_ADDR_W];
  wire [    BEAT_W-1:0] pick_first = issued_q[pick_ctx*COUNT_W+:BEAT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (fetch_rd_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      req_addr_q   <= pick_addr;
      req_beats_q  <= pick_beats;
      req_ctx_q    <= pick_ctx;
      req_urgent_q <= urgent_q[pick_ctx];
      req_beat_q   <= pick_first;
    end
  end

  assign sched_rd_valid  = req_valid_q;
  assign sched_rd_addr   = req_addr_q;
  assign sched_rd_beats  = req_beats_q;
  assign sched_rd_ctx    = req_ctx_q;
  assign sched_rd_urgent = req_urgent_q;
  assign sched_rd_user   = {req_ctx_q, req_beat_q};

  // ---- Address advance ----
  // The loaded context's Q address moves past its burst one cycle after the
  // load, from the request register, so that the 48-bit add starts and ends
  // at registers. The old address is left for that one cycle, in which the
  // full request register keeps every context from being loaded.
  wire [AW_ADDR_W-1:0] next_addr = req_addr_q +
      {{(AW_ADDR_W - AW_BEATS_W - AW_BEAT_SHIFT) {1'b0}}, req_beats_q, {AW_BEAT_SHIFT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= load;
    end
  end

  // ---- Returned beats ----
  // The beat number is the burst's first beat, carried in the user field,
  // plus the beat count within the burst.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_s1 <= 1'b0;
    end else begin
      wr_s1 <= fetch_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (fetch_rd_valid) begin
      wr_err_s1  <= fetch_rd_err;
      wr_ctx_s1  <= fetch_rd_ctx;
      wr_beat_s1 <= rd_first_beat + {{(BEAT_W - AW_BEAT_IDX_W) {1'b0}}, fetch_rd_beat};
      wr_data_s1 <= fetch_rd_data;
    end
  end

  // ---- Context state ----
  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_ctx
      wire start_hit = csr_start_valid && (csr_start_ctx == ctx);
      wire load_hit = load && pick[ctx];
      wire advance_hit = advance_q && (req_ctx_q == ctx);
      wire beat_hit = wr_s1 && (wr_ctx_s1 == ctx);
      wire [AW_BEATS_W-1:0] beats = burst_beats[ctx*AW_BEATS_W+:AW_BEATS_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          urgent_q[ctx]                    <= 1'b0;
          err_q[ctx]                       <= 1'b0;
          addr_q[ctx*AW_ADDR_W+:AW_ADDR_W] <= {AW_ADDR_W{1'b0}};
          issued_q[ctx*COUNT_W+:COUNT_W]   <= Q_BEATS_C;
          recv_q[ctx*COUNT_W+:COUNT_W]     <= {COUNT_W{1'b0}};
        end else if (start_hit) begin
          urgent_q[ctx]                    <= csr_start_urgent;
          err_q[ctx]                       <= 1'b0;
          addr_q[ctx*AW_ADDR_W+:AW_ADDR_W] <= start_qaddr;
          issued_q[ctx*COUNT_W+:COUNT_W]   <= {COUNT_W{1'b0}};
          recv_q[ctx*COUNT_W+:COUNT_W]     <= {COUNT_W{1'b0}};
        end else begin
          if (advance_hit) begin
            addr_q[ctx*AW_ADDR_W+:AW_ADDR_W] <= next_addr;
          end
          if (load_hit) begin
            issued_q[ctx*COUNT_W+:COUNT_W] <= issued_q[ctx*COUNT_W+:COUNT_W] +
                {{(COUNT_W - AW_BEATS_W) {1'b0}}, beats};
          end
          if (beat_hit) begin
            recv_q[ctx*COUNT_W+:COUNT_W] <= recv_q[ctx*COUNT_W+:COUNT_W] + 1'b1;
            if (wr_err_s1) begin
              err_q[ctx] <= 1'b1;
            end
          end
        end
      end

      assign q_done[ctx] = (recv_q[ctx*COUNT_W+:COUNT_W] == Q_BEATS_C) && !err_q[ctx];
      // A context stays busy while beats are still to be requested, are in
      // the request register or have not come back.
      assign q_busy[ctx] = (issued_q[ctx*COUNT_W+:COUNT_W] != recv_q[ctx*COUNT_W+:COUNT_W]) ||
          (req_valid_q && (req_ctx_q == ctx)) ||
          ((issued_q[ctx*COUNT_W+:COUNT_W] != Q_BEATS_C) && !q_stop[ctx]);
    end
  endgenerate

  assign q_err_valid = wr_s1 && wr_err_s1;
  assign q_err_ctx   = wr_ctx_s1;

  // ---- Q store ----
  // Writes from the read data channel take the port, and aw_qk is granted
  // only in cycles without one.
  wire                        gnt = qk_q_rd_en && !wr_s1;
  wire [AW_QSTORE_ADDR_W-1:0] store_addr = wr_s1 ? {wr_ctx_s1, wr_beat_s1} : qk_q_rd_addr;
  wire [       AW_DATA_W-1:0] store_rdata;

  aw_lib_ram_sp #(
      .WIDTH(AW_DATA_W),
      .DEPTH(AW_QSTORE_DEPTH)
  ) u_store (
      .clk  (clk),
      .en   (wr_s1 || gnt),
      .we   (wr_s1),
      .addr (store_addr),
      .wdata(wr_data_s1),
      .rdata(store_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1 <= 1'b0;
      rd_s2 <= 1'b0;
    end else begin
      rd_s1 <= gnt;
      rd_s2 <= rd_s1;
    end
  end

  always @(posedge clk) begin
    if (rd_s1) begin
      rd_data_s2 <= store_rdata;
    end
  end

  assign sched_q_rd_gnt   = gnt;
  assign sched_q_rd_valid = rd_s2;
  assign sched_q_rd_data  = rd_data_s2;

endmodule
