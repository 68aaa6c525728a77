// ============================================================================
// tb_aw_qk_i8.sv : Score array test in the -I8 variant
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_qk_i8;

  tb_aw_qk #(.VARIANT(1)) u_tb ();

endmodule
