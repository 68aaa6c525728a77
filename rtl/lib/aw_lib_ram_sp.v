// ============================================================================
// aw_lib_ram_sp.v : Single-port RAM wrapper, flops or ASAP7 macros
// ============================================================================

module aw_lib_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam BITS = WIDTH * DEPTH;
  localparam FLOP_LIMIT = 4096;
  localparam MACRO_WIDTH = 256;
  localparam MACROS = WIDTH / MACRO_WIDTH;
  localparam MACRO_FIT = (WIDTH % MACRO_WIDTH) == 0;

  generate
    if (BITS <= FLOP_LIMIT) begin : g_flops

      // ---- Flop array ----
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else if ((DEPTH == 256) && MACRO_FIT) begin : g_256x256

      // ---- 256-word macros side by side ----
      genvar column;
      for (column = 0; column < MACROS; column = column + 1) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end

    end else if ((DEPTH == 64) && MACRO_FIT) begin : g_64x256

      // ---- 64-word macros side by side ----
      genvar column;
      for (column = 0; column < MACROS; column = column + 1) begin : g_column
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end

    end else if ((DEPTH == 128) && MACRO_FIT) begin : g_128x256

      // ---- Two rows of 64-word macros ----
      // The row of the last read is registered with the macro outputs, so
      // the read data keeps its value across writes like a single macro.
      localparam ROW_ADDR_W = ADDR_W - 1;

      reg                row_q;
      wire [2*WIDTH-1:0] row_rdata;

      always @(posedge clk) begin
        if (en && !we) begin
          row_q <= addr[ADDR_W-1];
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < 2; row = row + 1) begin : g_row
        wire row_en = en && (addr[ADDR_W-1] == row);
        for (column = 0; column < MACROS; column = column + 1) begin : g_column
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(addr[ROW_ADDR_W-1:0]),
              .wd_in  (wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row*WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata = row_q ? row_rdata[WIDTH+:WIDTH] : row_rdata[0+:WIDTH];

    end else begin : g_no_macro

      // ---- Unsupported shape ----
      // No macro of the platform fits this shape, so elaboration is stopped
      // here rather than building a large flop array.
      aw_lib_ram_sp_shape_has_no_macro u_no_macro ();

    end
  endgenerate

endmodule
