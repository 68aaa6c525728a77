// ============================================================================
// tb_aw_append_i8.sv : Random append jobs with -I8 rows
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_append_i8;

  tb_aw_append #(.VARIANT(1)) u_tb ();

endmodule
