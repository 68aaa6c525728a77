// ============================================================================
// aw_formal_macros.sv : Free-output RAM macros for the proofs
// ============================================================================

// The read data is left undriven, so the proof takes it as a free input in
// every cycle. No ownership or order property depends on buffer contents.

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
endmodule
