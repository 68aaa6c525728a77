// ============================================================================
// aw_csr_regs.v : AXI4-Lite slave and control register file
// ============================================================================

module aw_csr_regs #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    regs_enable,
    regs_kv_base,
    regs_kv_heads,
    regs_kv_inflight,
    regs_uring_base,
    regs_uring_size,
    regs_uring_prod,
    regs_bring_base,
    regs_bring_size,
    regs_bring_prod,
    regs_cring_base,
    regs_cring_size,
    regs_cring_cons,
    ring_uring_cons,
    ring_bring_cons,
    ring_accept,
    ring_busy,
    ring_urgent,
    ring_parked,
    cring_prod,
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
  `include "aw_regs.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AW_CSR_ADDR_W-1:AW_CSR_BYTE_W] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AW_CSR_DATA_W-1:0] s_axil_wdata;
  input wire [AW_CSR_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [AW_AXI_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AW_CSR_ADDR_W-1:AW_CSR_BYTE_W] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AW_CSR_DATA_W-1:0] s_axil_rdata;
  output wire [AW_AXI_RESP_W-1:0] s_axil_rresp;
  output wire irq;
  output wire regs_enable;
  output wire [AW_ADDR_W-1:0] regs_kv_base;
  output wire [AW_KV_HEADS_W-1:0] regs_kv_heads;
  output wire [AW_KV_INFLIGHT_W-1:0] regs_kv_inflight;
  output wire [AW_ADDR_W-1:0] regs_uring_base;
  output wire [AW_RING_SIZE_W-1:0] regs_uring_size;
  output wire [AW_RING_IDX_W-1:0] regs_uring_prod;
  output wire [AW_ADDR_W-1:0] regs_bring_base;
  output wire [AW_RING_SIZE_W-1:0] regs_bring_size;
  output wire [AW_RING_IDX_W-1:0] regs_bring_prod;
  output wire [AW_ADDR_W-1:0] regs_cring_base;
  output wire [AW_RING_SIZE_W-1:0] regs_cring_size;
  output wire [AW_RING_IDX_W-1:0] regs_cring_cons;
  input wire [AW_RING_IDX_W-1:0] ring_uring_cons;
  input wire [AW_RING_IDX_W-1:0] ring_bring_cons;
  input wire ring_accept;
  input wire [AW_CTX_NUM-1:0] ring_busy;
  input wire [AW_CTX_NUM-1:0] ring_urgent;
  input wire [AW_CTX_NUM-1:0] ring_parked;
  input wire [AW_RING_IDX_W-1:0] cring_prod;
  input wire cring_post;
  input wire cring_post_failed;
  input wire cring_post_recerr;
  input wire [AW_REC_PAGES_W-1:0] cring_post_pages;
  input wire [AW_REC_SAT_W-1:0] cring_post_sat;
  input wire [AW_RING_IDX_W-1:0] cring_post_index;

  localparam INT_W = 3;
  localparam [AW_RING_SIZE_W-1:0] SIZE_MAX = AW_RING_SIZE_MAX[AW_RING_SIZE_W-1:0];
  localparam [AW_KV_HEADS_W-1:0] KV_HEADS_MAX = 1 << AW_HEAD_W;
  localparam [AW_KV_INFLIGHT_W-1:0] KV_INFLIGHT_MAX = AW_RD_TAGS[AW_KV_INFLIGHT_W-1:0];
  localparam [AW_CSR_DATA_W-1:0] VERSION_VALUE = (VARIANT == AW_VARIANT_F8) ? AW_VERSION_F8_RST :
      (VARIANT == AW_VARIANT_I8) ? AW_VERSION_I8_RST : AW_VERSION_B16_RST;

  function [AW_RING_SIZE_W-1:0] clamp_size;
    input [AW_RING_SIZE_W-1:0] size;
    begin
      clamp_size = (size > SIZE_MAX) ? SIZE_MAX : size;
    end
  endfunction

  // ---- Register state ----
  reg live_q;
  reg ctrl_enable_q;
  reg [INT_W-1:0] int_status_q;
  reg [INT_W-1:0] int_enable_q;
  reg err_recerr_q;
  reg [AW_RING_IDX_W-1:0] err_index_q;
  reg [AW_KV_BASE_LO_ADDR_W-1:0] kv_base_lo_q;
  reg [AW_KV_BASE_HI_ADDR_W-1:0] kv_base_hi_q;
  reg [AW_KV_HEADS_W-1:0] kv_heads_q;
  reg [AW_KV_INFLIGHT_W-1:0] kv_inflight_q;
  reg [AW_RING_BASE_LO_ADDR_W-1:0] uring_base_lo_q;
  reg [AW_RING_BASE_HI_ADDR_W-1:0] uring_base_hi_q;
  reg [AW_RING_SIZE_W-1:0] uring_size_q;
  reg [AW_RING_IDX_W-1:0] uring_prod_q;
  reg [AW_RING_BASE_LO_ADDR_W-1:0] bring_base_lo_q;
  reg [AW_RING_BASE_HI_ADDR_W-1:0] bring_base_hi_q;
  reg [AW_RING_SIZE_W-1:0] bring_size_q;
  reg [AW_RING_IDX_W-1:0] bring_prod_q;
  reg [AW_CRING_BASE_LO_ADDR_W-1:0] cring_base_lo_q;
  reg [AW_RING_BASE_HI_ADDR_W-1:0] cring_base_hi_q;
  reg [AW_RING_SIZE_W-1:0] cring_size_q;
  reg [AW_RING_IDX_W-1:0] cring_cons_q;
  reg [AW_CSR_DATA_W-1:0] cnt_accepted_q;
  reg [AW_CSR_DATA_W-1:0] cnt_completed_q;
  reg [AW_CSR_DATA_W-1:0] cnt_failed_q;
  reg [AW_CSR_DATA_W-1:0] cnt_pages_q;
  reg [AW_CSR_DATA_W-1:0] cnt_saturations_q;
  reg irq_q;

  // ---- Register view ----
  // Reads and the byte merge of writes both see the registers through this
  // map of the first 64 words. The offsets above it are unused.
  localparam MAP_WORDS = 64;
  localparam MAP_LSB = 2;
  localparam MAP_W = 6;

  reg [AW_CSR_DATA_W-1:0] register_map[0:MAP_WORDS-1];
  integer word;

  always @(*) begin
    for (word = 0; word < MAP_WORDS; word = word + 1) begin
      register_map[word] = {AW_CSR_DATA_W{1'b0}};
    end
    register_map[AW_REG_ID[MAP_LSB+:MAP_W]] = AW_ID_RST;
    register_map[AW_REG_VERSION[MAP_LSB+:MAP_W]] = VERSION_VALUE;
    register_map[AW_REG_CTRL[MAP_LSB+:MAP_W]][AW_CTRL_ENABLE_LSB] = ctrl_enable_q;
    register_map[AW_REG_STATUS[MAP_LSB+:MAP_W]][AW_STATUS_BUSY_LSB+:AW_STATUS_BUSY_W] = ring_busy;
    register_map[AW_REG_STATUS[MAP_LSB+:MAP_W]][AW_STATUS_URGENT_LSB+:AW_STATUS_URGENT_W] =
        ring_urgent;
    register_map[AW_REG_STATUS[MAP_LSB+:MAP_W]][AW_STATUS_PARKED_LSB+:AW_STATUS_PARKED_W] =
        ring_parked;
    register_map[AW_REG_INT_STATUS[MAP_LSB+:MAP_W]][INT_W-1:0] = int_status_q;
    register_map[AW_REG_INT_ENABLE[MAP_LSB+:MAP_W]][INT_W-1:0] = int_enable_q;
    register_map[AW_REG_ERR_STATUS[MAP_LSB+:MAP_W]][AW_ERR_STATUS_RECERR_LSB] = err_recerr_q;
    register_map[AW_REG_ERR_STATUS[MAP_LSB+:MAP_W]][AW_ERR_STATUS_INDEX_LSB+:AW_ERR_STATUS_INDEX_W] =
        err_index_q;
    register_map[AW_REG_KV_BASE_LO[MAP_LSB+:MAP_W]][AW_KV_BASE_LO_ADDR_LSB+:AW_KV_BASE_LO_ADDR_W] =
        kv_base_lo_q;
    register_map[AW_REG_KV_BASE_HI[MAP_LSB+:MAP_W]][AW_KV_BASE_HI_ADDR_W-1:0] = kv_base_hi_q;
    register_map[AW_REG_KV_HEADS[MAP_LSB+:MAP_W]][AW_KV_HEADS_W-1:0] = kv_heads_q;
    register_map[AW_REG_KV_INFLIGHT[MAP_LSB+:MAP_W]][AW_KV_INFLIGHT_W-1:0] = kv_inflight_q;
    register_map[AW_REG_URING_BASE_LO[MAP_LSB+:MAP_W]][AW_RING_BASE_LO_ADDR_LSB+:AW_RING_BASE_LO_ADDR_W] =
        uring_base_lo_q;
    register_map[AW_REG_URING_BASE_HI[MAP_LSB+:MAP_W]][AW_RING_BASE_HI_ADDR_W-1:0] =
        uring_base_hi_q;
    register_map[AW_REG_URING_SIZE[MAP_LSB+:MAP_W]][AW_RING_SIZE_W-1:0] = uring_size_q;
    register_map[AW_REG_URING_PROD[MAP_LSB+:MAP_W]][AW_RING_IDX_W-1:0] = uring_prod_q;
    register_map[AW_REG_URING_CONS[MAP_LSB+:MAP_W]][AW_RING_IDX_W-1:0] = ring_uring_cons;
    register_map[AW_REG_BRING_BASE_LO[MAP_LSB+:MAP_W]][AW_RING_BASE_LO_ADDR_LSB+:AW_RING_BASE_LO_ADDR_W] =
        bring_base_lo_q;
    register_map[AW_REG_BRING_BASE_HI[MAP_LSB+:MAP_W]][AW_RING_BASE_HI_ADDR_W-1:0] =
        bring_base_hi_q;
    register_map[AW_REG_BRING_SIZE[MAP_LSB+:MAP_W]][AW_RING_SIZE_W-1:0] = bring_size_q;
    register_map[AW_REG_BRING_PROD[MAP_LSB+:MAP_W]][AW_RING_IDX_W-1:0] = bring_prod_q;
    register_map[AW_REG_BRING_CONS[MAP_LSB+:MAP_W]][AW_RING_IDX_W-1:0] = ring_bring_cons;
    register_map[AW_REG_CRING_BASE_LO[MAP_LSB+:MAP_W]][AW_CRING_BASE_LO_ADDR_LSB+:AW_CRING_BASE_LO_ADDR_W] =
        cring_base_lo_q;
    register_map[AW_REG_CRING_BASE_HI[MAP_LSB+:MAP_W]][AW_RING_BASE_HI_ADDR_W-1:0] =
        cring_base_hi_q;
    register_map[AW_REG_CRING_SIZE[MAP_LSB+:MAP_W]][AW_RING_SIZE_W-1:0] = cring_size_q;
    register_map[AW_REG_CRING_PROD[MAP_LSB+:MAP_W]][AW_RING_IDX_W-1:0] = cring_prod;
    register_map[AW_REG_CRING_CONS[MAP_LSB+:MAP_W]][AW_RING_IDX_W-1:0] = cring_cons_q;
    register_map[AW_REG_CNT_ACCEPTED[MAP_LSB+:MAP_W]] = cnt_accepted_q;
    register_map[AW_REG_CNT_COMPLETED[MAP_LSB+:MAP_W]] = cnt_completed_q;
    register_map[AW_REG_CNT_FAILED[MAP_LSB+:MAP_W]] = cnt_failed_q;
    register_map[AW_REG_CNT_PAGES[MAP_LSB+:MAP_W]] = cnt_pages_q;
    register_map[AW_REG_CNT_SATURATIONS[MAP_LSB+:MAP_W]] = cnt_saturations_q;
  end


  // ---- Write channel ----
  // Address and data are caught in their own holding registers, and the
  // write takes effect one edge after the later of the two. A read accepted
  // in the same cycle samples at that same edge, so it returns the old value.
  reg aw_full_q;
  reg [AW_CSR_ADDR_W-1:AW_CSR_BYTE_W] aw_addr_q;
  reg w_full_q;
  reg [AW_CSR_DATA_W-1:0] w_data_q;
  reg [AW_CSR_STRB_W-1:0] w_strb_q;
  reg b_wait_q;
  reg b_valid_q;

  // The response follows one cycle after the write takes effect. A KV burst
  // presented with the response was chosen in the cycle before it, so this
  // holds that burst to a newly written KV_INFLIGHT as well.
  wire aw_fire = s_axil_awvalid & s_axil_awready;
  wire w_fire = s_axil_wvalid & s_axil_wready;
  wire wr_fire = aw_full_q & w_full_q & ~b_wait_q & (~b_valid_q | s_axil_bready);

  assign s_axil_awready = live_q & ~aw_full_q;
  assign s_axil_wready  = live_q & ~w_full_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = AW_RESP_OKAY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= 1'b0;
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_wait_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (aw_fire) begin
        aw_full_q <= 1'b1;
      end else if (wr_fire) begin
        aw_full_q <= 1'b0;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
      end else if (wr_fire) begin
        w_full_q <= 1'b0;
      end
      b_wait_q <= wr_fire;
      if (b_wait_q) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // ---- Write decode ----
  wire [AW_CSR_ADDR_W-1:0] wr_word = {aw_addr_q, {AW_CSR_BYTE_W{1'b0}}};

  wire wr_ctrl = wr_fire & (wr_word == AW_REG_CTRL);
  wire wr_int_status = wr_fire & (wr_word == AW_REG_INT_STATUS);
  wire wr_int_enable = wr_fire & (wr_word == AW_REG_INT_ENABLE);
  wire wr_err_status = wr_fire & (wr_word == AW_REG_ERR_STATUS);
  wire wr_kv_base_lo = wr_fire & (wr_word == AW_REG_KV_BASE_LO);
  wire wr_kv_base_hi = wr_fire & (wr_word == AW_REG_KV_BASE_HI);
  wire wr_kv_heads = wr_fire & (wr_word == AW_REG_KV_HEADS);
  wire wr_kv_inflight = wr_fire & (wr_word == AW_REG_KV_INFLIGHT);
  wire wr_uring_base_lo = wr_fire & (wr_word == AW_REG_URING_BASE_LO);
  wire wr_uring_base_hi = wr_fire & (wr_word == AW_REG_URING_BASE_HI);
  wire wr_uring_size = wr_fire & (wr_word == AW_REG_URING_SIZE);
  wire wr_uring_prod = wr_fire & (wr_word == AW_REG_URING_PROD);
  wire wr_bring_base_lo = wr_fire & (wr_word == AW_REG_BRING_BASE_LO);
  wire wr_bring_base_hi = wr_fire & (wr_word == AW_REG_BRING_BASE_HI);
  wire wr_bring_size = wr_fire & (wr_word == AW_REG_BRING_SIZE);
  wire wr_bring_prod = wr_fire & (wr_word == AW_REG_BRING_PROD);
  wire wr_cring_base_lo = wr_fire & (wr_word == AW_REG_CRING_BASE_LO);
  wire wr_cring_base_hi = wr_fire & (wr_word == AW_REG_CRING_BASE_HI);
  wire wr_cring_size = wr_fire & (wr_word == AW_REG_CRING_SIZE);
  wire wr_cring_cons = wr_fire & (wr_word == AW_REG_CRING_CONS);

  // ---- Byte strobes ----
  // Each register keeps the bytes whose strobe is clear and takes the rest
  // from the write data.
  wire [AW_CSR_DATA_W-1:0] strobe_mask = {
    {8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}
  };
  wire [AW_CSR_DATA_W-1:0] wr_bits = w_data_q & strobe_mask;
  wire wr_hit = ~|aw_addr_q[AW_CSR_ADDR_W-1:MAP_LSB+MAP_W];
  wire [AW_CSR_DATA_W-1:0] wr_old = wr_hit ? register_map[aw_addr_q[MAP_LSB+:MAP_W]] : {AW_CSR_DATA_W{1'b0}};
  wire [AW_CSR_DATA_W-1:0] wr_merged = (wr_old & ~strobe_mask) | wr_bits;

  // ---- Range rules ----
  wire [AW_KV_HEADS_W-1:0] kv_heads_value = wr_merged[AW_KV_HEADS_COUNT_LSB+:AW_KV_HEADS_W];
  wire [AW_KV_INFLIGHT_W-1:0] kv_inflight_value =
      wr_merged[AW_KV_INFLIGHT_LIMIT_LSB+:AW_KV_INFLIGHT_W];
  wire kv_heads_legal = (kv_heads_value != {AW_KV_HEADS_W{1'b0}}) &
      (kv_heads_value <= KV_HEADS_MAX);
  wire kv_inflight_legal = (kv_inflight_value != {AW_KV_INFLIGHT_W{1'b0}}) &
      (kv_inflight_value <= KV_INFLIGHT_MAX);

  // ---- Software registers ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q   <= AW_CTRL_RST[AW_CTRL_ENABLE_LSB];
      int_enable_q    <= AW_INT_ENABLE_RST[INT_W-1:0];
      kv_base_lo_q    <= {AW_KV_BASE_LO_ADDR_W{1'b0}};
      kv_base_hi_q    <= {AW_KV_BASE_HI_ADDR_W{1'b0}};
      kv_heads_q      <= AW_KV_HEADS_RST[AW_KV_HEADS_W-1:0];
      kv_inflight_q   <= AW_KV_INFLIGHT_RST[AW_KV_INFLIGHT_W-1:0];
      uring_base_lo_q <= {AW_RING_BASE_LO_ADDR_W{1'b0}};
      uring_base_hi_q <= {AW_RING_BASE_HI_ADDR_W{1'b0}};
      uring_size_q    <= AW_RING_SIZE_RST[AW_RING_SIZE_W-1:0];
      uring_prod_q    <= {AW_RING_IDX_W{1'b0}};
      bring_base_lo_q <= {AW_RING_BASE_LO_ADDR_W{1'b0}};
      bring_base_hi_q <= {AW_RING_BASE_HI_ADDR_W{1'b0}};
      bring_size_q    <= AW_RING_SIZE_RST[AW_RING_SIZE_W-1:0];
      bring_prod_q    <= {AW_RING_IDX_W{1'b0}};
      cring_base_lo_q <= {AW_CRING_BASE_LO_ADDR_W{1'b0}};
      cring_base_hi_q <= {AW_RING_BASE_HI_ADDR_W{1'b0}};
      cring_size_q    <= AW_RING_SIZE_RST[AW_RING_SIZE_W-1:0];
      cring_cons_q    <= {AW_RING_IDX_W{1'b0}};
    end else begin
      if (wr_ctrl) begin
        ctrl_enable_q <= wr_merged[AW_CTRL_ENABLE_LSB];
      end
      if (wr_int_enable) begin
        int_enable_q <= wr_merged[INT_W-1:0];
      end
      if (wr_kv_base_lo) begin
        kv_base_lo_q <= wr_merged[AW_KV_BASE_LO_ADDR_LSB+:AW_KV_BASE_LO_ADDR_W];
      end
      if (wr_kv_base_hi) begin
        kv_base_hi_q <= wr_merged[AW_KV_BASE_HI_ADDR_LSB+:AW_KV_BASE_HI_ADDR_W];
      end
      if (wr_kv_heads && kv_heads_legal) begin
        kv_heads_q <= kv_heads_value;
      end
      if (wr_kv_inflight && kv_inflight_legal) begin
        kv_inflight_q <= kv_inflight_value;
      end
      if (wr_uring_base_lo) begin
        uring_base_lo_q <= wr_merged[AW_RING_BASE_LO_ADDR_LSB+:AW_RING_BASE_LO_ADDR_W];
      end
      if (wr_uring_base_hi) begin
        uring_base_hi_q <= wr_merged[AW_RING_BASE_HI_ADDR_LSB+:AW_RING_BASE_HI_ADDR_W];
      end
      if (wr_uring_size) begin
        uring_size_q <= clamp_size(wr_merged[AW_RING_SIZE_LOG2_LSB+:AW_RING_SIZE_W]);
      end
      if (wr_uring_prod) begin
        uring_prod_q <= wr_merged[AW_RING_INDEX_VALUE_LSB+:AW_RING_IDX_W];
      end
      if (wr_bring_base_lo) begin
        bring_base_lo_q <= wr_merged[AW_RING_BASE_LO_ADDR_LSB+:AW_RING_BASE_LO_ADDR_W];
      end
      if (wr_bring_base_hi) begin
        bring_base_hi_q <= wr_merged[AW_RING_BASE_HI_ADDR_LSB+:AW_RING_BASE_HI_ADDR_W];
      end
      if (wr_bring_size) begin
        bring_size_q <= clamp_size(wr_merged[AW_RING_SIZE_LOG2_LSB+:AW_RING_SIZE_W]);
      end
      if (wr_bring_prod) begin
        bring_prod_q <= wr_merged[AW_RING_INDEX_VALUE_LSB+:AW_RING_IDX_W];
      end
      if (wr_cring_base_lo) begin
        cring_base_lo_q <= wr_merged[AW_CRING_BASE_LO_ADDR_LSB+:AW_CRING_BASE_LO_ADDR_W];
      end
      if (wr_cring_base_hi) begin
        cring_base_hi_q <= wr_merged[AW_RING_BASE_HI_ADDR_LSB+:AW_RING_BASE_HI_ADDR_W];
      end
      if (wr_cring_size) begin
        cring_size_q <= clamp_size(wr_merged[AW_RING_SIZE_LOG2_LSB+:AW_RING_SIZE_W]);
      end
      if (wr_cring_cons) begin
        cring_cons_q <= wr_merged[AW_RING_INDEX_VALUE_LSB+:AW_RING_IDX_W];
      end
    end
  end

  // ---- Interrupt and error status ----
  // A bit that the block sets in the cycle of a write-1-to-clear stays set.
  wire [INT_W-1:0] int_clear = wr_int_status ? wr_bits[INT_W-1:0] : {INT_W{1'b0}};
  wire [INT_W-1:0] int_set;
  wire err_clear = wr_err_status & wr_bits[AW_ERR_STATUS_RECERR_LSB];

  assign int_set[AW_INT_STATUS_DONE_LSB]   = cring_post;
  assign int_set[AW_INT_STATUS_FAILED_LSB] = cring_post & cring_post_failed;
  assign int_set[AW_INT_STATUS_RECERR_LSB] = cring_post & cring_post_recerr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= {INT_W{1'b0}};
      err_recerr_q <= 1'b0;
      err_index_q  <= {AW_RING_IDX_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      if (int_set[AW_INT_STATUS_RECERR_LSB]) begin
        err_recerr_q <= 1'b1;
        if (!err_recerr_q || err_clear) begin
          err_index_q <= cring_post_index;
        end
      end else if (err_clear) begin
        err_recerr_q <= 1'b0;
        err_index_q  <= {AW_RING_IDX_W{1'b0}};
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  // ---- Counters ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_accepted_q    <= {AW_CSR_DATA_W{1'b0}};
      cnt_completed_q   <= {AW_CSR_DATA_W{1'b0}};
      cnt_failed_q      <= {AW_CSR_DATA_W{1'b0}};
      cnt_pages_q       <= {AW_CSR_DATA_W{1'b0}};
      cnt_saturations_q <= {AW_CSR_DATA_W{1'b0}};
    end else begin
      if (ring_accept) begin
        cnt_accepted_q <= cnt_accepted_q + 1'b1;
      end
      if (cring_post) begin
        cnt_completed_q <= cnt_completed_q + 1'b1;
        cnt_failed_q <= cnt_failed_q + {{(AW_CSR_DATA_W - 1) {1'b0}}, cring_post_failed};
        cnt_pages_q <= cnt_pages_q + {{(AW_CSR_DATA_W - AW_REC_PAGES_W) {1'b0}}, cring_post_pages};
        cnt_saturations_q <= cnt_saturations_q + {{(AW_CSR_DATA_W - AW_REC_SAT_W) {1'b0}}, cring_post_sat};
      end
    end
  end

  // ---- Read channel ----
  // The address is held one cycle and the selected value registered in the
  // next, so the decode and the wide select take a stage of their own.
  reg ar_full_q;
  reg [AW_CSR_ADDR_W-1:AW_CSR_BYTE_W] ar_addr_q;
  reg r_valid_q;
  reg [AW_CSR_DATA_W-1:0] r_data_q;

  wire ar_fire = s_axil_arvalid & s_axil_arready;
  wire rd_hit = ~|ar_addr_q[AW_CSR_ADDR_W-1:MAP_LSB+MAP_W];

  assign s_axil_arready = live_q & ~ar_full_q & ~r_valid_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = AW_RESP_OKAY;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_full_q <= 1'b1;
      end else if (ar_full_q) begin
        ar_full_q <= 1'b0;
      end
      if (ar_full_q) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr;
    end
    if (ar_full_q) begin
      r_data_q <= rd_hit ? register_map[ar_addr_q[MAP_LSB+:MAP_W]] : {AW_CSR_DATA_W{1'b0}};
    end
  end

  // ---- Outputs ----
  assign irq = irq_q;
  assign regs_enable = ctrl_enable_q;
  assign regs_kv_base = {kv_base_hi_q, kv_base_lo_q, {AW_KV_BASE_LO_ADDR_LSB{1'b0}}};
  assign regs_kv_heads = kv_heads_q;
  assign regs_kv_inflight = kv_inflight_q;
  assign regs_uring_base = {uring_base_hi_q, uring_base_lo_q, {AW_RING_BASE_LO_ADDR_LSB{1'b0}}};
  assign regs_uring_size = uring_size_q;
  assign regs_uring_prod = uring_prod_q;
  assign regs_bring_base = {bring_base_hi_q, bring_base_lo_q, {AW_RING_BASE_LO_ADDR_LSB{1'b0}}};
  assign regs_bring_size = bring_size_q;
  assign regs_bring_prod = bring_prod_q;
  assign regs_cring_base = {cring_base_hi_q, cring_base_lo_q, {AW_CRING_BASE_LO_ADDR_LSB{1'b0}}};
  assign regs_cring_size = cring_size_q;
  assign regs_cring_cons = cring_cons_q;

endmodule
