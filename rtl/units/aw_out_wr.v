// ============================================================================
// aw_out_wr.v : AXI write channels and burst arbiter
// ============================================================================

module aw_out_wr (
    clk,
    rst_n,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    res_aw_valid,
    res_aw_ready,
    res_aw_kind,
    res_aw_addr,
    res_aw_beats,
    res_wd_valid,
    res_wd_ready,
    res_wd_data,
    rec_data,
    rec_lane,
    res_b_valid,
    res_b_kind,
    res_b_err,
    append_wr_valid,
    out_append_wr_ready,
    append_wr_addr,
    append_wr_beats,
    append_wd_valid,
    out_append_wd_ready,
    append_wd_data,
    append_wd_strb,
    out_append_bresp_valid,
    out_append_bresp_err
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Field widths ----
  localparam REC_LANE_W = AW_BEAT_SHIFT - $clog2(AW_REC_BYTES);

  // ---- Burst kinds on the result ID ----
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_RESULT = 2'd0;
  localparam [KIND_W-1:0] KIND_REWRITE = 2'd2;

  input wire clk;
  input wire rst_n;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AW_ID_W-1:0] m_axi_awid;
  output wire [AW_ADDR_W-1:0] m_axi_awaddr;
  output wire [AW_LEN_W-1:0] m_axi_awlen;
  output wire [AW_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AW_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [AW_AXI_CACHE_W-1:0] m_axi_awcache;
  output wire [AW_AXI_PROT_W-1:0] m_axi_awprot;
  output wire [AW_AXI_QOS_W-1:0] m_axi_awqos;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [AW_DATA_W-1:0] m_axi_wdata;
  output wire [AW_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AW_ID_W-1:0] m_axi_bid;
  input wire [AW_AXI_RESP_W-1:0] m_axi_bresp;
  input wire res_aw_valid;
  output wire res_aw_ready;
  input wire [KIND_W-1:0] res_aw_kind;
  input wire [AW_ADDR_W-1:0] res_aw_addr;
  input wire [AW_BEATS_W-1:0] res_aw_beats;
  input wire res_wd_valid;
  output wire res_wd_ready;
  input wire [AW_DATA_W-1:0] res_wd_data;
  input wire [AW_REC_W-1:0] rec_data;
  input wire [REC_LANE_W-1:0] rec_lane;
  output wire res_b_valid;
  output wire [KIND_W-1:0] res_b_kind;
  output wire res_b_err;
  input wire append_wr_valid;
  output wire out_append_wr_ready;
  input wire [AW_ADDR_W-1:0] append_wr_addr;
  input wire [AW_BEATS_W-1:0] append_wr_beats;
  input wire append_wd_valid;
  output wire out_append_wd_ready;
  input wire [AW_DATA_W-1:0] append_wd_data;
  input wire [AW_STRB_W-1:0] append_wd_strb;
  output wire out_append_bresp_valid;
  output wire out_append_bresp_err;

  localparam ORDER_W = 1 + KIND_W + AW_BEATS_W;
  localparam OUTSTANDING_W = 4;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = AW_WR_OUTSTANDING;
  localparam [OUTSTANDING_W-1:0] APPEND_RESERVED = 2;
  localparam [OUTSTANDING_W-1:0] RESULT_OUTSTANDING_MAX = OUTSTANDING_MAX - APPEND_RESERVED;
  localparam [AW_AXI_SIZE_W-1:0] AXI_SIZE_64B = 3'd6;
  localparam [AW_AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam [AW_AXI_CACHE_W-1:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // ==========================================================================
  // Address channel
  // ==========================================================================
  reg awvalid_q;
  reg [AW_ID_W-1:0] awid_q;
  reg [AW_ADDR_W-1:0] awaddr_q;
  reg [AW_LEN_W-1:0] awlen_q;
  reg awappend_q;
  reg [KIND_W-1:0] awkind_q;
  reg [OUTSTANDING_W-1:0] outstanding_q;

  wire kind_push_ready;
  wire [OUTSTANDING_W-1:0] kind_count;
  wire aw_slot = (!awvalid_q || m_axi_awready) && (outstanding_q < OUTSTANDING_MAX);

  // Two slots are kept for the K and V rows of an append, because the job's
  // first KV read waits for both append responses.
  wire result_slot = aw_slot && kind_push_ready && (kind_count < RESULT_OUTSTANDING_MAX);

  // Append bursts go first. The append unit sends two single bursts per job,
  // so results are never held for long.
  wire pick_append = append_wr_valid;
  wire aw_load = pick_append ? aw_slot : result_slot && res_aw_valid;
  wire load_result = aw_load && !pick_append;

  wire [AW_BEATS_W-1:0] load_beats = pick_append ? append_wr_beats : res_aw_beats;
  wire [AW_ADDR_W-1:0] load_addr = pick_append ? append_wr_addr : res_aw_addr;

  wire b_fire = m_axi_bvalid && m_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q     <= 1'b0;
      outstanding_q <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (aw_load) begin
        awvalid_q <= 1'b1;
      end else if (m_axi_awready) begin
        awvalid_q <= 1'b0;
      end
      outstanding_q <= outstanding_q + {{(OUTSTANDING_W - 1) {1'b0}}, aw_load} -
          {{(OUTSTANDING_W - 1) {1'b0}}, b_fire};
    end
  end

  // ID and length are control outputs, so they leave reset known
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awid_q  <= {AW_ID_W{1'b0}};
      awlen_q <= {AW_LEN_W{1'b0}};
    end else if (aw_load) begin
      awid_q  <= pick_append ? AW_WID_APPEND : AW_WID_RESULT;
      awlen_q <= {{(AW_LEN_W - AW_BEATS_W) {1'b0}}, load_beats - 1'b1};
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      awaddr_q   <= load_addr;
      awappend_q <= pick_append;
      awkind_q   <= res_aw_kind;
    end
  end

  assign res_aw_ready        = result_slot && !pick_append;
  assign out_append_wr_ready = aw_slot && pick_append;

  assign m_axi_awvalid       = awvalid_q;
  assign m_axi_awid          = awid_q;
  assign m_axi_awaddr        = awaddr_q;
  assign m_axi_awlen         = awlen_q;
  assign m_axi_awsize        = AXI_SIZE_64B;
  assign m_axi_awburst       = AXI_BURST_INCR;
  assign m_axi_awlock        = 1'b0;
  assign m_axi_awcache       = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot        = {AW_AXI_PROT_W{1'b0}};
  assign m_axi_awqos         = {AW_AXI_QOS_W{1'b0}};

  // ==========================================================================
  // Write data in address order
  // ==========================================================================
  // Write data waits for its address handshake, so no beat ever leads its
  // burst on the bus.
  wire aw_fire = awvalid_q && m_axi_awready;
  wire [AW_BEATS_W-1:0] aw_beats = awlen_q[AW_BEATS_W-1:0] + 1'b1;
  wire order_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  wire order_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // The order queue level is read by the bound checker only
  wire [OUTSTANDING_W-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [ORDER_W-1:0] order_head;
  wire order_append = order_head[ORDER_W-1];
  wire [KIND_W-1:0] order_kind = order_head[AW_BEATS_W+:KIND_W];
  wire [AW_BEATS_W-1:0] order_beats = order_head[AW_BEATS_W-1:0];

  reg [AW_BEATS_W-1:0] beat_q;
  wire beat_last = (beat_q == order_beats - 1'b1);

  wire                  head_data_valid = order_append ? append_wd_valid :
                                          (order_kind == KIND_RESULT) ? res_wd_valid : 1'b1;

  reg wvalid_q;
  reg [AW_DATA_W-1:0] wdata_q;
  reg [AW_STRB_W-1:0] wstrb_q;
  reg wlast_q;

  wire w_load = order_valid && head_data_valid && (!wvalid_q || m_axi_wready);

  aw_lib_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(AW_WR_OUTSTANDING)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(order_push_ready),
      .push_data ({awappend_q, awkind_q, aw_beats}),
      .pop_valid (order_valid),
      .pop_ready (w_load && beat_last),
      .pop_data  (order_head),
      .count     (order_count)
  );

  // ---- Record beat ----
  // The record sits in its own 16-byte lane of the 64-byte line. A rewrite
  // carries the same record with the status forced to bus error.
  reg [AW_REC_W-1:0] record_beat;
  wire [AW_DATA_W-1:0] record_line = {{(AW_DATA_W - AW_REC_W) {1'b0}}, record_beat} <<
                                     (rec_lane * AW_REC_W);
  wire [AW_STRB_W-1:0] record_strb = {{(AW_STRB_W - AW_REC_BYTES) {1'b0}}, {AW_REC_BYTES{1'b1}}} <<
                                     (rec_lane * AW_REC_BYTES);

  always @(*) begin
    record_beat = rec_data;
    if (order_kind == KIND_REWRITE) begin
      record_beat[AW_REC_STATUS_LSB+:AW_STATUS_W] = AW_ST_BUSERR;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
      beat_q   <= {AW_BEATS_W{1'b0}};
    end else begin
      if (w_load) begin
        wvalid_q <= 1'b1;
        beat_q   <= beat_last ? {AW_BEATS_W{1'b0}} : beat_q + 1'b1;
      end else if (m_axi_wready) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlast_q <= 1'b0;
    end else if (w_load) begin
      wlast_q <= beat_last;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      if (order_append) begin
        wdata_q <= append_wd_data;
        wstrb_q <= append_wd_strb;
      end else if (order_kind == KIND_RESULT) begin
        wdata_q <= res_wd_data;
        wstrb_q <= {AW_STRB_W{1'b1}};
      end else begin
        wdata_q <= record_line;
        wstrb_q <= record_strb;
      end
    end
  end

  assign res_wd_ready        = w_load && !order_append && (order_kind == KIND_RESULT);
  assign out_append_wd_ready = w_load && order_append;

  assign m_axi_wvalid        = wvalid_q;
  assign m_axi_wdata         = wdata_q;
  assign m_axi_wstrb         = wstrb_q;
  assign m_axi_wlast         = wlast_q;

  // ==========================================================================
  // Responses
  // ==========================================================================
  // Responses on one ID return in order, so the kind of every result-ID
  // burst is queued at its address and matched at its response.
  reg bready_q;
  reg append_b_q;
  reg append_b_err_q;
  reg res_b_q;
  reg res_b_err_q;
  reg [KIND_W-1:0] res_b_kind_q;

  wire b_error = (m_axi_bresp == AW_RESP_SLVERR) || (m_axi_bresp == AW_RESP_DECERR);
  wire b_append = b_fire && (m_axi_bid == AW_WID_APPEND);
  wire b_result = b_fire && (m_axi_bid != AW_WID_APPEND);
  wire [KIND_W-1:0] kind_head;
  wire kind_valid;

  aw_lib_fifo #(
      .WIDTH(KIND_W),
      .DEPTH(AW_WR_OUTSTANDING)
  ) u_kind (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(load_result),
      .push_ready(kind_push_ready),
      .push_data (res_aw_kind),
      .pop_valid (kind_valid),
      .pop_ready (b_result),
      .pop_data  (kind_head),
      .count     (kind_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q   <= 1'b0;
      append_b_q <= 1'b0;
      res_b_q    <= 1'b0;
    end else begin
      bready_q   <= 1'b1;
      append_b_q <= b_append;
      res_b_q    <= b_result && kind_valid;
    end
  end

  always @(posedge clk) begin
    append_b_err_q <= b_error;
    res_b_err_q    <= b_error;
    res_b_kind_q   <= kind_head;
  end

  assign m_axi_bready           = bready_q;
  assign out_append_bresp_valid = append_b_q;
  assign out_append_bresp_err   = append_b_err_q;
  assign res_b_valid            = res_b_q;
  assign res_b_kind             = res_b_kind_q;
  assign res_b_err              = res_b_err_q;

endmodule
