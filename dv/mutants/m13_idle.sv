// ============================================================================
// m13_idle.sv : Page generator idles until its first start
// ============================================================================

module m13_idle (
    input logic       clk,
    input logic       rst_n,
    input logic       start_valid,
    input logic [2:0] phase
);

  logic first = 1'b1;
  logic started;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else if (start_valid) started <= 1'b1;
  end

  // PH_IDLE until the start that clears glb_pend
  always_comb begin
    if (rst_n && !started) assert (phase == 3'd0);
  end

endmodule

bind aw_mask_gen m13_idle u_m13_idle (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(start_valid),
    .phase      (phase)
);
