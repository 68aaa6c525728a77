// ============================================================================
// aw_lib_fifo.v : Synchronous first-word fall-through FIFO in flops
// ============================================================================

module aw_lib_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_data,
    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,
    output wire [ ADDR_W:0] count
);

  // ---- Shape check ----
  // A depth that is not a power of two would break the pointer wrap, so it
  // instantiates a module that does not exist and elaboration stops.
  generate
    if ((DEPTH < 2) || ((1 << ADDR_W) != DEPTH)) begin : g_bad_depth
      aw_lib_fifo_depth_not_power_of_two u_bad_depth ();
    end
  endgenerate

  localparam [ADDR_W:0] FULL = DEPTH[ADDR_W:0];

  // ---- Storage ----
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] count_q;
  reg push_ready_q;

  wire push_fire = push_valid & push_ready_q;
  wire pop_fire = pop_ready & pop_valid;
  wire [ADDR_W:0] count_next = count_q + {{ADDR_W{1'b0}}, push_fire} - {{ADDR_W{1'b0}}, pop_fire};

  always @(posedge clk) begin
    if (push_fire) begin
      mem[wr_ptr_q] <= push_data;
    end
  end

  // ---- Pointers and count ----
  // push_ready is registered and held low through reset, so nothing is
  // accepted before the first edge after release.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {ADDR_W{1'b0}};
      rd_ptr_q     <= {ADDR_W{1'b0}};
      count_q      <= {(ADDR_W + 1) {1'b0}};
      push_ready_q <= 1'b0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q      <= count_next;
      push_ready_q <= (count_next != FULL);
    end
  end

  // ---- Outputs ----
  assign push_ready = push_ready_q;
  assign pop_valid  = (count_q != {(ADDR_W + 1) {1'b0}});
  assign pop_data   = mem[rd_ptr_q];
  assign count      = count_q;

endmodule
