// ============================================================================
// aw_axil_driver.sv : AXI4-Lite register driver with random delays
// ============================================================================

module aw_axil_driver (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  import aw_tb_pkg::*;

  int          delay_max = 3;
  int          errors = 0;
  longint      last_w_cycle;
  longint      last_aw_cycle;
  longint      last_ar_cycle;
  bit          abort = 1'b0;

  // ---- Channel queues ----
  // Callers of one channel are served in the order in which they asked. A
  // caller that asks again at once queues behind every caller already
  // waiting, so a tight polling loop cannot hold a channel.
  int unsigned next_ticket = 0;
  int unsigned read_queue[$];
  int unsigned write_queue[$];

  // ---- Fairness check ----
  // Each caller counts the address handshakes granted to others while it
  // waited. Only callers that were queued when it asked may pass it.
  longint      read_grants = 0;
  longint      write_grants = 0;
  int          read_passed_max = 0;
  int          write_passed_max = 0;
  longint      read_wait_max = 0;
  longint      write_wait_max = 0;
  int          contended_reads = 0;
  int          contended_writes = 0;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  end

  task automatic pause();
    repeat ($urandom_range(0, delay_max)) @(posedge clk);
  endtask

  // ---- Write ----
  // The W handshake cycle is kept in last_w_cycle, the start of a latency
  // measurement when the write is a doorbell.
  task automatic write_strb(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb);
    int unsigned ticket = next_ticket++;
    int          ahead = write_queue.size();
    longint      granted = write_grants;
    longint      asked = tb_cycle;
    bit          passed_over = 1'b0;
    write_queue.push_back(ticket);
    while (!abort && write_queue.size() != 0 && write_queue[0] != ticket) begin
      @(posedge clk);
      if (!passed_over && write_grants - granted > ahead) begin
        passed_over = 1'b1;
        overtaken(1'b0, addr, int'(write_grants - granted), ahead);
      end
    end
    if (abort) begin
      leave_write(ticket);
      return;
    end

    fork
      begin
        pause();
        awvalid <= 1'b1;
        awaddr  <= addr;
        awprot  <= 3'($urandom_range(0, 7));
        do @(posedge clk); while (!awready && !abort);
        last_aw_cycle = tb_cycle;
        awvalid <= 1'b0;
      end
      begin
        pause();
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready && !abort);
        last_w_cycle = tb_cycle;
        wvalid <= 1'b0;
      end
    join
    if (!abort) begin
      if (!passed_over && write_grants - granted > ahead)
        overtaken(1'b0, addr, int'(write_grants - granted), ahead);
      record_wait(1'b0, int'(write_grants - granted), ahead, last_w_cycle - asked);
      write_grants++;
    end

    pause();
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid && !abort);
    bready <= 1'b0;
    if (bresp != 2'b00 && !abort) begin
      errors++;
      $error("register write %h: response %0d", addr, bresp);
    end
    if (!abort && tb_cov != null) tb_cov.sample_csr(addr, 1'b1, strb);
    leave_write(ticket);
  endtask

  task automatic write32(input bit [11:0] addr, input bit [31:0] data);
    write_strb(addr, data, 4'hF);
  endtask

  // ---- Read ----
  task automatic read32(input bit [11:0] addr, output bit [31:0] data);
    int unsigned ticket = next_ticket++;
    int          ahead = read_queue.size();
    longint      granted = read_grants;
    longint      asked = tb_cycle;
    bit          passed_over = 1'b0;
    data = '0;
    read_queue.push_back(ticket);
    while (!abort && read_queue.size() != 0 && read_queue[0] != ticket) begin
      @(posedge clk);
      if (!passed_over && read_grants - granted > ahead) begin
        passed_over = 1'b1;
        overtaken(1'b1, addr, int'(read_grants - granted), ahead);
      end
    end
    if (abort) begin
      leave_read(ticket);
      return;
    end

    pause();
    arvalid <= 1'b1;
    araddr  <= addr;
    arprot  <= 3'($urandom_range(0, 7));
    do @(posedge clk); while (!arready && !abort);
    last_ar_cycle = tb_cycle;
    arvalid <= 1'b0;
    if (!abort) begin
      if (!passed_over && read_grants - granted > ahead)
        overtaken(1'b1, addr, int'(read_grants - granted), ahead);
      record_wait(1'b1, int'(read_grants - granted), ahead, last_ar_cycle - asked);
      read_grants++;
    end

    pause();
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid && !abort);
    rready <= 1'b0;
    data = rdata;
    if (rresp != 2'b00 && !abort) begin
      errors++;
      $error("register read %h: response %0d", addr, rresp);
    end
    if (!abort && tb_cov != null) tb_cov.sample_csr(addr, 1'b0, 4'h0);
    leave_read(ticket);
  endtask

  // ---- Queue exit ----
  // A caller leaves its queue wherever it stands, so an access abandoned
  // while it waits blocks nobody. After drop() the ticket is gone already.
  function automatic void leave_read(int unsigned ticket);
    foreach (read_queue[i])
      if (read_queue[i] == ticket) begin
        read_queue.delete(i);
        return;
      end
  endfunction

  function automatic void leave_write(int unsigned ticket);
    foreach (write_queue[i])
      if (write_queue[i] == ticket) begin
        write_queue.delete(i);
        return;
      end
  endfunction

  // ---- Fairness figures ----
  // A caller passed by more accesses than were queued ahead of it when it
  // asked is failed at once, while it still waits, so that a starved caller
  // is reported and not only timed out.
  function automatic void overtaken(bit read, bit [11:0] addr, int passed, int ahead);
    errors++;
    $error("register %s %h passed over by %0d accesses with %0d queued ahead of it",
           read ? "read" : "write", addr, passed, ahead);
  endfunction

  function automatic void record_wait(bit read, int passed, int ahead, longint waited);
    if (read) begin
      if (passed > read_passed_max) read_passed_max = passed;
      if (waited > read_wait_max) read_wait_max = waited;
      if (ahead > 0) contended_reads++;
    end else begin
      if (passed > write_passed_max) write_passed_max = passed;
      if (waited > write_wait_max) write_wait_max = waited;
      if (ahead > 0) contended_writes++;
    end
  endfunction

  function automatic void report();
    $display("AXIL_SHARE reads: %0d contended, at most %0d passed over, wait at most %0d cycles",
             contended_reads, read_passed_max, read_wait_max);
    $display("AXIL_SHARE writes: %0d contended, at most %0d passed over, wait at most %0d cycles",
             contended_writes, write_passed_max, write_wait_max);
  endfunction

  // Abandon any access, as a reset does. Waiting tasks return once abort is
  // set.
  task automatic drop();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    read_queue.delete();
    write_queue.delete();
  endtask

endmodule
