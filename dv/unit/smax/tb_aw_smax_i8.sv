// ============================================================================
// tb_aw_smax_i8.sv : Softmax test in the -I8 variant
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_smax_i8;

  tb_aw_smax #(.VARIANT(1)) u_tb ();

endmodule
