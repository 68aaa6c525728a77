// ============================================================================
// aw_qk_qregs.v : Q register array with chunk read
// ============================================================================

module aw_qk_qregs (
    clk,
    wr_en,
    wr_word,
    wr_data,
    rd_chunk,
    rd_data
);

  `include "aw_params.vh"

  localparam CHUNKS = 4;
  localparam WORDS = AW_ROWS * CHUNKS;
  localparam WORD_W = 6;

  input wire clk;
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [AW_DATA_W-1:0] wr_data;
  input wire [1:0] rd_chunk;
  output wire [AW_ROWS*AW_DATA_W-1:0] rd_data;

  // ---- Storage ----
  // Word 4r + j holds row r, dimensions 32j to 32j + 31, as in the Q store.
  reg [AW_DATA_W-1:0] word_q[0:WORDS-1];

  always @(posedge clk) begin
    if (wr_en) begin
      word_q[wr_word] <= wr_data;
    end
  end

  // ---- Chunk select ----
  genvar row;
  generate
    for (row = 0; row < AW_ROWS; row = row + 1) begin : g_row
      assign rd_data[row*AW_DATA_W+:AW_DATA_W] = word_q[{row[3:0], rd_chunk}];
    end
  endgenerate

endmodule
