// ============================================================================
// tb_aw_pv_i8.sv : Value array test in the -I8 variant
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_pv_i8;

  tb_aw_pv #(.VARIANT(1)) u_tb ();

endmodule
