// ============================================================================
// aw_lib_ram_sp_sva.sv : RAM wrapper control and read data checker
// ============================================================================

module aw_lib_ram_sp_sva #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
);

  // ---- Shadow copy ----
  // Only words written since the start are compared, because the array
  // itself starts unknown or random.
  logic [WIDTH-1:0] shadow         [DEPTH];
  logic             written        [DEPTH];
  logic             expect_valid;
  logic [WIDTH-1:0] expect_data;
  logic             read_q;
  logic             started = 1'b0;
  logic [WIDTH-1:0] rdata_q;

  initial begin
    for (int index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end
    expect_valid = 1'b0;
    read_q       = 1'b0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    rdata_q <= rdata;
    read_q  <= 1'b0;
    if (en === 1'b1 && we === 1'b1 && !$isunknown(addr) && int'(addr) < DEPTH) begin
      shadow[addr]  <= wdata;
      written[addr] <= 1'b1;
    end else if (en === 1'b1 && we === 1'b0 && !$isunknown(addr) && int'(addr) < DEPTH) begin
      read_q       <= 1'b1;
      expect_valid <= written[addr];
      expect_data  <= shadow[addr];
    end
  end

  // ---- Control known ----
  // The RAM has no reset, so these hold from the first clock edge. Every
  // testbench asserts reset before that edge.
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en))
  else $error("aw_lib_ram_sp: unknown enable");

  a_access_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("aw_lib_ram_sp: unknown write enable or address");

  a_address_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
  else $error("aw_lib_ram_sp: address %0d past depth %0d", addr, DEPTH);

  // ---- Read data ----
  a_read_data :
  assert property (@(posedge clk) read_q && expect_valid |-> rdata === expect_data)
  else $error("aw_lib_ram_sp: read data differs from the last write");

  a_read_held :
  assert property (@(posedge clk) started && !read_q |-> rdata === rdata_q)
  else $error("aw_lib_ram_sp: read data changed without a read");

endmodule
