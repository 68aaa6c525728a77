// ============================================================================
// tb_aw_pv_f8.sv : Value array test in the -F8 variant
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_pv_f8;

  tb_aw_pv #(.VARIANT(3)) u_tb ();

endmodule
