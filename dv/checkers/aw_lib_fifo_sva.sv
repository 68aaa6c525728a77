// ============================================================================
// aw_lib_fifo_sva.sv : FIFO handshake and occupancy checker
// ============================================================================

module aw_lib_fifo_sva #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [ ADDR_W:0] count
);

  wire              push_fire = push_valid && push_ready;
  wire              pop_fire = pop_valid && pop_ready;
  wire  [      4:0] control = {push_valid, push_ready, pop_valid, pop_ready, |count};

  // ---- Previous cycle ----
  // The first edge is skipped by the reset check. A two-state random start
  // can hold rst_n low with no falling edge, so the flops only reset there.
  logic             started = 1'b0;
  logic             run_q = 1'b0;
  logic             push_wait_q = 1'b0;
  logic             pop_wait_q = 1'b0;
  logic [WIDTH-1:0] push_data_q;
  logic [WIDTH-1:0] pop_data_q;
  logic [ ADDR_W:0] count_expect_q;

  always @(posedge clk) begin
    started        <= 1'b1;
    run_q          <= rst_n;
    push_wait_q    <= rst_n && push_valid && !push_ready;
    pop_wait_q     <= rst_n && pop_valid && !pop_ready;
    push_data_q    <= push_data;
    pop_data_q     <= pop_data;
    count_expect_q <= count + push_fire - pop_fire;
  end

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control) && !$isunknown(count))
  else $error("aw_lib_fifo: unknown control");

  // ---- Occupancy ----
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("aw_lib_fifo: count %0d above depth %0d", count, DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !push_ready)
  else $error("aw_lib_fifo: push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !pop_valid)
  else $error("aw_lib_fifo: pop offered while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) run_q |-> count == count_expect_q)
  else $error("aw_lib_fifo: count does not follow the transfers");

  // ---- Valid held until ready ----
  a_push_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_wait_q |-> push_valid && push_data === push_data_q)
  else $error("aw_lib_fifo: push withdrawn or changed before ready");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_wait_q |-> pop_valid && pop_data === pop_data_q)
  else $error("aw_lib_fifo: pop withdrawn or changed before ready");

  // ---- Reset ----
  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |-> !push_ready && !pop_valid)
  else $error("aw_lib_fifo: port open in reset");

endmodule
