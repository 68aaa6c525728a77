// ============================================================================
// tb_aw_lib.sv : Random test of the FIFO, RAM and reset synchronizer
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_lib;

  // ---- Shapes under test ----
  localparam FIFO_WIDTH = 16;
  localparam FIFO_DEPTH = 4;
  localparam RAMS = 3;
  localparam MAX_WIDTH = 512;
  localparam MAX_DEPTH = 256;
  localparam int RAM_WIDTH[RAMS] = '{24, 512, 256};
  localparam int RAM_DEPTH[RAMS] = '{32, 256, 64};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // ---- Reset synchronizer ----
  logic rst_n_in;
  logic rst_n;

  aw_lib_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n)
  );

  // ---- FIFO ----
  logic                  push_valid;
  logic                  push_ready;
  logic [FIFO_WIDTH-1:0] push_data;
  logic                  pop_valid;
  logic                  pop_ready;
  logic [FIFO_WIDTH-1:0] pop_data;
  logic [           2:0] count;

  aw_lib_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // ---- RAMs: flops, two 256-deep macros, one 64-deep macro ----
  logic                 ram_en   [RAMS];
  logic                 ram_we   [RAMS];
  logic [          7:0] ram_addr [RAMS];
  logic [MAX_WIDTH-1:0] ram_wdata[RAMS];
  logic [MAX_WIDTH-1:0] ram_rdata[RAMS];

  aw_lib_ram_sp #(
      .WIDTH(RAM_WIDTH[0]),
      .DEPTH(RAM_DEPTH[0])
  ) u_ram_flops (
      .clk  (clk),
      .en   (ram_en[0]),
      .we   (ram_we[0]),
      .addr (ram_addr[0][4:0]),
      .wdata(ram_wdata[0][23:0]),
      .rdata(ram_rdata[0][23:0])
  );
  assign ram_rdata[0][MAX_WIDTH-1:24] = '0;

  aw_lib_ram_sp #(
      .WIDTH(RAM_WIDTH[1]),
      .DEPTH(RAM_DEPTH[1])
  ) u_ram_256 (
      .clk  (clk),
      .en   (ram_en[1]),
      .we   (ram_we[1]),
      .addr (ram_addr[1]),
      .wdata(ram_wdata[1]),
      .rdata(ram_rdata[1])
  );

  aw_lib_ram_sp #(
      .WIDTH(RAM_WIDTH[2]),
      .DEPTH(RAM_DEPTH[2])
  ) u_ram_64 (
      .clk  (clk),
      .en   (ram_en[2]),
      .we   (ram_we[2]),
      .addr (ram_addr[2][5:0]),
      .wdata(ram_wdata[2][255:0]),
      .rdata(ram_rdata[2][255:0])
  );
  assign ram_rdata[2][MAX_WIDTH-1:256] = '0;

  // ---- Reference state ----
  logic [FIFO_WIDTH-1:0] fifo_model       [   $];
  logic [ MAX_WIDTH-1:0] ram_model        [RAMS] [MAX_DEPTH];
  bit                    ram_written      [RAMS] [MAX_DEPTH];
  logic [ MAX_WIDTH-1:0] ram_expect       [RAMS];
  bit                    ram_expect_ok    [RAMS];
  bit                    ram_read_q       [RAMS];

  int                    errors = 0;
  int                    pushes = 0;
  int                    pops = 0;
  int                    full_cycles = 0;
  int                    resets = 0;
  int                    ram_checks = 0;
  int                    push_rate = 50;
  bit                    push_hold = 1'b0;
  int                    pop_rate = 50;

  function automatic logic [MAX_WIDTH-1:0] random_word(int width);
    logic [MAX_WIDTH-1:0] word;
    for (int chunk = 0; chunk < MAX_WIDTH / 32; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word & ((MAX_WIDTH'(1) << width) - 1'b1);
  endfunction

  task automatic fail(string message);
    errors++;
    $display("%0t: mismatch: %s", $time, message);
  endtask

  // ---- Stimulus for one cycle ----
  // Inputs change at the falling edge and are judged 1 ns later, which is
  // what the next rising edge will see.
  task automatic drive_fifo();
    if (!push_hold || !rst_n) begin
      push_valid = ($urandom_range(99) < push_rate);
      push_data  = FIFO_WIDTH'($urandom);
    end
    pop_ready = ($urandom_range(99) < pop_rate);
  endtask

  task automatic check_fifo();
    if (count !== 3'(fifo_model.size())) begin
      fail($sformatf("fifo count %0d, expected %0d", count, fifo_model.size()));
    end
    if (pop_valid !== (fifo_model.size() != 0)) begin
      fail($sformatf("fifo pop_valid %b with %0d words", pop_valid, fifo_model.size()));
    end
    if (push_ready && fifo_model.size() == FIFO_DEPTH) begin
      fail("fifo push_ready while full");
    end
    if (fifo_model.size() == FIFO_DEPTH) begin
      full_cycles++;
    end
    push_hold = push_valid && !push_ready;
    if (push_valid && push_ready) begin
      fifo_model.push_back(push_data);
      pushes++;
    end
    if (pop_valid && pop_ready) begin
      if (pop_data !== fifo_model[0]) begin
        fail($sformatf("fifo pop_data %h, expected %h", pop_data, fifo_model[0]));
      end
      void'(fifo_model.pop_front());
      pops++;
    end
  endtask

  task automatic check_ram(int ram);
    if (ram_read_q[ram] && ram_expect_ok[ram]) begin
      ram_checks++;
    end
    if (ram_expect_ok[ram] && ram_rdata[ram] !== ram_expect[ram]) begin
      fail($sformatf("ram %0d rdata %h, expected %h", ram, ram_rdata[ram], ram_expect[ram]));
    end
  endtask

  task automatic drive_ram(int ram, bit fill, int address);
    int choice = $urandom_range(2);
    ram_en[ram]    = fill || (choice != 0);
    ram_we[ram]    = fill || (choice == 1);
    ram_addr[ram]  = fill ? 8'(address) : 8'($urandom_range(RAM_DEPTH[ram] - 1));
    ram_wdata[ram] = random_word(RAM_WIDTH[ram]);
    ram_read_q[ram] = ram_en[ram] && !ram_we[ram];
    if (ram_en[ram] && ram_we[ram]) begin
      ram_model[ram][ram_addr[ram]]   = ram_wdata[ram];
      ram_written[ram][ram_addr[ram]] = 1'b1;
    end else if (ram_en[ram]) begin
      ram_expect[ram]    = ram_model[ram][ram_addr[ram]];
      ram_expect_ok[ram] = ram_written[ram][ram_addr[ram]];
    end
  endtask

  // ---- Reset sequence ----
  // Reset is asserted between edges to show that the synchronizer passes it
  // on at once, and released at a falling edge.
  task automatic apply_reset(int cycles);
    #2;
    rst_n_in = 1'b0;
    #1;
    if (rst_n !== 1'b0) fail("reset not passed on asynchronously");
    fifo_model.delete();
    resets++;
    repeat (cycles) begin
      @(negedge clk);
      drive_fifo();
      #1;
      if (push_ready !== 1'b0 || pop_valid !== 1'b0 || count !== '0) begin
        fail("fifo port open in reset");
      end
    end
    rst_n_in = 1'b1;
    for (int edges = 0; edges < 2; edges++) begin
      if (rst_n !== 1'b0) fail($sformatf("reset released after %0d edges", edges));
      @(negedge clk);
    end
    if (rst_n !== 1'b1) fail("reset not released after two edges");
  endtask

  // ---- Main sequence ----
  int cycles = 20000;
  int reset_every = 3000;

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("reset_every=%d", reset_every));
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_data  = '0;
    for (int ram = 0; ram < RAMS; ram++) begin
      ram_en[ram]        = 1'b0;
      ram_we[ram]        = 1'b0;
      ram_addr[ram]      = '0;
      ram_wdata[ram]     = '0;
      ram_expect_ok[ram] = 1'b0;
      ram_read_q[ram]    = 1'b0;
    end
    rst_n_in = 1'b0;
    repeat (3) @(negedge clk);
    rst_n_in = 1'b1;
    repeat (3) @(negedge clk);

    for (int address = 0; address < MAX_DEPTH; address++) begin
      for (int ram = 0; ram < RAMS; ram++) begin
        if (address < RAM_DEPTH[ram]) drive_ram(ram, 1'b1, address);
        else ram_en[ram] = 1'b0;
      end
      @(negedge clk);
    end

    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % 500 == 0) begin
        push_rate = $urandom_range(10, 95);
        pop_rate  = $urandom_range(10, 95);
      end
      if (cycle % reset_every == reset_every - 1) begin
        apply_reset($urandom_range(1, 6));
        push_valid = 1'b1;
        push_hold  = 1'b1;
      end else begin
        drive_fifo();
      end
      for (int ram = 0; ram < RAMS; ram++) begin
        drive_ram(ram, 1'b0, 0);
      end
      #1;
      check_fifo();
      @(negedge clk);
      for (int ram = 0; ram < RAMS; ram++) begin
        check_ram(ram);
      end
    end

    if (pushes < cycles / 10 || pops < cycles / 10 || full_cycles == 0 || resets == 0 ||
        ram_checks < cycles / 2) begin
      fail($sformatf(
           "too little traffic: %0d pushes, %0d pops, %0d full, %0d resets, %0d reads",
           pushes,
           pops,
           full_cycles,
           resets,
           ram_checks
           ));
    end
    $display("pushes %0d, pops %0d, full cycles %0d, resets %0d, RAM reads checked %0d", pushes,
             pops, full_cycles, resets, ram_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
