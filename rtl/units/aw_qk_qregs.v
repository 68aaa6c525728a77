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

  parameter ROWS = AW_ROWS;

  localparam WORDS = ROWS * AW_CHUNKS;
  localparam WORD_W = 6;

  input wire clk;
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [AW_DATA_W-1:0] wr_data;
  input wire [AW_CHUNK_W-1:0] rd_chunk;
  output wire [ROWS*AW_DATA_W-1:0] rd_data;

  // ---- Storage ----
  // Word 4r + j holds row r, dimensions 32j to 32j + 31, as in the Q store.
  // The words are plain registers, because all 16 rows are read at once.
  reg [WORDS*AW_DATA_W-1:0] words_q;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      always @(posedge clk) begin
        if (wr_en && (wr_word == word)) begin
          words_q[word*AW_DATA_W+:AW_DATA_W] <= wr_data;
        end
      end
    end
  endgenerate

  // ---- Chunk select ----
  // The chunk is read into a register one cycle before the multipliers use
  // it, because its select fans out to all 8,192 bits. Words are written
  // only while no token is between the K read and the multipliers.
  reg [ROWS*AW_DATA_W-1:0] rd_data_q;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      always @(posedge clk) begin
        rd_data_q[row*AW_DATA_W+:AW_DATA_W] <= words_q[{row[AW_ROW_W-1:0], rd_chunk}*AW_DATA_W+:AW_DATA_W];
      end
    end
  endgenerate

  assign rd_data = rd_data_q;

endmodule
