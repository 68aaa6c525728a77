// ============================================================================
// aw_axil_driver.sv : AXI4-Lite register driver with random delays
// ============================================================================

module aw_axil_driver (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  import aw_tb_pkg::*;

  int     delay_max = 3;
  int     errors = 0;
  longint last_w_cycle;
  longint last_aw_cycle;
  longint last_ar_cycle;
  bit     write_busy = 1'b0;
  bit     read_busy = 1'b0;
  bit     abort = 1'b0;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  end

  task automatic pause();
    repeat ($urandom_range(0, delay_max)) @(posedge clk);
  endtask

  // ---- Write ----
  // The W handshake cycle is kept in last_w_cycle, the start of a latency
  // measurement when the write is a doorbell.
  task automatic write_strb(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb);
    while (write_busy && !abort) @(posedge clk);
    write_busy = 1'b1;
    fork
      begin
        pause();
        awvalid <= 1'b1;
        awaddr  <= addr;
        awprot  <= 3'($urandom_range(0, 7));
        do @(posedge clk); while (!awready && !abort);
        last_aw_cycle = tb_cycle;
        awvalid <= 1'b0;
      end
      begin
        pause();
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready && !abort);
        last_w_cycle = tb_cycle;
        wvalid <= 1'b0;
      end
    join
    pause();
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid && !abort);
    bready <= 1'b0;
    if (bresp != 2'b00 && !abort) begin
      errors++;
      $error("register write %h: response %0d", addr, bresp);
    end
    if (!abort && tb_cov != null) tb_cov.sample_csr(addr, 1'b1, strb);
    write_busy = 1'b0;
  endtask

  task automatic write32(input bit [11:0] addr, input bit [31:0] data);
    write_strb(addr, data, 4'hF);
  endtask

  // ---- Read ----
  task automatic read32(input bit [11:0] addr, output bit [31:0] data);
    while (read_busy && !abort) @(posedge clk);
    read_busy = 1'b1;
    pause();
    arvalid <= 1'b1;
    araddr  <= addr;
    arprot  <= 3'($urandom_range(0, 7));
    do @(posedge clk); while (!arready && !abort);
    last_ar_cycle = tb_cycle;
    arvalid <= 1'b0;
    pause();
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid && !abort);
    rready <= 1'b0;
    data = rdata;
    if (rresp != 2'b00 && !abort) begin
      errors++;
      $error("register read %h: response %0d", addr, rresp);
    end
    if (!abort && tb_cov != null) tb_cov.sample_csr(addr, 1'b0, 4'h0);
    read_busy = 1'b0;
  endtask

  // Abandon any access, as a reset does. Waiting tasks return once abort is set.
  task automatic drop();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    write_busy = 1'b0;
    read_busy  = 1'b0;
  endtask

endmodule
