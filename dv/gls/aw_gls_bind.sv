// ============================================================================
// aw_gls_bind.sv : Binds the unknown-value check to the netlist top
// ============================================================================

`ifdef AW_TB_F8
`define AW_GLS_TOP aw_attn_f8
`elsif AW_TB_I8
`define AW_GLS_TOP aw_attn_i8
`else
`define AW_GLS_TOP aw_attn_b16
`endif

bind `AW_GLS_TOP aw_gls_xcheck u_aw_gls_xcheck (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arid    (m_axi_arid),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rready  (m_axi_rready),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq)
);

`undef AW_GLS_TOP
