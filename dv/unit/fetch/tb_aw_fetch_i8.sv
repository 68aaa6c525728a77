// ============================================================================
// tb_aw_fetch_i8.sv : Random fetch test with -I8 page quarters
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_fetch_i8;

  tb_aw_fetch #(.VARIANT(1)) u_tb ();

endmodule
