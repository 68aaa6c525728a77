// ============================================================================
// aw_gls_xcheck.sv : Unknown-value check of the top's control outputs
// ============================================================================

module aw_gls_xcheck (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axil_awready,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic       m_axi_arvalid,
    input logic [5:0] m_axi_arid,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic       m_axi_rready,
    input logic       m_axi_awvalid,
    input logic [5:0] m_axi_awid,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic       m_axi_wvalid,
    input logic       m_axi_wlast,
    input logic       m_axi_bready,
    input logic       irq
);

  typedef struct {
    longint first;
    longint last;
    longint count;
  } unknown_span_t;

  bit            out_of_reset = 1'b0;
  longint        cycles = 0;
  longint        unknowns = 0;

  // Unknown spans by port name
  unknown_span_t spans               [string];

  task automatic check(string name, bit unknown);
    if (!unknown) return;
    unknowns++;
    if (!spans.exists(name)) spans[name] = '{first: cycles, last: cycles, count: 0};
    spans[name].last = cycles;
    spans[name].count++;
  endtask

  // ---- Reset tracking ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // Sample on the falling edge, where every output has settled after the
  // rising edge whatever the order of that edge's events.
  always @(negedge clk) begin
    if (out_of_reset && rst_n === 1'b1) begin
      cycles++;
      check("s_axil_awready", $isunknown(s_axil_awready));
      check("s_axil_wready", $isunknown(s_axil_wready));
      check("s_axil_bvalid", $isunknown(s_axil_bvalid));
      check("s_axil_arready", $isunknown(s_axil_arready));
      check("s_axil_rvalid", $isunknown(s_axil_rvalid));
      check("m_axi_arvalid", $isunknown(m_axi_arvalid));
      check("m_axi_arid", $isunknown(m_axi_arid));
      check("m_axi_arlen", $isunknown(m_axi_arlen));
      check("m_axi_arsize", $isunknown(m_axi_arsize));
      check("m_axi_arburst", $isunknown(m_axi_arburst));
      check("m_axi_rready", $isunknown(m_axi_rready));
      check("m_axi_awvalid", $isunknown(m_axi_awvalid));
      check("m_axi_awid", $isunknown(m_axi_awid));
      check("m_axi_awlen", $isunknown(m_axi_awlen));
      check("m_axi_awsize", $isunknown(m_axi_awsize));
      check("m_axi_awburst", $isunknown(m_axi_awburst));
      check("m_axi_wvalid", $isunknown(m_axi_wvalid));
      check("m_axi_wlast", $isunknown(m_axi_wlast));
      check("m_axi_bready", $isunknown(m_axi_bready));
      check("irq", $isunknown(irq));
    end
  end

  // ---- Summary ----
  // The verdict is printed, not raised as an error, so that the scoreboard's
  // verdict of the same run stays readable on its own.
  final begin
    foreach (spans[name])
    $display(
        "x-check: %s unknown in %0d of %0d cycles, first at cycle %0d, last at cycle %0d",
        name,
        spans[name].count,
        cycles,
        spans[name].first,
        spans[name].last
    );
    if (cycles == 0) $display("X CHECK FAILED: no cycle after reset was checked");
    else if (unknowns != 0)
      $display(
          "X CHECK FAILED: %0d unknown control outputs in %0d cycles after reset", unknowns, cycles
      );
    else $display("X CHECK PASSED: control outputs known in %0d cycles after reset", cycles);
  end

endmodule
