// ============================================================================
// aw_attn_f8.v : FP8 E4M3 KV variant top
// ============================================================================

module aw_attn_f8 (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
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
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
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
    irq
);

  `include "aw_params.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AW_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire [AW_AXI_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AW_CSR_DATA_W-1:0] s_axil_wdata;
  input wire [AW_CSR_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [AW_AXI_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AW_CSR_ADDR_W-1:0] s_axil_araddr;
  input wire [AW_AXI_PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AW_CSR_DATA_W-1:0] s_axil_rdata;
  output wire [AW_AXI_RESP_W-1:0] s_axil_rresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AW_ID_W-1:0] m_axi_arid;
  output wire [AW_ADDR_W-1:0] m_axi_araddr;
  output wire [AW_LEN_W-1:0] m_axi_arlen;
  output wire [AW_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [AW_AXI_BURST_W-1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [AW_AXI_CACHE_W-1:0] m_axi_arcache;
  output wire [AW_AXI_PROT_W-1:0] m_axi_arprot;
  output wire [AW_AXI_QOS_W-1:0] m_axi_arqos;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AW_ID_W-1:0] m_axi_rid;
  input wire [AW_DATA_W-1:0] m_axi_rdata;
  input wire [AW_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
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
  output wire irq;

  aw_attn #(
      .VARIANT(AW_VARIANT_F8)
  ) u_attn (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .irq(irq)
  );

endmodule
