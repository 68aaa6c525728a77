// ============================================================================
// tb_aw_attn.sv : Top-level testbench with directed and random tests
// ============================================================================

`timescale 1ns / 1ps

`ifdef AW_TB_F8
`define AW_TB_TOP aw_attn_f8
`elsif AW_TB_I8
`define AW_TB_TOP aw_attn_i8
`else
`define AW_TB_TOP aw_attn_b16
`endif

module tb_aw_attn;

  import aw_model_pkg::*;
  import aw_tb_pkg::*;

  `include "aw_regs.vh"
  `include "aw_codes.vh"

`ifdef AW_TB_F8
  localparam int VARIANT = 3;
`elsif AW_TB_I8
  localparam int VARIANT = 1;
`else
  localparam int VARIANT = 0;
`endif
  localparam int KV_HEADS = 2;

  // VERSION of each variant
  localparam bit [31:0] VERSION_VALUE = VARIANT == 3 ? AW_VERSION_F8_RST :
      VARIANT == 1 ? AW_VERSION_I8_RST : AW_VERSION_B16_RST;
  localparam string VARIANT_NAME = VARIANT == 3 ? "-F8" : VARIANT == 1 ? "-I8" : "-B16";

  // ---------------------------------------------------------------------------
  // Clock, reset and the block
  // ---------------------------------------------------------------------------

  // Reset falls before the first clock edge, so every asynchronous reset sees
  // an edge whatever the simulator's start values.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.25 clk = ~clk;
  initial #0.5 rst_n = 1'b0;

  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 11:0] s_axil_awaddr;
  logic [  2:0] s_axil_awprot;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 11:0] s_axil_araddr;
  logic [  2:0] s_axil_arprot;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  5:0] m_axi_arid;
  logic [ 47:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  5:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [  5:0] m_axi_awid;
  logic [ 47:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  5:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         irq;

  `AW_TB_TOP dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq)
  );

  aw_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arqos  (m_axi_arqos),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  aw_axil_driver u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  aw_tb_env        env;
  string           test_name;
  longint          max_cycles;
  bit              service_on = 1'b0;
  bit              service_idle = 1'b1;
  int              service_pause = 200;
  int              service_rounds = 0;
  bit       [15:0] last_cring_prod;
  int              accepted;

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // ---- Watchdog ----
  initial begin
    wait (max_cycles != 0);
    while (tb_cycle < max_cycles) @(posedge clk);
    $display("TEST FAILED: %s hangs at cycle %0d with %0d jobs in flight", test_name, tb_cycle,
             env.pending.size());
    foreach (env.pending[i])
    $display(
        "  waiting: %s tag %h ring %s index %0d doorbell at %0d, %0d control and %0d KV reads",
        env.pending[i].name,
        env.pending[i].job.tag,
        env.pending[i].urgent ? "urgent" : "bulk",
        env.pending[i].ring_index,
        env.pending[i].doorbell_cycle,
        env.pending[i].control_reads,
        env.pending[i].kv_reads
    );
    $display(
        "  last read at %0d, last write at %0d, %0d reads and %0d writes in all, CRING_PROD %0d",
        tb_log.last_read_cycle, tb_log.last_write_cycle, tb_log.reads_total, tb_log.writes_total,
        last_cring_prod);
`ifndef AW_TB_GLS
    $display(
        "  inside: %0d starts, %0d cycles with a mask token offered, %0d mask and %0d translated page tokens, %0d slot allocations, %0d quarters filled, %0d tickets, %0d records",
        dut.u_attn.u_aw_attn_sva.starts, dut.u_attn.u_aw_attn_sva.mask_offers,
        dut.u_attn.u_aw_attn_sva.mask_tokens, dut.u_attn.u_aw_attn_sva.tokens,
        dut.u_attn.u_aw_attn_sva.allocs, dut.u_attn.u_aw_attn_sva.quarters_done,
        dut.u_attn.u_aw_attn_sva.tickets, dut.u_attn.u_aw_attn_sva.records_done);
`endif
    $error("watchdog: %s did not finish within %0d cycles", test_name, max_cycles);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Software
  // ---------------------------------------------------------------------------

  task automatic expect_reg(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    u_axil.read32(addr, data);
    if (data !== value)
      env.error($sformatf("%s: register %h reads %h, expected %h", what, addr, data, value));
  endtask

  task automatic start_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic init_block();
    expect_reg(AW_REG_ID, AW_ID_RST, "identifier");
    expect_reg(AW_REG_VERSION, VERSION_VALUE, "version");
    expect_reg(AW_REG_KV_INFLIGHT, AW_KV_INFLIGHT_RST, "KV_INFLIGHT reset value");
    u_axil.write32(AW_REG_KV_BASE_LO, env.cfg.kv_base[31:0]);
    u_axil.write32(AW_REG_KV_BASE_HI, {16'd0, env.cfg.kv_base[47:32]});
    u_axil.write32(AW_REG_KV_HEADS, env.cfg.kv_heads);
    expect_reg(AW_REG_KV_HEADS, env.cfg.kv_heads, "KV_HEADS");
    u_axil.write32(AW_REG_URING_BASE_LO, env.uring_base[31:0]);
    u_axil.write32(AW_REG_URING_BASE_HI, {16'd0, env.uring_base[47:32]});
    u_axil.write32(AW_REG_URING_SIZE, env.uring_log2);
    u_axil.write32(AW_REG_BRING_BASE_LO, env.bring_base[31:0]);
    u_axil.write32(AW_REG_BRING_BASE_HI, {16'd0, env.bring_base[47:32]});
    u_axil.write32(AW_REG_BRING_SIZE, env.bring_log2);
    u_axil.write32(AW_REG_CRING_BASE_LO, env.cring_base[31:0]);
    u_axil.write32(AW_REG_CRING_BASE_HI, {16'd0, env.cring_base[47:32]});
    u_axil.write32(AW_REG_CRING_SIZE, env.cring_log2);
    u_axil.write32(AW_REG_INT_ENABLE, 32'h7);
    u_axil.write32(AW_REG_CTRL, 32'h1);
  endtask

  function automatic int ring_load(bit urgent);
    int n = 0;
    foreach (env.pending[i]) if (env.pending[i].urgent == urgent) n++;
    return n;
  endfunction

  // Writes the descriptors, predicts every job that can be predicted, then
  // rings once.
  task automatic submit(aw_tb_job batch[$], bit urgent);
    int unsigned size = 1 << (urgent ? env.uring_log2 : env.bring_log2);
    bit [47:0] base = urgent ? env.uring_base : env.bring_base;
    while (ring_load(urgent) + batch.size() > size) @(posedge clk);

    // Bulk jobs streaming, counted before the batch joins the jobs in flight
    // because the log drain predicts every job it finds without a snapshot
    if (urgent) begin
      int streaming = 0;
      env.drain_log();
      foreach (env.pending[i])
        if (!env.pending[i].urgent && env.pending[i].first_kv_cycle >= 0) streaming++;
      env.cov.sample_urgent_doorbell(streaming);
    end

    foreach (batch[i]) begin
      aw_tb_job j = batch[i];
      bit [15:0] index = urgent ? env.uring_prod : env.bring_prod;
      j.urgent = urgent;
      j.ring_index = index;
      j.desc_addr = base + 64 * (index % size);
      tb_mem.write_line(j.desc_addr, j.job.pack(), '1);
      if (j.desc_err) tb_mem.rd_err[j.desc_addr>>6] = 1'b1;
      else tb_mem.rd_err.delete(j.desc_addr >> 6);
      if (urgent) env.uring_prod++;
      else env.bring_prod++;
      env.pending.push_back(j);
      env.jobs.push_back(j);
      env.describe(j);
      env.cov.sample_job(j);
      accepted++;
    end
    env.take_snapshots(batch);
    env.predict_ready();
    begin
      bit [15:0] prod = urgent ? env.uring_prod : env.bring_prod;
      int unsigned log2_size = urgent ? env.uring_log2 : env.bring_log2;
      env.cov.sample_csr_value(3, log2_size, ((prod ^ (prod - 16'(batch.size()))) >> log2_size) != 0);
    end
    u_axil.write32(urgent ? AW_REG_URING_PROD : AW_REG_BRING_PROD,
                   urgent ? env.uring_prod : env.bring_prod);
    foreach (batch[i]) batch[i].doorbell_cycle = u_axil.last_w_cycle;
  endtask

  task automatic submit_one(aw_tb_job j, bit urgent = 1'b0);
    aw_tb_job batch[$];
    batch.push_back(j);
    submit(batch, urgent);
  endtask

  // ---- Completion service ----
  task automatic service();
    bit [31:0] data;
    forever begin
      if (!service_on) begin
        service_idle = 1'b1;
        @(posedge clk);
        continue;
      end
      service_idle = 1'b0;
      for (int n = 0; n < service_pause && !irq; n++) @(posedge clk);
      u_axil.read32(AW_REG_STATUS, data);
      if (u_axil.abort) continue;
      env.cov.sample_occupancy(data);
      u_axil.read32(AW_REG_INT_STATUS, data);
      if (u_axil.abort) continue;
      if (data != 0) u_axil.write32(AW_REG_INT_STATUS, data);
      u_axil.read32(AW_REG_CRING_PROD, data);
      if (u_axil.abort) continue;
      last_cring_prod = data[15:0];
      env.cov.sample_cring(data[15:0] - env.cring_cons == 16'(1 << env.cring_log2));
      while (env.cring_cons != data[15:0]) begin
        env.retire(env.cring_cons);
        env.cring_cons++;
      end
      u_axil.write32(AW_REG_CRING_CONS, env.cring_cons);
      env.drain_log();
      service_rounds++;
    end
  endtask

  task automatic wait_idle();
    while (env.pending.size() != 0) @(posedge clk);
  endtask

  task automatic wait_job(aw_tb_job j);
    while (!j.done) @(posedge clk);
  endtask

  // Counters against the records seen, then the interrupt once cleared
  task automatic check_counters();
    bit [31:0] data;
    expect_reg(AW_REG_CNT_ACCEPTED, accepted, "CNT_ACCEPTED");
    expect_reg(AW_REG_CNT_COMPLETED, env.records, "CNT_COMPLETED");
    expect_reg(AW_REG_CNT_FAILED, env.failed_records, "CNT_FAILED");
    expect_reg(AW_REG_CNT_PAGES, 32'(env.page_sum), "CNT_PAGES");
    expect_reg(AW_REG_CNT_SATURATIONS, 32'(env.saturation_sum), "CNT_SATURATIONS");
    expect_reg(AW_REG_URING_CONS, env.uring_prod, "URING_CONS");
    expect_reg(AW_REG_BRING_CONS, env.bring_prod, "BRING_CONS");
    expect_reg(AW_REG_CRING_PROD, env.cring_cons, "CRING_PROD");
    expect_reg(AW_REG_STATUS, 32'h0, "STATUS when idle");
    u_axil.write32(AW_REG_INT_STATUS, 32'h7);
    expect_reg(AW_REG_INT_STATUS, 32'h0, "INT_STATUS after clearing");
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) env.error("irq high with INT_STATUS clear");
  endtask

  // ---------------------------------------------------------------------------
  // Job helpers
  // ---------------------------------------------------------------------------

  function automatic aw_tb_job window_job(int unsigned len, int w, bit append = 1'b0,
                                          string name = "job");
    aw_tb_seq s = env.new_seq((len + 63) / 64 + 1);
    return env.make_job(s, len, append, env.window_mask(w), 1'b0, name);
  endfunction

  function automatic aw_maskd empty_mask();
    aw_maskd m = new();
    return m;
  endfunction

  function automatic void fill_v_const(aw_tb_job j, bit [15:0] value);
    bit [511:0] line;
    for (int e = 0; e < 32; e++) line[16*e+:16] = value;
    foreach (j.visited[i]) begin
      bit [47:0] page = env.page_addr(j.seq, j.visited[i]);
      for (int offset = 16384; offset < 32768; offset += 64)
      tb_mem.write_line(page + offset, line, '1);
    end
  endfunction

  function automatic void check_budget(string what, int p, longint cycles, longint budget);
    $display("%s P=%0d cycles=%0d budget=%0d", what, p, cycles, budget);
    if (cycles > budget)
      env.error($sformatf("%s of %0d cycles above the budget of %0d", what, cycles, budget));
  endfunction

  function automatic void kv_error(aw_tb_job j, int page, int offset);
    tb_mem.rd_err[(env.page_addr(j.seq, page)+offset)>>6] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_one_page();
    tb_mem_cfg.set_random(100, 400, 0);
    submit_one(window_job(40, 0, 1'b0, "one_page"));
    wait_idle();
  endtask

  task automatic test_multi_page();
    aw_tb_seq s = env.new_seq(8);
    aw_maskd  m = env.window_mask(1);
    m.n = 8'd1;
    m.d = 8'd3;
    submit_one(window_job(300, 4, 1'b0, "window_5"));
    wait_idle();
    m.g = 4'd2;
    m.globals[0] = 16'd0;
    m.globals[1] = 16'd2;
    submit_one(env.make_job(s, 7 * 64 + 13, 1'b0, m, 1'b0, "window_dilated_global"));
    wait_idle();
  endtask

  // Four jobs rung together, then one more for each record, eight in all
  task automatic test_back_to_back();
    aw_tb_job batch[$];
    int       rung;
    for (rung = 0; rung < 4; rung++)
      batch.push_back(
          window_job(
          $urandom_range(1, 3 * 64), $urandom_range(0, 2), 1'b0, $sformatf("bulk_%0d", rung)));
    submit(batch, 1'b0);
    while (rung < 8) begin
      int done_before = env.records;
      while (env.records == done_before) @(posedge clk);
      submit_one(window_job(
                 $urandom_range(1, 3 * 64), $urandom_range(0, 2), 1'b0, $sformatf("bulk_%0d", rung)
                 ));
      rung++;
    end
    wait_idle();
  endtask

  // With a reciprocal of 8: 100, -200, NaN and 32,768 saturate, 58 gives the
  // tie 464, 7.5 x 2^-12 the tie 7.5 x 2^-9 and 3 x 2^-12 a subnormal result
  localparam bit [15:0] F8_APPEND_EDGES[7] = '{
      16'h42C8, 16'hC348, 16'h7FC1, 16'h4700, 16'h4268, 16'h3AF0, 16'h3A40
  };
  localparam int F8_APPEND_SATURATING = 4;

  task automatic test_append();
    aw_tb_job first = window_job(100, 1, 1'b1, "append");
    aw_tb_job reader = env.make_job(
        first.seq, 101, 1'b0, env.window_mask(1), 1'b0, "append_reader"
    );
    aw_tb_job batch[$] = '{first, reader};
    // In -F8 the tail page gets scales of 1/8, and each row a few elements
    // that saturate, tie or give a subnormal result
    if (VARIANT == AW_VARIANT_F8) begin
      set_scales(first, 1, 0.125, 0.125);
      foreach (F8_APPEND_EDGES[i]) begin
        tb_mem.write16(first.job.apaddr[47:0] + 2 * (7 * i), F8_APPEND_EDGES[i]);
        tb_mem.write16(first.job.apaddr[47:0] + 256 + 2 * (5 * i + 1), F8_APPEND_EDGES[i]);
      end
    end
    submit(batch, 1'b0);
    wait_idle();
    if (VARIANT == AW_VARIANT_F8 && (first.exp.saturations < 2 * F8_APPEND_SATURATING ||
                                     first.exp.tally.ties < 4 || first.exp.tally.subnormals < 2))
      env.error($sformatf("%s: %0d saturations, %0d ties and %0d subnormal results predicted",
                          first.name, first.exp.saturations, first.exp.tally.ties,
                          first.exp.tally.subnormals));
    submit_one(window_job(64, 0, 1'b1, "append_last_slot"));
    wait_idle();
  endtask

  task automatic test_append_new_page();
    submit_one(window_job(129, 2, 1'b1, "append_new_page"));
    wait_idle();
  endtask

  // DR-01: stale Inf and NaN in the masked slots of a new tail page
  task automatic test_tail_stale();
    env.poison_tail = 1'b1;
    submit_one(window_job(65, 1, 1'b1, "tail_stale_append"));
    wait_idle();
    submit_one(window_job(64 + 17, 1, 1'b0, "tail_stale_read"));
    wait_idle();
    env.poison_tail = 1'b0;
  endtask

  // DR-02: short reads and long write responses
  task automatic test_append_order();
    tb_mem_cfg.lat_min = 100;
    tb_mem_cfg.lat_max = 100;
    tb_mem_cfg.b_delay_min = 400;
    tb_mem_cfg.b_delay_max = 400;
    submit_one(window_job(20, 0, 1'b1, "append_order_slot19"));
    wait_idle();
    submit_one(window_job(1, 0, 1'b1, "append_order_slot0"));
    wait_idle();
`ifdef AW_TB_GLS
    env.error("append_order needs the bound checkers, which a netlist does not have");
`else
    if (dut.u_attn.u_aw_attn_sva.tail_reads_checked == 0)
      env.error("no tail page read was checked against its append responses");
`endif
  endtask

  // DR-03: a fault below the tail page stops the append
  task automatic test_fault_below_tail_append();
    aw_tb_seq s = env.new_seq(4);
    s.invalid[1] = 1'b1;
    submit_one(env.make_job(s, 200, 1'b1, env.window_mask(3), 1'b0, "fault_page1_append"));
    wait_idle();
  endtask

  // A KV read error on a page below the tail page of an append job. Every
  // later page translates, so the append may or may not be written.
  task automatic test_kv_error_below_tail_append();
    aw_tb_job j;
    tb_mem_cfg.set_random(100, 400, 20);
    j = window_job(4 * 64 - 9, 3, 1'b1, "kv_error_below_tail_append");
    kv_error(j, 1, 64);
    submit_one(j);
    wait_idle();
  endtask

  task automatic test_bad_mask_append();
    aw_tb_seq s = env.new_seq(4);
    aw_maskd  m = env.window_mask(2);
    m.rsvd0 = 6'h1;
    submit_one(env.make_job(s, 150, 1'b1, m, 1'b0, "bad_mask_reserved_append"));
    wait_idle();
    s   = env.new_seq(4);
    m   = env.window_mask(2);
    m.n = 8'd2;
    m.d = 8'd0;
    submit_one(env.make_job(s, 150, 1'b1, m, 1'b0, "bad_mask_stride_append"));
    wait_idle();
  endtask

  // DR-04: one fault set under three latency ranges gives one record
  task automatic test_fault_order();
    aw_tb_seq s_kv = env.new_seq(117);
    aw_tb_seq s_pf = env.new_seq(117);
    aw_tb_job first                   [$];
    int       ranges                  [3] [3] = '{'{100, 150, 0}, '{100, 400, 20}, '{350, 400, 40}};
    s_kv.invalid[115] = 1'b1;
    s_pf.invalid[105] = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      aw_tb_job batch[$];
      aw_tb_job j;
      tb_mem_cfg.set_random(ranges[phase][0], ranges[phase][1], ranges[phase][2]);
      j = env.make_job(
          s_kv,
          116 * 64,
          1'b0,
          env.window_mask(
              12
          ),
          1'b0,
          $sformatf(
              "kv_error_104_fault_115_phase%0d", phase)
      );
      if (phase == 0) kv_error(j, 104, env.page_bytes() / 2 + 4096);
      batch.push_back(j);
      j = env.make_job(
          s_pf,
          116 * 64,
          1'b0,
          env.window_mask(
              12
          ),
          1'b0,
          $sformatf(
              "fault_105_kv_error_110_phase%0d", phase)
      );
      if (phase == 0) kv_error(j, 110, 64);
      batch.push_back(j);
      submit(batch, 1'b0);
      wait_idle();
      if (phase == 0) first = batch;
      else begin
        foreach (batch[i]) begin
          if (batch[i].record[95:64] != first[i].record[95:64] ||
              batch[i].record[35:32] != first[i].record[35:32])
            env.error($sformatf(
                      "%s: record %h differs from phase 0 record %h",
                      batch[i].name,
                      batch[i].record,
                      first[i].record
                      ));
        end
      end
    end
  endtask

  // DR-05: a cached invalid entry must not survive into the next job
  task automatic test_cache_stale();
    aw_tb_seq    s = env.new_seq(4);
    int unsigned globals[$] = '{0, 1};
    aw_tb_job    j1;
    aw_tb_job    j2;
    s.invalid[2] = 1'b1;
    j1 = env.make_job(s, 130, 1'b0, env.global_mask(globals), 1'b0, "cache_stale_first");
    submit_one(j1);
    wait_idle();

    s.invalid.delete(2);
    s.ppn[2] = env.next_ppn++;
    env.fill_table(s, 2);
    env.fill_kv(s, 2, 1);
    j2 = env.make_job(s, 129, 1'b1, env.window_mask(2), 1'b0, "cache_stale_second");
    submit_one(j2);
    wait_idle();
  endtask

  // Q rows holding only dimension 0
  function automatic void q_first_dim(aw_tb_job j, real base, real step);
    for (int r = 0; r < 16; r++) begin
      bit [511:0] line = '0;
      line[15:0] = to_bf16(base + r * step);
      tb_mem.write_line(j.job.qaddr[47:0] + 256 * r, line, '1);
      for (int offset = 64; offset < 256; offset += 64)
      tb_mem.write_line(j.job.qaddr[47:0] + 256 * r + offset, '0, '1);
    end
  endfunction

  // K of one token, dimension 0 only: a BF16 value, or in -I8 an INT8 value
  // that the page's K scale turns into it
  function automatic void k_first_dim(aw_tb_job j, int page, int token, real value, int code);
    bit [ 47:0] base = env.page_addr(j.seq, page);
    int         row = VARIANT ? 128 : 256;
    bit [511:0] line = '0;
    if (VARIANT) line[7:0] = 8'(code);
    else line[15:0] = to_bf16(value);
    tb_mem.write_line(base + row * token, line, '1);
    if (!VARIANT)
      for (int offset = 64; offset < 256; offset += 64)
      tb_mem.write_line(base + row * token + offset, '0, '1);
    else tb_mem.write_line(base + row * token + 64, '0, '1);
  endfunction

  function automatic void set_scales(aw_tb_job j, int page, real kscale, real vscale);
    bit [47:0] entry = j.seq.scaddr + 8 * (page * env.cfg.kv_heads + j.seq.head);
    tb_mem.write32(entry, to_fp32(kscale));
    tb_mem.write32(entry + 4, to_fp32(vscale));
  endfunction

  // DR-07: a top score just below an integer with V = 1.0078125, then a row
  // maximum that rises by 60 on the last page
  task automatic test_accuracy_dr07();
    aw_tb_job j = window_job(3, 0, 1'b0, "dr07_near_integer");
    bit [511:0] line;
    j.job.scale = to_fp32($ln(2.0));
    q_first_dim(j, 1.0, 0.125);
    for (int t = 0; t < 64; t++) begin
      real value = t == 0 ? 2.984375 : t == 1 ? 1.5 : -0.25;
      k_first_dim(j, 0, t, value, t == 0 ? 127 : t == 1 ? 64 : -11);
    end
    if (VARIANT) begin
      bit [47:0] page = env.page_addr(j.seq, 0);
      line = {64{8'd127}};
      for (int offset = 8192; offset < 16384; offset += 64)
      tb_mem.write_line(page + offset, line, '1);
      set_scales(j, 0, 2.984375 / 127.0, 1.0078125 / 127.0);
    end else fill_v_const(j, 16'h3F81);
    submit_one(j);
    wait_idle();

    j = window_job(256, 3, 1'b0, "dr07_max_rises_60");
    j.job.scale = to_fp32($ln(2.0));
    q_first_dim(j, 1.0, 0.0);
    if (VARIANT) begin
      for (int t = 0; t < 64; t++) k_first_dim(j, 3, t, 0.0, t == 10 ? 127 : 0);
      set_scales(j, 3, 60.0 / 127.0, 0.006);
    end else begin
      k_first_dim(j, 3, 10, 60.0, 0);
    end
    submit_one(j);
    wait_idle();
  endtask

  task automatic test_accuracy_random();
    aw_tb_job batch[$];
    for (int i = 0; i < 3; i++) begin
      aw_tb_job j = window_job($urandom_range(65, 192), 2, 1'b0, $sformatf("accuracy_%0d", i));
      j.job.scale = to_fp32((0.5 + i * 0.75) / $sqrt(128.0));
      batch.push_back(j);
    end
    submit(batch, 1'b0);
    wait_idle();
    $display("ACCURACY worst row error %0.3f x 2^-8", env.worst_err);
  endtask

  // DR-08, short: every weight is 1, so the result is V exactly
  task automatic test_two_level_short();
    aw_tb_job j = window_job(16 * 64, 15, 1'b0, "two_level_short");
    env.fill_q(j, 0.0);
    fill_v_const(j, 16'h3F81);
    submit_one(j);
    wait_idle();
  endtask

  // Three bulk jobs streaming, then an urgent job
  task automatic start_bulk_stream(int pages, ref aw_tb_job bulk[$]);
    for (int i = 0; i < 3; i++)
      bulk.push_back(window_job(pages * 64, pages - 1, 1'b0, $sformatf("bulk_stream_%0d", i)));
    submit(bulk, 1'b0);
    foreach (bulk[i])
      while (bulk[i].first_kv_cycle < 0) begin
        repeat (20) @(posedge clk);
        env.drain_log();
      end
    repeat (600) @(posedge clk);
  endtask

  // DR-09
  task automatic test_urgent_start();
    aw_tb_job bulk[$];
    aw_tb_job urgent;
    aw_tb_seq s;
    aw_maskd m = new();
    tb_mem_cfg.set_measure();
    start_bulk_stream(6, bulk);
    s = env.new_seq(40);
    m.bitmap = 1'b1;
    m.summary[0] = 1'b1;
    m.leaves.push_back(64'h0000_0100_0000_0003);
    urgent = env.make_job(s, 40 * 64, 1'b0, m, 1'b1, "urgent_bitmap");
    submit_one(urgent, 1'b1);
    while (urgent.first_kv_cycle < 0 && !urgent.done) begin
      @(posedge clk);
      env.drain_log();
    end
    if (urgent.first_kv_cycle < 0) env.error("urgent job finished without a KV read");
    else begin
      $display("URGENT_START cycles=%0d budget=1000",
               urgent.first_kv_cycle - urgent.doorbell_cycle);
      if (urgent.first_kv_cycle - urgent.doorbell_cycle > 1000)
        env.error("urgent start above 1000 cycles");
    end
    wait_idle();

    // Three one-page bulk jobs hold a slot each, so all three are reading
    // KV pages when the urgent doorbell rings
    bulk.delete();
    for (int i = 0; i < 3; i++)
      bulk.push_back(window_job(64, 0, 1'b0, $sformatf("bulk_short_%0d", i)));
    submit(bulk, 1'b0);
    foreach (bulk[i])
      while (bulk[i].first_kv_cycle < 0 && !bulk[i].done) begin
        @(posedge clk);
        env.drain_log();
      end
    foreach (bulk[i])
      if (bulk[i].first_kv_cycle < 0 || bulk[i].done)
        env.error($sformatf("bulk job %0d is not streaming at the urgent doorbell", i));
    urgent = env.make_job(env.new_seq(4), 4 * 64, 1'b0, env.window_mask(0), 1'b1,
                          "urgent_three_streaming");
    submit_one(urgent, 1'b1);
    while (urgent.first_kv_cycle < 0 && !urgent.done) begin
      @(posedge clk);
      env.drain_log();
    end
    if (urgent.first_kv_cycle < 0) env.error("urgent job finished without a KV read");
    else begin
      $display("URGENT_START streaming=3 cycles=%0d budget=1000",
               urgent.first_kv_cycle - urgent.doorbell_cycle);
      if (urgent.first_kv_cycle - urgent.doorbell_cycle > 1000)
        env.error("urgent start above 1000 cycles");
    end
    wait_idle();
  endtask

  task automatic test_urgent_no_pages();
    aw_tb_job bulk[$];
    aw_tb_seq s;
    tb_mem_cfg.set_measure();
    start_bulk_stream(5, bulk);
    s = env.new_seq(4);
    submit_one(env.make_job(s, 200, 1'b0, empty_mask(), 1'b1, "urgent_no_pages"), 1'b1);
    repeat (300) @(posedge clk);
    s = env.new_seq(4);
    s.invalid[3] = 1'b1;
    submit_one(env.make_job(s, 200, 1'b0, env.window_mask(0), 1'b1, "urgent_first_page_fault"),
               1'b1);
    wait_idle();
  endtask

  // DR-10
  task automatic test_latency();
    int pages[3] = '{1, 2, 16};
    tb_mem_cfg.set_measure();
    foreach (pages[i]) begin
      aw_tb_job j = window_job(
          64 * pages[i], pages[i] - 1, 1'b0, $sformatf("latency_p%0d", pages[i])
      );
      submit_one(j);
      wait_idle();
      check_budget("LATENCY", pages[i], j.record_cycle - j.doorbell_cycle, 520 * pages[i] + 1500);
    end
  endtask

  task automatic test_result_write_error();
    aw_tb_job j = window_job(128, 1, 1'b0, "result_write_error");
    tb_mem.wr_err[(j.job.outaddr[47:0]+64*10)>>6] = 1'b1;
    submit_one(j);
    wait_idle();
    j = window_job(64, 0, 1'b0, "lse_write_error");
    tb_mem.wr_err[(j.job.outaddr[47:0]+4096)>>6] = 1'b1;
    submit_one(j);
    wait_idle();
  endtask

  // DR-11
  task automatic test_len_zero();
    aw_tb_job j = window_job(0, 0, 1'b0, "len_zero");
    submit_one(j);
    wait_idle();
    if (j.mask_line_read.size() != 0)
      env.error($sformatf("LEN 0 job read %0d lines of its mask descriptor", j.mask_line_read.size()));
    submit_one(window_job(64, 0, 1'b0, "after_len_zero"));
    wait_idle();
  endtask

  task automatic test_len_zero_append();
    aw_tb_job j = window_job(0, 0, 1'b1, "len_zero_append");
    j.bad_fields = 1'b1;
    submit_one(j);
    wait_idle();
  endtask

  // DR-12: an urgent job on the pair of a bulk append job waits for its record
  task automatic test_same_pair_urgent();
    aw_tb_seq s = env.new_seq(4);
    aw_tb_job bulk = env.make_job(s, 150, 1'b1, env.window_mask(2), 1'b0, "bulk_append");
    aw_tb_job urgent = env.make_job(s, 151, 1'b1, env.window_mask(2), 1'b1, "urgent_same_pair");
    submit_one(bulk, 1'b0);
    repeat (50) @(posedge clk);
    submit_one(urgent, 1'b1);
    wait_idle();
    if (urgent.record_cycle < bulk.record_cycle)
      env.error("urgent record before the bulk record it depends on");
  endtask

  // Jobs rung together whose first tokens all wait on one block-table line of
  // their own table. The lines return close together, so several contexts
  // have ready heads at once.
  task automatic test_ptw_round_robin();
    aw_tb_job batch[$];
    tb_mem_cfg.set_measure();
    for (int i = 0; i < 4; i++) begin
      aw_tb_seq s = env.new_seq(42);
      aw_maskd  m = env.global_mask('{0, 1, 2, 3, 4, 5, 6, 7});
      m.win_en = 1'b1;
      batch.push_back(env.make_job(s, 40 * 64 + 9, 1'b0, m, 1'b0, $sformatf("shared_line_%0d", i)));
    end
    submit(batch, 1'b0);
    wait_idle();
`ifdef AW_TB_GLS
    env.error("ptw_round_robin needs the bound checkers, which a netlist does not have");
`else
    $display("ptw_round_robin: %0d picks while a passed context waited",
             dut.u_attn.u_ptw.u_aw_ptw_sva.picks_after_pass);
    if (dut.u_attn.u_ptw.u_aw_ptw_sva.picks_after_pass == 0)
      env.error("no translation pick came while a passed context waited");
`endif
  endtask

  // R2-01
  task automatic test_urgent_slot_pressure();
    aw_tb_job bulk = window_job(8 * 64, 7, 1'b0, "bulk_eight_pages");
    aw_tb_job urgent = window_job(128, 1, 1'b0, "urgent_under_pressure");
    submit_one(bulk, 1'b0);
    while (bulk.kv_reads < 40 && !bulk.done) begin
      repeat (10) @(posedge clk);
      env.drain_log();
    end
    submit_one(urgent, 1'b1);
    wait_idle();
  endtask

  // R2-01, swept over the first page. The urgent doorbell comes while the
  // bulk job's first page is still being read, because only then can the bulk
  // pause hold back the bursts that would free a slot.
  task automatic test_urgent_slot_sweep();
    int bursts = env.page_bytes() / 1024;
    int points[4] = '{bursts / 16, 5 * bursts / 16, 9 * bursts / 16, 13 * bursts / 16};
    foreach (points[i]) begin
      aw_tb_job bulk = window_job(8 * 64, 7, 1'b0, $sformatf("bulk_sweep_%0d", points[i]));
      aw_tb_job urgent = window_job(128, 1, 1'b0, $sformatf("urgent_after_%0d", points[i]));
      submit_one(bulk, 1'b0);
      while (bulk.kv_reads < points[i] && !bulk.done) begin
        @(posedge clk);
        env.drain_log();
      end
      if (bulk.done || bulk.kv_reads >= bursts)
        env.error($sformatf("urgent doorbell after the first bulk page (%0d KV bursts issued)",
                            bulk.kv_reads));
      submit_one(urgent, 1'b1);
      wait_idle();
    end
  endtask

  // DR-09 with all three bulk jobs in flight at every urgent doorbell
  task automatic test_urgent_start_loaded();
    aw_tb_job bulk[$];
    int       points[3] = '{0, 16, 200};
    tb_mem_cfg.set_measure();
    for (int i = 0; i < 3; i++)
      bulk.push_back(window_job(16 * 64, 15, 1'b0, $sformatf("bulk_loaded_%0d", i)));
    submit(bulk, 1'b0);
    while (bulk[2].accept_cycle < 0) begin
      @(posedge clk);
      env.drain_log();
    end

    foreach (points[n]) begin
      aw_tb_seq s = env.new_seq(40);
      aw_maskd  m = new();
      aw_tb_job urgent;
      int       in_flight = 0;
      while (bulk[0].kv_reads < points[n] && !bulk[0].done) begin
        @(posedge clk);
        env.drain_log();
      end
      foreach (bulk[i]) if (!bulk[i].done) in_flight++;
      if (in_flight != 3)
        env.error($sformatf("%0d bulk jobs in flight at urgent doorbell %0d", in_flight, n));

      m.bitmap = 1'b1;
      m.summary[0] = 1'b1;
      m.leaves.push_back(64'h0000_0100_0000_0003);
      urgent = env.make_job(s, 40 * 64, 1'b0, m, 1'b1, $sformatf("urgent_loaded_%0d", n));
      submit_one(urgent, 1'b1);
      while (urgent.first_kv_cycle < 0 && !urgent.done) begin
        @(posedge clk);
        env.drain_log();
      end
      if (urgent.first_kv_cycle < 0) env.error("urgent job finished without a KV read");
      else begin
        $display("URGENT_START bulk_bursts=%0d cycles=%0d budget=1000", bulk[0].kv_reads,
                 urgent.first_kv_cycle - urgent.doorbell_cycle);
        if (urgent.first_kv_cycle - urgent.doorbell_cycle > 1000)
          env.error("urgent start above 1000 cycles");
      end
      wait_job(urgent);
    end
    wait_idle();
  endtask

  // R2-02
  task automatic test_append_unvisited_tail();
    aw_tb_seq    s = env.new_seq(4);
    int unsigned globals[$] = '{0};
    s.invalid[2] = 1'b1;
    submit_one(env.make_job(s, 150, 1'b1, env.global_mask(globals), 1'b0, "unvisited_tail_fault"));
    wait_idle();
    s = env.new_seq(4);
    submit_one(env.make_job(s, 150, 1'b1, env.global_mask(globals), 1'b0, "unvisited_tail_append"));
    wait_idle();
  endtask

  task automatic test_append_no_visit();
    aw_tb_seq s = env.new_seq(4);
    submit_one(env.make_job(s, 70, 1'b1, empty_mask(), 1'b0, "append_no_visit"));
    wait_idle();
  endtask

  // R2-04: read-only jobs on one pair are independent
  task automatic test_urgent_same_pair_readonly();
    aw_tb_seq s = env.new_seq(16);
    aw_tb_job bulk = env.make_job(s, 12 * 64, 1'b0, env.window_mask(11), 1'b0, "bulk_readonly");
    aw_tb_job urgent = env.make_job(s, 12 * 64, 1'b0, env.window_mask(0), 1'b1, "urgent_readonly");
    submit_one(bulk, 1'b0);
    repeat (300) @(posedge clk);
    submit_one(urgent, 1'b1);
    wait_idle();
    if (urgent.record_cycle > bulk.record_cycle)
      env.error("urgent read-only job waited for the bulk job on its pair");
  endtask

  // R2-05
  task automatic test_q_error_append();
    aw_tb_job j = window_job(10, 0, 1'b1, "q_error_append");
    tb_mem.rd_err[(j.job.qaddr[47:0]+4096-64)>>6] = 1'b1;
    submit_one(j);
    wait_idle();
  endtask

  // Reset asserted under traffic, with the register driver and the
  // service loop stopped and the jobs in flight abandoned
  task automatic pull_reset();
    service_on   = 1'b0;
    u_axil.abort = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    u_axil.drop();
    wait (service_idle);
    env.abandon();
    accepted = 0;
    env.records = 0;
    env.failed_records = 0;
    env.page_sum = 0;
    env.saturation_sum = 0;
  endtask

  // Reset during traffic, an access in the first cycle after, then a job
  task automatic test_reset_mid_traffic();
    aw_tb_job batch[$];
    bit [31:0] id_value;
    for (int i = 0; i < 3; i++)
      batch.push_back(window_job(4 * 64, 3, i == 0, $sformatf("abandoned_%0d", i)));
    submit(batch, 1'b0);
    submit_one(window_job(3 * 64, 2, 1'b0, "abandoned_urgent"), 1'b1);
    repeat ($urandom_range(800, 3000)) @(posedge clk);

    pull_reset();
    repeat ($urandom_range(2, 10)) @(posedge clk);
    u_axil.abort = 1'b0;
    u_axil.delay_max = 0;
    @(negedge clk);
    rst_n = 1'b1;
    fork
      u_axil.read32(AW_REG_ID, id_value);
      u_axil.write32(AW_REG_INT_ENABLE, 32'h5);
    join
    u_axil.delay_max = 3;
    if (id_value !== AW_ID_RST)
      env.error($sformatf("ID reads %h in the first access after reset", id_value));
    expect_reg(AW_REG_INT_ENABLE, 32'h5, "INT_ENABLE written in the first cycle after reset");
    expect_reg(AW_REG_CTRL, AW_CTRL_RST, "CTRL after reset");
    expect_reg(AW_REG_CRING_PROD, 32'h0, "CRING_PROD after reset");
    expect_reg(AW_REG_CNT_ACCEPTED, 32'h0, "CNT_ACCEPTED after reset");
    expect_reg(AW_REG_STATUS, 32'h0, "STATUS after reset");

    init_block();
    service_on = 1'b1;
    batch.delete();
    batch.push_back(window_job(2 * 64, 1, 1'b1, "after_reset_append"));
    batch.push_back(window_job(64 + 5, 1, 1'b0, "after_reset_read"));
    submit(batch, 1'b0);
    wait_idle();
  endtask

  // Constrained random mix
  task automatic test_random();
    int       jobs = 20;
    aw_tb_job last_append;
    for (int n = 0; n < jobs; n++) begin
      aw_tb_job j;
      aw_tb_seq s;
      bit       urgent = $urandom_range(0, 3) == 0;
      // One job in five has a long context with a sparse mask
      int       qp = $urandom_range(0, 4) == 0 ? $urandom_range(64, 16383) : $urandom_range(0, 5);
      int       len = 64 * qp + $urandom_range(1, 64);
      bit       append = $urandom_range(0, 2) == 0;
      int       fault = $urandom_range(0, 27);
      aw_tb_seq last_append_seq = last_append == null ? null : last_append.seq;
      if (last_append != null && !last_append.done && $urandom_range(0, 3) == 0) begin
        // Dependent job on the pair of an earlier append job
        s = last_append.seq;
        len = last_append.job.len + 1;
        j = env.make_job(
            s,
            len,
            $urandom_range(
                0, 1
            ),
            env.random_mask(
                (len - 1) / 64, 4
            ),
            urgent,
            $sformatf(
                "random_%0d_dependent", n)
        );
      end else begin
        s = env.new_seq(qp + 2);
        if (fault == 0) s.invalid[$urandom_range(0, qp)] = 1'b1;
        j = env.make_job(
            s,
            len,
            append,
            env.random_mask(
                qp, 5
            ),
            urgent,
            $sformatf(
                "random_%0d_fault%0d", n, fault < 7 ? fault : 7)
        );
        case (fault)
          1:
          if (j.visited.size() != 0)
            kv_error(j, j.visited[$urandom_range(0, j.visited.size()-1)], 64 * $urandom_range(
                     0, env.page_bytes() / 64 - 1));
          2: begin
            j.job.len    = 0;
            j.job.rsvd   = 2'b10;
            j.bad_fields = 1'b1;
          end
          3: j.desc_err = 1'b1;
          4: tb_mem.wr_err[(j.job.outaddr[47:0]+64*$urandom_range(0, 64))>>6] = 1'b1;
          5: tb_mem.rd_err[(j.job.qaddr[47:0]+64*$urandom_range(0, 63))>>6] = 1'b1;
          6: begin
            j.job.head   = 8'(KV_HEADS);
            j.bad_fields = 1'b1;
          end
          default: ;
        endcase
      end
      // An invalid entry on a page the job neither visits nor appends to. Only on
      // a sequence of its own, whose entries no other job in flight reads.
      if (j.seq != last_append_seq && j.qp > 0 && $urandom_range(0, 2) == 0) begin
        int page = $urandom_range(0, j.qp - 1);
        bit used = 1'b0;
        foreach (j.visited[i]) if (j.visited[i] == page) used = 1'b1;
        if (!used) tb_mem.write32(s.btaddr + 4 * page, {1'b0, s.ppn[page]});
      end
      if (append && j.job.append && !j.bad_fields) last_append = j;
      submit_one(j, urgent);
      repeat ($urandom_range(0, 1500)) @(posedge clk);
    end
    wait_idle();
  endtask

  // DR-06: one bitmap bit at the last page of a full context
  task automatic test_bitmap_last_page();
    aw_tb_seq s = env.new_seq(16384);
    aw_maskd  m = new();
    aw_tb_job j;
    tb_mem_cfg.set_measure();
    m.bitmap = 1'b1;
    m.summary[255] = 1'b1;
    m.leaves.push_back(64'h8000_0000_0000_0000);
    j = env.make_job(s, 1048576, 1'b0, m, 1'b0, "bitmap_last_page");
    if (j.visited.size() != 1 || j.visited[0] != 16383)
      env.error($sformatf("bitmap_last_page visits %p", j.visited));
    submit_one(j);
    wait_idle();
    check_budget("LATENCY", 1, j.record_cycle - j.doorbell_cycle, 520 + 1500);
  endtask

  // R2-03, -I8: a page whose V scale is zero
  task automatic test_i8_zero_vscale();
    aw_tb_job j = window_job(128, 1, 1'b0, "i8_zero_vscale");
    bit [47:0] page = env.page_addr(j.seq, 1);
    for (int offset = 8192; offset < 16384; offset += 64) tb_mem.write_line(page + offset, '0, '1);
    tb_mem.write32(j.seq.scaddr + 8 * (1 * env.cfg.kv_heads + j.seq.head) + 4, 32'h0);
    submit_one(j);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Cover point tests
  // ---------------------------------------------------------------------------

  // The model must name the operation that the stimulus was built to fail
  function automatic void expect_fail_op(aw_tb_job j, int op);
    if (!j.predicted) env.error($sformatf("%s was never predicted", j.name));
    else if (j.exp.fail_op != op)
      env.error($sformatf("%s fails at operation %0d, built for %0d", j.name, j.exp.fail_op, op));
  endfunction

  // Summary bits 0 to groups - 1, each with one leaf bit
  function automatic aw_maskd dense_bitmap(int groups);
    aw_maskd m = new();
    m.bitmap = 1'b1;
    for (int i = 0; i < groups; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back(64'h1 << ((7 * i) % 32));
    end
    return m;
  endfunction

  // Every logical page of the sequence on one physical page, so that a long
  // job costs one page of memory
  function automatic void share_page(aw_tb_seq s, int pages);
    bit [30:0] ppn = env.next_ppn++;
    for (int p = 0; p < pages; p++) begin
      s.ppn[p]    = ppn;
      s.filled[p] = 1'b1;
    end
  endfunction

  task automatic test_mask_field_maxima();
    aw_tb_seq    s = env.new_seq(302);
    aw_maskd     m = env.window_mask(255);
    aw_tb_job    j;
    int unsigned globals[$] = '{3, 100, 200, 300, 400, 500, 550, 590};

    // W = 255, N = 64, D = 64 and a bitmap whose set bits lie above the query page
    tb_mem_cfg.set_measure();
    m.n = 8'd64;
    m.d = 8'd64;
    m.bitmap = 1'b1;
    m.summary[200] = 1'b1;
    m.leaves.push_back('1);
    share_page(s, 302);
    j = env.make_job(s, 300 * 64 + 10, 1'b0, m, 1'b0, "window_255_dilated_64");
    env.fill_kv(s, 0, 64);
    if (j.visited.size() != 257)
      env.error($sformatf("%s visits %0d pages, built for 257", j.name, j.visited.size()));
    submit_one(j);
    wait_idle();

    // Window, globals and ten summary bits up to the query page
    tb_mem_cfg.set_random(100, 400, 20);
    s = env.new_seq(602);
    m = dense_bitmap(10);
    m.win_en = 1'b1;
    m.w = 8'd2;
    m.g = 4'd8;
    foreach (globals[i]) m.globals[i] = 16'(globals[i]);
    j = env.make_job(s, 600 * 64 + 33, 1'b0, m, 1'b0, "dense_summary_globals");
    if (j.visited.size() < 17)
      env.error($sformatf("%s visits %0d pages, built for 17 or more", j.name, j.visited.size()));
    submit_one(j);
    wait_idle();
  endtask

  // Failing operations and checks, all on the urgent ring
  task automatic test_error_ops();
    aw_tb_job    jobs[$];
    int          ops [$];
    aw_tb_job    j;
    aw_tb_seq    s;
    aw_maskd     m;
    bit   [47:0] entry;

    // Mask header and leaf line
    j = window_job(200, 2, 1'b0, "mask_read_error");
    tb_mem.rd_err[j.job.maskaddr[47:6]] = 1'b1;
    jobs.push_back(j);
    ops.push_back(AW_OP_MASK_READ);
    s = env.new_seq(602);
    j = env.make_job(s, 600 * 64 + 1, 1'b0, dense_bitmap(10), 1'b1, "leaf_line_error");
    tb_mem.rd_err[(j.job.maskaddr[47:0]+128)>>6] = 1'b1;
    jobs.push_back(j);
    ops.push_back(AW_OP_LEAF_READ);

    // Append source, and a KV read error after the append
    j = window_job(70, 1, 1'b1, "append_source_error");
    tb_mem.rd_err[(j.job.apaddr[47:0]+192)>>6] = 1'b1;
    jobs.push_back(j);
    ops.push_back(AW_OP_APPEND_SRC);
    j = window_job(70, 1, 1'b1, "query_page_read_error_after_append");
    kv_error(j, 1, 64 * 40);
    jobs.push_back(j);
    ops.push_back(AW_OP_KV_READ);

    // Block-table line and scale line of page 16, and an invalid entry
    j = window_job(20 * 64 + 7, 5, 1'b0, "table_line_error");
    tb_mem.rd_err[(j.job.btaddr[47:0]+64)>>6] = 1'b1;
    jobs.push_back(j);
    ops.push_back(AW_OP_BT_LINE);
    if (VARIANT) begin
      j = window_job(20 * 64 + 7, 5, 1'b0, "scale_line_error");
      entry = j.seq.scaddr + 8 * (16 * env.cfg.kv_heads + j.seq.head);
      if (entry[47:6] == (j.seq.scaddr + 8 * (20 * env.cfg.kv_heads + j.seq.head)) >> 6)
        env.error("scale lines of pages 16 and 20 coincide");
      tb_mem.rd_err[entry[47:6]] = 1'b1;
      jobs.push_back(j);
      ops.push_back(AW_OP_SCALE_LINE);
    end
    s = env.new_seq(4);
    s.invalid[1] = 1'b1;
    jobs.push_back(env.make_job(s, 3 * 64, 1'b0, env.window_mask(2), 1'b1, "urgent_page_fault"));
    ops.push_back(AW_OP_INVALID);

    // Descriptor checks 1, 5, 6, 7 and 8
    j = window_job(64, 0, 1'b0, "len_above_max");
    j.job.len = 1048577;
    jobs.push_back(j);
    j = window_job(64, 0, 1'b0, "scale_nan");
    j.job.scale = 32'h7FC0_0000;
    jobs.push_back(j);
    j = window_job(64, 0, 1'b0, "qaddr_above_48_bits");
    j.job.qaddr[52] = 1'b1;
    jobs.push_back(j);
    if (VARIANT) begin
      j = window_job(64, 0, 1'b0, "scaddr_unaligned");
      j.job.scaddr += 8;
      jobs.push_back(j);
    end
    j = window_job(64, 0, 1'b1, "apaddr_unaligned");
    j.job.apaddr += 32;
    jobs.push_back(j);
    while (ops.size() < jobs.size()) begin
      jobs[ops.size()].bad_fields = 1'b1;
      ops.push_back(AW_OP_DESC_CHECK);
    end

    // Mask checks 2, 4 and 5
    m = env.window_mask(1);
    m.n = 8'd65;
    m.d = 8'd1;
    jobs.push_back(env.make_job(env.new_seq(4), 130, 1'b0, m, 1'b1, "mask_n_65"));
    m = env.window_mask(1);
    m.g = 4'd9;
    jobs.push_back(env.make_job(env.new_seq(4), 130, 1'b0, m, 1'b1, "mask_g_9"));
    m = env.global_mask('{0, 16384});
    jobs.push_back(env.make_job(env.new_seq(4), 130, 1'b0, m, 1'b1, "mask_global_16384"));
    repeat (3) ops.push_back(AW_OP_MASK_CHECK);

    foreach (jobs[i]) submit_one(jobs[i], 1'b1);
    wait_idle();
    foreach (jobs[i]) expect_fail_op(jobs[i], ops[i]);
  endtask

  // SLVERR on the K row of the tail slot
  task automatic test_append_write_error();
    aw_tb_job j = window_job(70, 1, 1'b1, "append_write_error");
    int       row = VARIANT ? 128 : 256;
    tb_mem.wr_err[(env.page_addr(j.seq, 1)+row*5)>>6] = 1'b1;
    submit_one(j, 1'b1);
    wait_idle();
    expect_fail_op(j, AW_OP_APPEND_WRITE);
  endtask

  // Slot 0 of a page that the mask skips, with a NaN source element, then in
  // -I8 saturating and zero scales on the query page
  task automatic test_append_special();
    aw_tb_job    j;
    aw_tb_seq    s = env.new_seq(4);
    int unsigned globals[$] = '{0};
    bit [511:0]  line;

    // The NaN token is never read back, because in -B16 it would reach the results
    j = env.make_job(s, 2 * 64 + 1, 1'b1, env.global_mask(globals), 1'b0, "new_page_nan");
    line = tb_mem.read_line(j.job.apaddr[47:0] + 64);
    line[16*5+:16] = BF16_NAN;
    tb_mem.write_line(j.job.apaddr[47:0] + 64, line, '1);
    submit_one(j);
    wait_idle();
    if (VARIANT && j.exp.saturations == 0) env.error("NaN element counted no saturation");

    if (VARIANT) begin
      j = window_job(70, 1, 1'b1, "append_all_saturate");
      for (int offset = 0; offset < 512; offset += 64) begin
        for (int e = 0; e < 32; e++) line[16*e+:16] = to_bf16(e % 2 ? 0.75 : -1.5);
        tb_mem.write_line(j.job.apaddr[47:0] + offset, line, '1);
      end
      set_scales(j, 1, 1.0 / 1048576.0, 1.0 / 1048576.0);
      submit_one(j);
      wait_idle();
      if (j.exp.saturations != 256)
        env.error($sformatf("%s: %0d saturations predicted, built for 256", j.name,
                            j.exp.saturations));

      j = window_job(70, 1, 1'b1, "append_zero_kscale");
      set_scales(j, 1, 0.0, 0.005);
      submit_one(j);
      wait_idle();
    end
  endtask

  // Result writes of several jobs held by a 1,500-cycle write response
  task automatic test_write_backlog();
    aw_tb_job batch[$];
    int       peak = 0;
    tb_mem_cfg.set_random(100, 200, 0);
    tb_mem_cfg.b_delay_min = 1500;
    tb_mem_cfg.b_delay_max = 1500;
    for (int i = 0; i < 4; i++)
      batch.push_back(window_job(64, 0, i % 2, $sformatf("held_writes_%0d", i)));
    submit(batch, 1'b0);
    while (env.pending.size() != 0) begin
      @(posedge clk);
      if (u_mem.writes_open > peak) peak = u_mem.writes_open;
    end
    $display("write_backlog: at most %0d write bursts outstanding", peak);
  endtask

  // KV bursts limited to a KV_INFLIGHT value below its reset value
  task automatic test_kv_inflight_mid();
    aw_tb_job batch[$];
    range_write(AW_REG_KV_INFLIGHT, 1, 6, 6, "KV_INFLIGHT 6");
    tb_kv_limit = 6;
    for (int i = 0; i < 2; i++)
      batch.push_back(window_job(4 * 64, 3, 1'b0, $sformatf("kv_inflight_6_%0d", i)));
    submit(batch, 1'b0);
    wait_idle();
  endtask

  // Appends into slot 63 of a query page that the mask leaves out, each
  // followed by a job that reads the token back
  task automatic test_append_last_slot_unvisited();
    int unsigned globals[$] = '{0, 1};
    aw_maskd     masks  [2] = '{env.global_mask(globals), empty_mask()};
    int unsigned lengths[2] = '{3 * 64, 2 * 64};
    int unsigned pages  [2] = '{2, 0};
    tb_mem_cfg.set_random(100, 400, 20);
    foreach (masks[n]) begin
      aw_tb_seq s = env.new_seq(lengths[n] / 64 + 1);
      aw_tb_job j = env.make_job(s, lengths[n], 1'b1, masks[n], 1'b0,
                                 $sformatf("last_slot_%0d_pages", pages[n]));
      aw_tb_job reader = env.make_job(s, lengths[n], 1'b0, env.window_mask(1), 1'b0,
                                      $sformatf("read_last_slot_%0d_pages", pages[n]));
      int       slot = (j.job.len - 1) % 64;
      bit       query_visited = 1'b0;
      foreach (j.visited[i]) if (j.visited[i] == j.qp) query_visited = 1'b1;
      $display("append_last_slot_unvisited: %s appends into slot %0d of page %0d, %0d pages visited, query page %0s",
               j.name, slot, j.qp, j.visited.size(), query_visited ? "visited" : "not visited");
      if (slot != 63 || query_visited || j.visited.size() != pages[n])
        env.error($sformatf("%s is not an append into slot 63 of an unvisited query page",
                            j.name));

      submit_one(j);
      wait_idle();
      expect_outcome(j, AW_ST_OK, pages[n]);
      if (j.predicted && !j.exp.append_written)
        env.error($sformatf("%s: append not predicted", j.name));

      submit_one(reader);
      wait_idle();
      expect_outcome(reader, AW_ST_OK, 2);
    end
  endtask

  // Two jobs rung on the pair of a running append job, whose first KV burst
  // the memory holds for PARK_HOLD cycles. Both are parked until its record,
  // and the second also waits for the first because it appends.
  localparam int PARK_HOLD = 3000;

  task automatic test_two_parked();
    int unsigned len = 16 * 64 - 20;
    aw_tb_job    head = window_job(len, 15, 1'b1, "parked_head");
    aw_tb_job    reader = env.make_job(head.seq, len, 1'b0, env.window_mask(3), 1'b0,
                                       "parked_reader");
    aw_tb_job    next = env.make_job(head.seq, len + 1, 1'b1, env.window_mask(1), 1'b0,
                                     "parked_append");
    aw_tb_job    batch[$] = '{reader, next};
    aw_line_t    held = env.page_addr(head.seq, 0) >> 6;
    bit   [31:0] status;
    int          parked = 0;
    tb_mem_cfg.set_random(100, 400, 20);
    tb_line_delay[held] = PARK_HOLD;

    submit_one(head);
    while (head.first_kv_cycle < 0 && !head.done) begin
      @(posedge clk);
      env.drain_log();
    end
    submit(batch, 1'b0);

    // Parked count as software sees it
    while (parked < 2 && !head.done) begin
      u_axil.read32(AW_REG_STATUS, status);
      env.cov.sample_occupancy(status);
      parked = $countones(status[11:8]);
      if (parked < 2) repeat (50) @(posedge clk);
    end
    env.drain_log();
    $display("two_parked: STATUS %h at cycle %0d, %0d contexts busy, %0d parked, head job %0s",
             status, tb_cycle, $countones(status[3:0]), parked,
             head.done ? "finished" : "in flight");
    if (parked < 2 || head.done)
      env.error($sformatf("%0d contexts parked while the head job was in flight, expected 2",
                          parked));
    foreach (batch[i])
      if (batch[i].mask_line_read.size() != 0)
        env.error($sformatf("%s read its mask while parked", batch[i].name));
    tb_line_delay.delete(held);

    wait_idle();
    expect_outcome(head, AW_ST_OK, 16);
    foreach (batch[i]) expect_outcome(batch[i], AW_ST_OK, batch[i].visited.size());
    if (!reader.was_parked || !next.was_parked)
      env.error("a job rung behind the head job was predicted as not parked");
    if (reader.record_cycle < head.record_cycle || next.record_cycle < reader.record_cycle)
      env.error("records of the dependent jobs out of acceptance order");
  endtask

  // ---------------------------------------------------------------------------
  // KV_INFLIGHT lowered below the KV bursts outstanding
  // ---------------------------------------------------------------------------

  localparam int KV_LOWER_LIMIT = 2;
  localparam int KV_LOWER_HOLD_BURSTS = 6;
  localparam int KV_LOWER_BACKLOG = 12;
  localparam int KV_LOWER_ROUNDS = 4;

  // KV bursts outstanding, by read ID from the address handshake to the last
  // beat, and the KV_INFLIGHT value that each one is issued under
  bit        kv_watch = 1'b0;
  bit        kv_open_id[64];
  int        kv_outstanding = 0;
  int        kv_limit = AW_KV_INFLIGHT_RST;
  int        kv_presented_limit = AW_KV_INFLIGHT_RST;
  longint    kv_presented_cycle = 0;
  bit        kv_ar_wait_q = 1'b0;
  bit        kv_write_open = 1'b0;
  bit        kv_response_seen = 1'b0;
  bit [31:0] kv_write_data;
  bit [ 3:0] kv_write_strb;
  longint    kv_write_cycle = -1;
  int        kv_count_at_write = -1;
  longint    kv_issue_cycle = -1;
  int        kv_count_at_issue = -1;
  int        kv_held_over = 0;
  int        kv_issued = 0;
  int        kv_issued_under_low = 0;
  int        kv_peak_under_low = 0;

  function automatic bit kv_burst(bit [47:0] addr, bit [7:0] len);
    bit [47:0] line = {addr[47:6], 6'h00};
    return line >= tb_kv_base &&
        !(tb_control_line.exists(line >> 6) && !(len == 8'd15 && line[9:0] == 0));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (kv_open_id[i]) kv_open_id[i] = 1'b0;
      kv_outstanding     = 0;
      kv_limit           = AW_KV_INFLIGHT_RST;
      kv_presented_limit = AW_KV_INFLIGHT_RST;
      kv_ar_wait_q       = 1'b0;
      kv_write_open      = 1'b0;
      kv_response_seen   = 1'b0;
    end else if (kv_watch) begin
      automatic bit kv_last = m_axi_rvalid && m_axi_rready && m_axi_rlast && kv_open_id[m_axi_rid];
      automatic bit kv_issue = m_axi_arvalid && m_axi_arready &&
          kv_burst(m_axi_araddr, m_axi_arlen);
      // A burst whose last beat moves at this edge no longer counts
      automatic int kv_before = kv_outstanding - int'(kv_last);

      // KV_INFLIGHT write, in force from its first response cycle
      if (s_axil_awvalid && s_axil_awready) kv_write_open = s_axil_awaddr == AW_REG_KV_INFLIGHT;
      if (s_axil_wvalid && s_axil_wready) begin
        kv_write_data = s_axil_wdata;
        kv_write_strb = s_axil_wstrb;
      end
      if (kv_write_open && s_axil_bvalid && !kv_response_seen) begin
        automatic int value = kv_write_data[AW_KV_INFLIGHT_LIMIT_LSB+:AW_KV_INFLIGHT_LIMIT_W];
        kv_response_seen = 1'b1;
        if (kv_write_strb[0] && value >= 1 && value <= 32 && value != kv_limit) begin
          kv_limit          = value;
          kv_write_cycle    = tb_cycle;
          kv_count_at_write = kv_outstanding;
          kv_issue_cycle    = -1;
          kv_count_at_issue = -1;
          $display("KV_INFLIGHT %0d from cycle %0d with %0d KV bursts outstanding", value,
                   tb_cycle, kv_outstanding);
        end
      end
      if (s_axil_bvalid && s_axil_bready) begin
        kv_write_open    = 1'b0;
        kv_response_seen = 1'b0;
      end

      // A read address presented before the response cannot be withdrawn,
      // so it is held to the limit in force when it was presented.
      if (m_axi_arvalid && !kv_ar_wait_q) begin
        kv_presented_limit = kv_limit;
        kv_presented_cycle = tb_cycle;
      end

      // Issue against the limit
      if (kv_issue) begin
        if (kv_before >= kv_presented_limit)
          env.error($sformatf(
                    "KV burst at %h issued at cycle %0d with %0d KV bursts outstanding under KV_INFLIGHT %0d",
                    m_axi_araddr, tb_cycle, kv_before, kv_presented_limit));
        if (kv_write_cycle >= 0 && kv_presented_cycle < kv_write_cycle) begin
          kv_held_over++;
          $display("KV burst presented before the write issued at cycle %0d with %0d outstanding",
                   tb_cycle, kv_before);
        end else begin
          if (kv_issue_cycle < 0 && kv_write_cycle >= 0) begin
            kv_issue_cycle    = tb_cycle;
            kv_count_at_issue = kv_before;
            $display("next KV burst issued at cycle %0d with %0d KV bursts outstanding", tb_cycle,
                     kv_before);
          end
          if (kv_presented_limit == KV_LOWER_LIMIT) begin
            kv_issued_under_low++;
            if (kv_before + 1 > kv_peak_under_low) kv_peak_under_low = kv_before + 1;
          end
        end
      end

      // Outstanding count
      if (kv_last) begin
        kv_open_id[m_axi_rid] = 1'b0;
        kv_outstanding--;
      end
      if (kv_issue) begin
        kv_open_id[m_axi_arid] = 1'b1;
        kv_outstanding++;
        kv_issued++;
      end
      kv_ar_wait_q = m_axi_arvalid && !m_axi_arready;
    end
  end

  // Three eight-page jobs under KV_INFLIGHT 32 with slow read data. In each
  // round the limit is lowered to 2 while more KV bursts are outstanding,
  // held for a few bursts, then raised again.
  task automatic test_kv_inflight_lower();
    aw_tb_job batch[$];
    longint   deadline;

    kv_watch = 1'b1;
    range_write(AW_REG_KV_INFLIGHT, 1, 32, 32, "KV_INFLIGHT 32");
    tb_kv_limit = 32;
    tb_mem_cfg.set_random(350, 400, 0);
    tb_mem_cfg.r_gap = 40;
    for (int i = 0; i < 3; i++)
      batch.push_back(window_job(8 * 64, 7, 1'b0, $sformatf("kv_lower_%0d", i)));
    submit(batch, 1'b0);

    for (int round = 0; round < KV_LOWER_ROUNDS; round++) begin
      int     issued_before;
      int     under_low_before = kv_issued_under_low;
      longint write_cycle;
      int     count_at_write;
      longint issue_cycle;
      int     count_at_issue;

      // Wait for a deep backlog
      deadline = tb_cycle + 20000;
      while (kv_outstanding < KV_LOWER_BACKLOG && env.pending.size() != 0 && tb_cycle < deadline)
        @(posedge clk);

      // The driver runs without pauses here and the write starts 0 to 3
      // cycles after a KV burst, so that across the rounds the response
      // meets every phase of the burst issue.
      issued_before = kv_issued;
      while (kv_issued == issued_before && env.pending.size() != 0) @(posedge clk);
      repeat (round % 4) @(posedge clk);
      u_axil.delay_max = 0;
      range_write(AW_REG_KV_INFLIGHT, 1, KV_LOWER_LIMIT, KV_LOWER_LIMIT, "KV_INFLIGHT lowered");
      u_axil.delay_max = 3;

      // Hold the low limit for a few bursts
      deadline = tb_cycle + 20000;
      while (kv_issued_under_low - under_low_before < KV_LOWER_HOLD_BURSTS &&
             env.pending.size() != 0 && tb_cycle < deadline)
        @(posedge clk);
      write_cycle    = kv_write_cycle;
      count_at_write = kv_count_at_write;
      issue_cycle    = kv_issue_cycle;
      count_at_issue = kv_count_at_issue;
      range_write(AW_REG_KV_INFLIGHT, 1, 32, 32, "KV_INFLIGHT raised");

      $display(
          "KV_LOWER round=%0d write_count=%0d limit=%0d issue_count=%0d after=%0d under_low=%0d",
          round, count_at_write, KV_LOWER_LIMIT, count_at_issue, issue_cycle - write_cycle,
          kv_issued_under_low - under_low_before);

      // The case must really have been reached
      if (count_at_write <= KV_LOWER_LIMIT)
        env.error($sformatf("round %0d: only %0d KV bursts outstanding when KV_INFLIGHT became %0d",
                            round, count_at_write, KV_LOWER_LIMIT));
      if (issue_cycle < 0 || kv_issued_under_low == under_low_before)
        env.error($sformatf("round %0d: no KV burst issued under KV_INFLIGHT %0d", round,
                            KV_LOWER_LIMIT));
    end
    wait_idle();
    $display("KV_LOWER held_over=%0d peak_under_low=%0d", kv_held_over, kv_peak_under_low);
  endtask

  // ---------------------------------------------------------------------------
  // Compute array tests: dropped pages and the score page period
  // ---------------------------------------------------------------------------

  localparam int DROP_TAKE_MAX = 4;
  localparam int DROP_READ_MAX = 96;
  localparam int QK_PAGE_PERIOD = 256;

  // A dropped page is skipped by aw_qk in the cycle after it reaches it. The
  // page behind it is taken a few cycles later and read once its Q words are
  // loaded, which takes up to DROP_READ_MAX cycles for another context.
  longint drop_cycle = -1;
  bit     drop_take_open = 1'b0;
  bit     drop_read_open = 1'b0;
  int     drops_measured = 0;
  longint drop_take_worst = 0;
  longint drop_read_worst = 0;

  // A page is resident when, in the last cycle of the page before it, both
  // its K quarters are ready, it needs no Q reload and it is not skipped. It
  // must then start exactly one page period after the page before it.
  longint qk_start_prev = -1;
  bit     qk_next_resident = 1'b0;
  int     period_gaps = 0;
  int     period_off = 0;
  longint period_min = 0;
  longint period_max = 0;

  // Both monitors read aw_qk's internals, which a netlist does not have
`ifndef AW_TB_GLS
  always @(posedge clk) begin
    if (dut.u_attn.u_qk.skip) begin
      drop_cycle     <= tb_cycle;
      drop_take_open <= 1'b1;
      drop_read_open <= 1'b1;
    end else begin
      if (drop_take_open && dut.u_attn.u_qk.slot_pop) begin
        drop_take_open <= 1'b0;
        drops_measured <= drops_measured + 1;
        if (tb_cycle - drop_cycle > drop_take_worst) drop_take_worst <= tb_cycle - drop_cycle;
      end
      if (drop_read_open && dut.u_attn.u_qk.qk_buf_rd_en && dut.u_attn.u_qk.qk_buf_rd_addr == '0) begin
        drop_read_open <= 1'b0;
        if (tb_cycle - drop_cycle > drop_read_worst) drop_read_worst <= tb_cycle - drop_cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (dut.u_attn.u_qk.last_cycle) begin
      qk_next_resident <= dut.u_attn.u_qk.sched_slot_valid &&
          (&dut.u_attn.u_qk.kvbuf_k_ready[dut.u_attn.u_qk.sched_slot_id*2+:2]) &&
          !dut.u_attn.u_qk.reload && !dut.u_attn.u_qk.pop_drop;
    end
    if (dut.u_attn.u_qk.qk_buf_rd_en && dut.u_attn.u_qk.qk_buf_rd_addr == '0) begin
      if (qk_next_resident && qk_start_prev >= 0) begin
        automatic longint gap = tb_cycle - qk_start_prev;
        period_gaps <= period_gaps + 1;
        if (gap != QK_PAGE_PERIOD) period_off <= period_off + 1;
        if (period_gaps == 0 || gap < period_min) period_min <= gap;
        if (period_gaps == 0 || gap > period_max) period_max <= gap;
      end
      qk_start_prev    <= tb_cycle;
      qk_next_resident <= 1'b0;
    end
  end
`endif

  // An urgent job's failed append drops its tail page, with a bulk job's
  // pages queued behind it. The bulk job rings once the tail page holds its
  // slot.
  task automatic test_drop_start();
    aw_tb_job urgent = window_job(70, 1, 1'b1, "drop_tail");
    aw_tb_job bulk = window_job(3 * 64, 2, 1'b0, "behind_drop");
    int       row = VARIANT ? 128 : 256;
    // Late write responses keep the tail page waiting until the bulk pages
    // are in their buffers, so the page behind the drop is resident.
    tb_mem_cfg.set_random(200, 200, 0);
    tb_mem_cfg.b_delay_min = 1500;
    tb_mem_cfg.b_delay_max = 1500;
    tb_mem.wr_err[(env.page_addr(urgent.seq, 1)+row*5)>>6] = 1'b1;
    submit_one(urgent, 1'b1);
    while (urgent.first_kv_cycle < 0) begin
      repeat (20) @(posedge clk);
      env.drain_log();
    end
    repeat (100) @(posedge clk);
    submit_one(bulk);
    wait_idle();
    expect_fail_op(urgent, AW_OP_APPEND_WRITE);
    $display("DROP_START drops=%0d take=%0d read=%0d bounds %0d and %0d cycles", drops_measured,
             drop_take_worst, drop_read_worst, DROP_TAKE_MAX, DROP_READ_MAX);
    if (drops_measured == 0) env.error("no page was dropped");
    if (drop_take_worst > DROP_TAKE_MAX)
      env.error($sformatf("page behind a drop taken %0d cycles after it", drop_take_worst));
    if (drop_read_worst > DROP_READ_MAX)
      env.error($sformatf("page behind a drop read %0d cycles after it", drop_read_worst));
  endtask

  // A bulk job streams until an urgent job takes the arrays for two pages.
  // The bulk pages fetched meanwhile are resident when the arrays return.
  task automatic test_page_period();
    aw_tb_job bulk = window_job(16 * 64, 15, 1'b0, "period_bulk");
    aw_tb_job urgent = window_job(2 * 64, 1, 1'b0, "period_urgent");
    tb_mem_cfg.set_measure();
    submit_one(bulk);
    while (bulk.first_kv_cycle < 0) begin
      repeat (20) @(posedge clk);
      env.drain_log();
    end
    repeat (1500) @(posedge clk);
    submit_one(urgent, 1'b1);
    wait_idle();
    $display("QK_PAGE_PERIOD resident gaps=%0d min=%0d max=%0d off=%0d period %0d", period_gaps,
             period_min, period_max, period_off, QK_PAGE_PERIOD);
    if (period_gaps < 2) env.error($sformatf("only %0d resident page gaps measured", period_gaps));
    if (period_off != 0)
      env.error($sformatf(
                "%0d resident pages started off the %0d-cycle period", period_off, QK_PAGE_PERIOD));
  endtask

  // ---------------------------------------------------------------------------
  // Mask line reads at job start
  // ---------------------------------------------------------------------------

  function automatic void expect_start_read(aw_tb_job j);
    env.drain_log();
    env.check_start_read(j);
  endfunction

  // The model must predict the status and page count the job was built for
  function automatic void expect_outcome(aw_tb_job j, bit [1:0] status, int pages);
    if (!j.predicted) env.error($sformatf("%s was never predicted", j.name));
    else if (j.exp.status != status || j.exp.pages != pages)
      env.error($sformatf("%s: predicted status %0d pages %0d, built for status %0d pages %0d",
                          j.name, j.exp.status, j.exp.pages, status, pages));
  endfunction

  function automatic void mask_line_error(aw_tb_job j, int line);
    tb_mem.rd_err[(j.job.maskaddr[47:0]+64*line)>>6] = 1'b1;
  endfunction

  // Summary bits from first to last, each with one leaf bit below the query
  // page, or with an empty leaf word when empty is set
  function automatic void set_summary(aw_maskd m, int first, int last, bit empty = 1'b0);
    m.bitmap = 1'b1;
    for (int i = first; i <= last; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back(empty ? 64'h0 : 64'h1 << ((5 * i) % 64));
    end
  endfunction

  // Moves the job's mask descriptor to addr
  function automatic void place_mask(aw_tb_job j, bit [47:0] addr);
    j.job.maskaddr = 64'(addr);
    j.mask.store(tb_mem, addr);
  endfunction

  // Leaf lines in the start read that hold no needed leaf word
  task automatic test_mask_leaf_unneeded();
    aw_tb_job jobs[$];
    aw_tb_job j;
    aw_maskd  m;

    // qp 700 reads lines 0 to 2, and four summary bits need line 1 alone
    tb_mem_cfg.set_random(100, 400, 20);
    m = env.window_mask(1);
    set_summary(m, 0, 3);
    j = env.make_job(env.new_seq(702), 700 * 64 + 9, 1'b0, m, 1'b0, "unneeded_line_2");
    mask_line_error(j, 2);
    jobs.push_back(j);

    // qp 1,100 reads lines 0 to 3. Leaf words 2 to 17 sit in lines 1 to 3
    // but belong to summary bits 30 to 45, above the query page's group.
    m = env.window_mask(0);
    set_summary(m, 0, 1);
    set_summary(m, 30, 45);
    j = env.make_job(env.new_seq(1102), 1100 * 64 + 64, 1'b0, m, 1'b1, "unneeded_lines_2_3");
    mask_line_error(j, 2);
    mask_line_error(j, 3);
    jobs.push_back(j);

    // qp 600 with summary bits only above its group needs no leaf line
    m = env.window_mask(2);
    set_summary(m, 20, 21);
    j = env.make_job(env.new_seq(602), 600 * 64 + 1, 1'b1, m, 1'b0, "no_leaf_needed");
    mask_line_error(j, 1);
    mask_line_error(j, 2);
    jobs.push_back(j);

    foreach (jobs[i]) submit_one(jobs[i], i == 1);
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_OK, jobs[i].visited.size());
      expect_start_read(jobs[i]);
    end
  endtask

  // A needed leaf line of line 2 or later fails the job before its first page
  task automatic test_mask_leaf_needed();
    aw_tb_job jobs[$];
    aw_tb_job j;
    aw_maskd  m;

    tb_mem_cfg.set_random(100, 400, 20);

    // qp 1,500 reads lines 0 to 3, and 24 summary bits need all three leaf lines
    m = env.window_mask(2);
    set_summary(m, 0, 23);
    j = env.make_job(env.new_seq(1502), 1500 * 64 + 30, 1'b0, m, 1'b0, "needed_line_3");
    mask_line_error(j, 3);
    jobs.push_back(j);

    // qp 700 with ten summary bits needs line 2 for leaf words 8 and 9
    m = env.window_mask(1);
    set_summary(m, 0, 9);
    j = env.make_job(env.new_seq(702), 700 * 64 + 64, 1'b0, m, 1'b1, "needed_line_2");
    mask_line_error(j, 2);
    jobs.push_back(j);

    // The same in an append job, which must not write its token
    m = env.window_mask(1);
    set_summary(m, 0, 9);
    j = env.make_job(env.new_seq(602), 600 * 64 + 17, 1'b1, m, 1'b0, "needed_line_2_append");
    mask_line_error(j, 2);
    jobs.push_back(j);

    foreach (jobs[i]) submit_one(jobs[i], i == 1);
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_BUSERR, 0);
      expect_fail_op(jobs[i], AW_OP_LEAF_READ);
      expect_start_read(jobs[i]);
    end
  endtask

  // Start reads whose lines straddle a 4 KiB boundary. Every burst is checked
  // against the boundary by the memory model.
  task automatic test_mask_straddle();
    aw_tb_job    jobs[$];
    aw_tb_job    j;
    aw_maskd     m;
    bit   [47:0] region;

    tb_mem_cfg.set_random(100, 400, 20);

    // Lines 0 and 1 below the boundary, lines 2 and 3 above it
    m = env.window_mask(1);
    set_summary(m, 0, 23);
    j = env.make_job(env.new_seq(1502), 1500 * 64 + 3, 1'b0, m, 1'b0, "straddle_after_line_1");
    region = env.alloc(2 * 4096, 4096);
    place_mask(j, region + 4096 - 128);
    jobs.push_back(j);

    // Lines 0 to 3 below, lines 4 to 8 above, with leaf words up to line 4
    m = env.window_mask(0);
    for (int i = 0; i <= 62; i += 2) begin
      m.bitmap = 1'b1;
      m.summary[i] = 1'b1;
      m.leaves.push_back(i % 16 == 0 ? 64'h1 << (i % 64) : 64'h0);
    end
    j = env.make_job(env.new_seq(4002), 4000 * 64 + 50, 1'b0, m, 1'b1, "straddle_after_line_3");
    region = env.alloc(2 * 4096, 4096);
    place_mask(j, region + 4096 - 256);
    jobs.push_back(j);

    // All 33 lines of a full context, 16 below the boundary and 17 above,
    // with one leaf bit at page 16,383 behind 256 summary bits
    m = new();
    set_summary(m, 0, 255, 1'b1);
    m.leaves[255] = 64'h8000_0000_0000_0000;
    j = env.make_job(env.new_seq(16384), 1048576, 1'b0, m, 1'b0, "straddle_full_context");
    region = env.alloc(2 * 4096, 4096);
    place_mask(j, region + 4096 - 1024);
    if (j.visited.size() != 1 || j.visited[0] != 16383)
      env.error($sformatf("%s visits %p", j.name, j.visited));
    jobs.push_back(j);

    foreach (jobs[i]) submit_one(jobs[i], jobs[i].urgent);
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_OK, jobs[i].visited.size());
      expect_start_read(jobs[i]);
    end
  endtask

  // BITMAP clear at qp 512 and above: summary and leaf words are ignored,
  // and so are errors on every leaf line
  task automatic test_mask_bitmap_clear();
    aw_tb_job jobs[$];
    aw_tb_job j;
    aw_maskd  m;

    tb_mem_cfg.set_random(100, 400, 20);
    m = env.window_mask(2);
    m.n = 8'd2;
    m.d = 8'd64;
    m.g = 4'd1;
    m.globals[0] = 16'd5;
    for (int i = 0; i < 16; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back('1);
    end
    j = env.make_job(env.new_seq(902), 900 * 64 + 12, 1'b0, m, 1'b0, "bitmap_clear_qp_900");
    if (j.visited.size() != 6) env.error($sformatf("%s visits %p", j.name, j.visited));
    mask_line_error(j, 1);
    mask_line_error(j, 2);
    jobs.push_back(j);

    m = env.window_mask(0);
    for (int i = 0; i < 32; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back(64'h8000_0000_0000_0001);
    end
    j = env.make_job(env.new_seq(2002), 2000 * 64 + 64, 1'b1, m, 1'b1, "bitmap_clear_qp_2000");
    if (j.visited.size() != 1) env.error($sformatf("%s visits %p", j.name, j.visited));
    for (int line = 1; line <= 4; line++) mask_line_error(j, line);
    jobs.push_back(j);

    foreach (jobs[i]) submit_one(jobs[i], jobs[i].urgent);
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_OK, jobs[i].visited.size());
      expect_start_read(jobs[i]);
    end
  endtask

  // LEN 0 jobs on both rings beside a streaming job. Their mask lines fail
  // every read, so a read would also show in the record.
  task automatic test_mask_len_zero();
    aw_tb_job jobs[$];
    aw_tb_job j;
    aw_maskd  m;

    tb_mem_cfg.set_random(100, 400, 20);
    submit_one(window_job(4 * 64, 3, 1'b0, "streaming"));
    for (int n = 0; n < 2; n++) begin
      m = env.window_mask(4);
      set_summary(m, 0, 9);
      j = env.make_job(env.new_seq(4), 0, 1'b0, m, 1'(n), $sformatf("len_zero_%0d", n));
      for (int line = 0; line < 3; line++) mask_line_error(j, line);
      jobs.push_back(j);
    end
    foreach (jobs[i]) submit_one(jobs[i], jobs[i].urgent);
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_OK, 0);
      if (jobs[i].mask_line_read.size() != 0)
        env.error($sformatf("%s read %0d mask lines", jobs[i].name,
                            jobs[i].mask_line_read.size()));
    end
  endtask

  // Lines 0 to 1 + qp / 512 at qp 0, 511, 512, 8,191 and 16,383, with BITMAP
  // clear and set. With BITMAP set every summary bit up to the query page's
  // is set, so every leaf line is needed.
  task automatic test_mask_line_extent();
    int          qps [5] = '{0, 511, 512, 8191, 16383};
    aw_tb_seq    seqs[5];
    aw_tb_job    jobs[$];
    aw_tb_job    j;
    aw_maskd     m;
    tb_mem_cfg.set_random(100, 400, 20);
    foreach (qps[q]) seqs[q] = env.new_seq(qps[q] + 1);
    for (int bitmap = 0; bitmap < 2; bitmap++) begin
      foreach (qps[q]) begin
        m = env.window_mask(0);
        if (bitmap) begin
          set_summary(m, 0, qps[q] / 64, 1'b1);
          m.leaves[0] = 64'h1;
        end
        j = env.make_job(seqs[q], 64 * qps[q] + 1 + q, 1'b0, m, 1'(q % 2),
                         $sformatf("extent_qp_%0d_bitmap_%0d", qps[q], bitmap));
        jobs.push_back(j);
        submit_one(j, j.urgent);
      end
    end
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_OK, jobs[i].visited.size());
      expect_start_read(jobs[i]);
    end
  endtask

  // The start read at every 128-byte offset of a 4 KiB page, for qp 511,
  // 512, 8,191 and 16,383. The jobs visit no page, so each costs only its
  // control reads and result writes.
  task automatic test_mask_burst_split();
    int          qps [4] = '{511, 512, 8191, 16383};
    aw_tb_seq    seqs[4];
    aw_tb_job    jobs[$];
    aw_tb_job    j;
    bit   [47:0] region;
    tb_mem_cfg.set_random(100, 300, 10);
    foreach (qps[q]) seqs[q] = env.new_seq(qps[q] + 1);
    for (int offset = 0; offset < 32; offset++) begin
      foreach (qps[q]) begin
        j = env.make_job(seqs[q], 64 * qps[q] + 64, 1'b0, empty_mask(), 1'b0,
                         $sformatf("split_offset_%0d_qp_%0d", 128 * offset, qps[q]));
        region = env.alloc(3 * 4096, 4096);
        place_mask(j, region + 128 * offset);
        jobs.push_back(j);
        submit_one(j, (offset + q) % 3 == 0);
      end
    end
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_OK, 0);
      expect_start_read(jobs[i]);
    end
  endtask

  // A descriptor in the last 128 bytes of a 4 KiB page, whose next page
  // answers DECERR. Lines 2 to 32 lie in that page and are needed only for
  // nine or more set summary bits.
  task automatic test_mask_footprint_edge();
    aw_tb_seq    s = env.new_seq(16384);
    aw_tb_job    jobs[$];
    aw_tb_job    j;
    aw_maskd     m;
    bit   [47:0] region;
    bit   [ 1:0] status[3] = '{AW_ST_OK, AW_ST_OK, AW_ST_BUSERR};
    tb_mem_cfg.set_random(100, 400, 20);
    for (int n = 0; n < 3; n++) begin
      m = env.window_mask(0);
      if (n > 0) begin
        set_summary(m, n == 1 ? 248 : 247, 255, 1'b1);
        m.leaves[m.leaves.size()-1] = 64'h8000_0000_0000_0000;
      end
      j = env.make_job(s, 1048576, 1'b0, m, 1'b0,
                       n == 0 ? "edge_bitmap_clear" : n == 1 ? "edge_eight_leaves" : "edge_nine_leaves");
      region = env.alloc(2 * 4096, 4096);
      place_mask(j, region + 4096 - 128);
      for (int line = 0; line < 64; line++) begin
        tb_mem.rd_err[(region+4096)/64+line] = 1'b1;
        tb_decerr[(region+4096)/64+line] = 1'b1;
      end
      jobs.push_back(j);
    end
    foreach (jobs[i]) submit_one(jobs[i], i == 1);
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], status[i], status[i] == AW_ST_OK ? 1 : 0);
      expect_start_read(jobs[i]);
    end
    expect_fail_op(jobs[2], AW_OP_LEAF_READ);
  endtask

  // An append job whose line 2 fails is ok with BITMAP clear, and fails
  // before its first page when nine summary bits need line 2
  task automatic test_append_unneeded_leaf_error();
    aw_tb_job jobs[$];
    aw_tb_job j;
    aw_maskd  m;
    tb_mem_cfg.set_random(100, 400, 20);
    j = env.make_job(env.new_seq(626), 40000, 1'b1, env.window_mask(1), 1'b0,
                     "append_bitmap_clear_line_2_error");
    mask_line_error(j, 2);
    jobs.push_back(j);
    m = env.window_mask(1);
    set_summary(m, 0, 8);
    j = env.make_job(env.new_seq(626), 40000, 1'b1, m, 1'b0, "append_nine_leaves_line_2_error");
    mask_line_error(j, 2);
    jobs.push_back(j);
    foreach (jobs[i]) submit_one(jobs[i], i == 1);
    wait_idle();
    expect_outcome(jobs[0], AW_ST_OK, 2);
    if (!jobs[0].exp.append_written) env.error($sformatf("%s: append not predicted", jobs[0].name));
    expect_outcome(jobs[1], AW_ST_BUSERR, 0);
    expect_fail_op(jobs[1], AW_OP_LEAF_READ);
    foreach (jobs[i]) expect_start_read(jobs[i]);
  endtask

  // One-page append jobs at LEN 64, 32,768 and 1,048,576 in the measurement
  // mode, each against the budget of 520 + 1,500 cycles
  task automatic test_latency_append();
    int lens[3] = '{64, 32768, 1048576};
    tb_mem_cfg.set_measure();
    foreach (lens[i]) begin
      aw_tb_job j = env.make_job(env.new_seq(lens[i] / 64 + 1), lens[i], 1'b1, env.window_mask(0),
                                 1'b0, $sformatf("append_len_%0d", lens[i]));
      submit_one(j);
      wait_idle();
      check_budget("LATENCY", 1, j.record_cycle - j.doorbell_cycle, 520 + 1500);
    end
  endtask

  // Mask line errors whose data returns first or last. Each descriptor sits
  // 128 bytes below a 4 KiB boundary, so lines 0 and 1 and line 2 come in
  // bursts of their own, and one of the two is held 600 cycles.
  task automatic test_mask_error_order();
    string names [4] = '{"header_error", "bad_header_line_2_error", "line_2_error_before_fault",
                         "unneeded_line_2_error_fault"};
    bit    [1:0] status[4] = '{AW_ST_BUSERR, AW_ST_BADDESC, AW_ST_BUSERR, AW_ST_FAULT};
    int          ops   [4] = '{AW_OP_MASK_READ, AW_OP_MASK_CHECK, AW_OP_LEAF_READ, AW_OP_INVALID};
    tb_mem_cfg.set_random(100, 200, 10);
    for (int late = 0; late < 2; late++) begin
      aw_tb_job    jobs[$];
      for (int n = 0; n < 4; n++) begin
        aw_tb_seq    s = env.new_seq(602);
        aw_maskd     m = env.window_mask(1);
        aw_tb_job    j;
        bit   [47:0] region;
        set_summary(m, 0, n == 3 ? 3 : 9);
        if (n == 1) begin
          m.n = 8'd65;
          m.d = 8'd1;
        end
        if (n >= 2) s.invalid[0] = 1'b1;
        j = env.make_job(s, 600 * 64 + 5, 1'b0, m, 1'b0,
                         $sformatf("%s_%s", names[n], late ? "late" : "first"));
        region = env.alloc(2 * 4096, 4096);
        place_mask(j, region + 4096 - 128);
        mask_line_error(j, n == 0 ? 0 : 2);
        if (late) tb_line_delay[(region+4096)>>6] = 600;
        else begin
          tb_line_delay[(region+4096-128)>>6] = 600;
          tb_line_delay[(region+4096-64)>>6] = 600;
        end
        jobs.push_back(j);
      end
      foreach (jobs[i]) submit_one(jobs[i], i % 2 == 1);
      wait_idle();
      foreach (jobs[i]) begin
        expect_outcome(jobs[i], status[i], 0);
        expect_fail_op(jobs[i], ops[i]);
        expect_start_read(jobs[i]);
      end
    end
  endtask

  // A header that fails its check while a later-ranked read fails first.
  // The header lines are held 1,500 cycles, so the Q or append source error
  // is recorded and the job aborted before its header outcome is known.
  task automatic test_mask_header_after_abort();
    string       names [5] = '{"tree_bad_t_q_error", "bad_n_q_error", "bad_n_append_error",
                               "tree_line1_error_q_error", "good_header_q_error"};
    bit    [1:0] status[5] = '{AW_ST_BADDESC, AW_ST_BADDESC, AW_ST_BADDESC, AW_ST_BUSERR,
                               AW_ST_BUSERR};
    int          ops   [5] = '{AW_OP_MASK_CHECK, AW_OP_MASK_CHECK, AW_OP_MASK_CHECK,
                               AW_OP_MASK_READ, AW_OP_Q_READ};
    aw_tb_job    jobs  [$];
    tb_mem_cfg.set_random(100, 200, 0);
    for (int n = 0; n < 5; n++) begin
      aw_tb_job  j;
      aw_maskd   m = env.window_mask(1);
      bit [47:0] line0;
      if (n == 0 || n == 3) begin
        j = tree_job_new(100, n == 0 ? 0 : 4, 1'b0, m, TREE_MAP_WORDS, names[n]);
      end else begin
        if (n != 4) begin
          m.n = 8'd65;
          m.d = 8'd1;
        end
        j = env.make_job(env.new_seq(4), 100, n == 2, m, 1'b0, names[n]);
      end
      line0 = j.job.maskaddr[47:0];
      if (n == 2) tb_mem.rd_err[j.job.apaddr[47:0]>>6] = 1'b1;
      else tb_mem.rd_err[(j.job.qaddr[47:0]+4096-64)>>6] = 1'b1;
      if (n == 3) tb_mem.rd_err[(line0>>6)+1] = 1'b1;
      tb_line_delay[line0>>6] = 1500;
      tb_line_delay[(line0>>6)+1] = 1500;
      jobs.push_back(j);
    end
    foreach (jobs[i]) submit_one(jobs[i], i % 2 == 1);
    wait_idle();
    tb_line_delay.delete();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], status[i], 0);
      expect_fail_op(jobs[i], ops[i]);
      expect_start_read(jobs[i]);
    end
  endtask

  // One page far from the query page's block-table line: GLOBAL[0] = 0 at
  // LEN 1,048,576, in the measurement mode
  task automatic test_latency_far_page();
    int unsigned globals[$] = '{0};
    aw_tb_job    j = env.make_job(env.new_seq(16384), 1048576, 1'b0, env.global_mask(globals),
                                  1'b0, "far_page");
    tb_mem_cfg.set_measure();
    submit_one(j);
    wait_idle();
    check_budget("LATENCY", 1, j.record_cycle - j.doorbell_cycle, 520 + 1500);
  endtask

  // The only bitmap page of each job lies in the last needed leaf line and
  // in a lower block-table line than the query page, so neither is known
  // before the mask reads end. Every summary bit up to the query page's is
  // set. Measurement mode, MASKADDR at offsets 0 and 3,968 of a 4 KiB page,
  // with and without append, or only with append for urgent jobs.
  task automatic late_leaf_jobs(bit urgent);
    int queries[2] = '{16000, 16383};
    int offsets[2] = '{0, 3968};
    tb_mem_cfg.set_measure();
    foreach (queries[q])
      for (int append = urgent; append < 2; append++)
        foreach (offsets[o]) begin
          int          qp = queries[q];
          int          rank = qp / 64 - 1;
          int          page = 64 * rank + 5;
          aw_maskd     m = env.window_mask(0);
          aw_tb_job    j;
          bit   [47:0] region = env.alloc(2 * 4096, 4096);
          string       name = $sformatf("late_leaf_qp%0d_page%0d_append%0d_offset%0d_urgent%0d", qp,
                                        page, append, offsets[o], urgent);
          set_summary(m, 0, qp / 64, 1'b1);
          m.leaves[rank] = 64'h1 << 5;
          j = env.make_job(env.new_seq(qp + 2), 64 * qp + 1 + q * 40, 1'(append), m, urgent, name);
          place_mask(j, region + 48'(offsets[o]));
          submit_one(j, urgent);
          wait_idle();
          expect_outcome(j, AW_ST_OK, 2);
          expect_start_read(j);
          check_budget($sformatf("LATENCY_LATE_LEAF qp=%0d page=%0d append=%0d offset=%0d urgent=%0d",
                                 qp, page, append, offsets[o], urgent), 2,
                       j.record_cycle - j.doorbell_cycle, 520 * 2 + 1500);
        end
  endtask

  task automatic test_latency_late_leaf();
    late_leaf_jobs(1'b0);
  endtask

  task automatic test_latency_late_leaf_urgent();
    late_leaf_jobs(1'b1);
  endtask

  // The second half of urgent_slot_sweep_append with the urgent one-page
  // append job at LEN 1,048,552, whose mask extent holds 31 lines after the
  // first burst, with MASKADDR at offsets 0 and 3,968 of a 4 KiB page
  task automatic test_urgent_append_long();
    int     mask_offsets[2] = '{0, 3968};
    int     offsets[$] = '{-150, -120, -90, -60, -30, 0, 30, 60, 90, 120, 150};
    longint worst = 0;
    tb_mem_cfg.set_measure();
    foreach (mask_offsets[o])
      foreach (offsets[n]) begin
        aw_tb_job    stream = window_job(4 * 64, 3, 1'b0, $sformatf("long_stream_%0d_%0d", o, n));
        aw_tb_job    zeros[$];
        aw_tb_job    urgent = window_job(1048552, 0, 1'b1, $sformatf("long_urgent_append_%0d_%0d",
                                                                     o, n));
        bit   [47:0] region = env.alloc(2 * 4096, 4096);
        longint      start;
        place_mask(urgent, region + 48'(mask_offsets[o]));
        for (int i = 0; i < 2; i++)
          zeros.push_back(env.make_job(env.new_seq(2), 64, 1'b0, empty_mask(), 1'b0,
                                       $sformatf("long_zero_%0d_%0d_%0d", o, n, i)));
        submit_one(stream);
        wait_first_kv(stream);
        if (offsets[n] < 0) begin
          submit_one(urgent, 1'b1);
          repeat (-offsets[n]) @(posedge clk);
          submit(zeros, 1'b0);
        end else begin
          submit(zeros, 1'b0);
          repeat (offsets[n]) @(posedge clk);
          submit_one(urgent, 1'b1);
        end
        wait_first_kv(urgent);
        wait_idle();
        start = urgent.first_kv_cycle - urgent.doorbell_cycle;
        $display("URGENT_START long append mask_offset=%0d offset=%0d cycles=%0d budget=1000",
                 mask_offsets[o], offsets[n], start);
        if (start > worst) worst = start;
        if (start > 1000)
          env.error($sformatf("urgent append start of %0d cycles at mask offset %0d, offset %0d",
                              start, mask_offsets[o], offsets[n]));
      end
    $display("URGENT_START long append worst=%0d budget=1000", worst);
  endtask

  // Unneeded mask lines of two full-context jobs over the result area and
  // the append slot of a third job that runs beside them
  task automatic test_mask_overlap_write();
    aw_tb_seq    s = env.new_seq(16384);
    aw_tb_job    writer;
    aw_tb_job    over_results;
    aw_tb_job    over_slot;
    aw_tb_job    batch[$];
    bit   [47:0] slot;
    tb_mem_cfg.set_random(100, 400, 20);
    // Slot 11, so the mask two lines below it is not 1 KiB aligned in either
    // layout, where the memory model would take its 16-beat first burst for
    // a KV burst
    writer = env.make_job(env.new_seq(4), 3 * 64 + 12, 1'b1, env.window_mask(0), 1'b0,
                          "overlap_writer");
    over_results = env.make_job(s, 1048576, 1'b0, env.window_mask(0), 1'b0, "over_results");
    place_mask(over_results, writer.job.outaddr[47:0] - 128);
    over_slot = env.make_job(s, 1048576, 1'b0, env.window_mask(0), 1'b0, "over_append_slot");
    slot = env.page_addr(writer.seq, 3) + (VARIANT ? 128 : 256) * 11;
    place_mask(over_slot, slot - 128);

    for (int line = 0; line < 33; line++) tb_control_line[(slot-128)/64+line] = 1'b1;

    batch = '{over_results, over_slot, writer};
    submit(batch, 1'b0);
    wait_idle();
    foreach (batch[i]) expect_outcome(batch[i], AW_ST_OK, 1);
    expect_start_read(over_results);
    if (!writer.exp.append_written) env.error("overlap_writer: append not predicted");
  endtask

  // ---------------------------------------------------------------------------
  // Subnormal K and V scales (-I8)
  // ---------------------------------------------------------------------------

  // Each job visits its query page, so the test alone fills the zero,
  // subnormal and normal bins of both scale points.
  task automatic test_i8_subnormal_scales();
    aw_tb_job    jobs[$];
    aw_tb_job    j;
    aw_tb_job    reader;
    int unsigned nonzero = 0;
    if (!VARIANT) begin
      env.error("i8_subnormal_scales runs only in -I8");
      return;
    end
    tb_mem_cfg.set_random(100, 400, 20);

    // Subnormal K scale on the query page
    j = window_job(100, 1, 1'b0, "kscale_subnormal");
    tb_mem.write32(j.seq.scaddr + 8 * (1 * env.cfg.kv_heads + j.seq.head), 32'h0000_0001);
    jobs.push_back(j);

    // Subnormal V scales on the query page and the page below it
    j = window_job(130, 2, 1'b0, "vscale_subnormal");
    tb_mem.write32(j.seq.scaddr + 8 * (2 * env.cfg.kv_heads + j.seq.head) + 4, 32'h007F_FFFF);
    tb_mem.write32(j.seq.scaddr + 8 * (1 * env.cfg.kv_heads + j.seq.head) + 4, 32'h0040_0000);
    jobs.push_back(j);

    // Zero K and V scales on the query page
    j = window_job(192, 1, 1'b0, "scales_zero");
    set_scales(j, 2, 0.0, 0.0);
    jobs.push_back(j);
    foreach (jobs[i]) submit_one(jobs[i]);
    wait_idle();

    // An append into a page with subnormal K and V scales saturates every
    // nonzero element, then a dependent job reads the token back
    j = window_job(70, 1, 1'b1, "append_subnormal_scales");
    tb_mem.write32(j.seq.scaddr + 8 * (1 * env.cfg.kv_heads + j.seq.head), 32'h0000_0100);
    tb_mem.write32(j.seq.scaddr + 8 * (1 * env.cfg.kv_heads + j.seq.head) + 4, 32'h0001_2345);
    for (int d = 0; d < 256; d++) begin
      bit [15:0] element = tb_mem.read16(j.job.apaddr[47:0] + 2 * d);
      if (element[14:7] != 0) nonzero++;
    end
    reader = env.make_job(j.seq, 70, 1'b0, env.window_mask(1), 1'b0, "read_subnormal_append");
    submit_one(j);
    submit_one(reader);
    wait_idle();
    if (j.exp.saturations != nonzero || nonzero == 0)
      env.error($sformatf("%s: %0d saturations predicted for %0d nonzero elements", j.name,
                          j.exp.saturations, nonzero));
    if (!j.exp.append_written) env.error($sformatf("%s: append not predicted", j.name));
  endtask

  // ---------------------------------------------------------------------------
  // Jobs outside the FP32 range
  // ---------------------------------------------------------------------------

  localparam bit [15:0] BF16_MAX = 16'h7F7F;
  localparam bit [31:0] FP32_MAX = 32'h7F7F_FFFF;
  localparam bit [31:0] FP32_POS_INF = 32'h7F80_0000;
  localparam bit [31:0] FP32_NAN = 32'h7FC0_0000;

  function automatic void q_element(aw_tb_job j, int row, int dim, bit [15:0] value);
    tb_mem.write16(j.job.qaddr[47:0] + 256 * row + 2 * dim, value);
  endfunction

  // One BF16 element of K (half 0) or V (half 1) of a token, -B16 only
  function automatic void kv_element(aw_tb_job j, int page, int half, int token, int dim,
                                     bit [15:0] value);
    bit [47:0] base = env.page_addr(j.seq, page) + half * env.page_bytes() / 2;
    tb_mem.write16(base + 256 * token + 2 * dim, value);
  endfunction

  function automatic void scale_bits(aw_tb_job j, int page, bit [31:0] kscale,
                                     bit [31:0] vscale);
    bit [47:0] entry = j.seq.scaddr + 8 * (page * env.cfg.kv_heads + j.seq.head);
    tb_mem.write32(entry, kscale);
    tb_mem.write32(entry + 4, vscale);
  endfunction

  // Four pages whose valid tokens overflow scores, sums and accumulators in
  // several ways. The query page is left ordinary.
  function automatic aw_tb_job overflow_data_job();
    aw_tb_job j = window_job(4 * 64 - 9, 3, 1'b0, "overflow_data");
    j.results_undefined = 1'b1;

    // Q: products past the range, infinities, a NaN, and sums past the range
    for (int d = 0; d < 128; d++) begin
      q_element(j, 0, d, 16'h7F00);
      q_element(j, 4, d, 16'h7E80);
    end
    q_element(j, 1, 3, BF16_POS_INF);
    q_element(j, 2, 77, BF16_NEG_INF);
    q_element(j, 3, 0, BF16_NAN);

    if (VARIANT) begin
      scale_bits(j, 0, FP32_MAX, to_fp32(0.005));
      scale_bits(j, 1, to_fp32(0.005), FP32_MAX);
      scale_bits(j, 2, FP32_POS_INF, FP32_NAN);
    end else begin
      bit [511:0] line;
      bit [ 47:0] v_half = env.page_addr(j.seq, 1) + env.page_bytes() / 2;
      for (int t = 0; t < 8; t++) kv_element(j, 0, 0, t, 0, BF16_MAX);
      for (int e = 0; e < 32; e++) line[16*e+:16] = BF16_MAX;
      for (int offset = 0; offset < env.page_bytes() / 2; offset += 64)
        tb_mem.write_line(v_half + offset, line, '1);
      kv_element(j, 1, 1, 10, 5, BF16_POS_INF);
      kv_element(j, 1, 1, 20, 6, BF16_NAN);
      kv_element(j, 2, 0, 5, 10, BF16_POS_INF);
      kv_element(j, 2, 0, 6, 11, 16'hFFC1);
    end
    return j;
  endfunction

  // A finite softmax scale whose score constant overflows
  function automatic aw_tb_job overflow_scale_job();
    aw_tb_job j = window_job(2 * 64 - 20, 1, 1'b0, "overflow_scale");
    j.results_undefined = 1'b1;
    j.job.scale = FP32_MAX;
    return j;
  endfunction

  // The FP64 prediction must itself leave the FP32 range, or the job would
  // not be one whose results may go uncompared. The block's own Inf and NaN
  // counts are printed for the log.
  function automatic void expect_out_of_range(aw_tb_job j);
    int wild_lse = 0;
    int wild_results = 0;
    int wild_lse_out = 0;
    if (!j.predicted) return;
    foreach (j.exp.lse[r])
      if (fp_is_nan(j.exp.lse[r]) || j.exp.lse[r] > 3.4028235e38 || j.exp.lse[r] < -3.4028235e38)
        wild_lse++;
    if (wild_lse == 0)
      env.error($sformatf("%s: every FP64 log-sum-exp lies inside the FP32 range", j.name));
    for (int r = 0; r < 16; r++) begin
      for (int d = 0; d < 128; d++) begin
        bit [15:0] element = tb_mem.read16(j.job.outaddr[47:0] + 256 * r + 2 * d);
        if (element[14:7] == 8'hFF) wild_results++;
      end
      if (tb_mem.read32(j.job.outaddr[47:0] + 4096 + 4 * r) ==? 32'b?_11111111_???????????????????????)
        wild_lse_out++;
    end
    $display("OVERFLOW %s: %0d FP64 log-sum-exps outside the FP32 range, block wrote %0d of 2048 results and %0d of 16 log-sum-exps as Inf or NaN",
             j.name, wild_lse, wild_results, wild_lse_out);
  endfunction

  // Issues no urgent doorbell until the job has a KV read out
  task automatic wait_first_kv(aw_tb_job j);
    while (j.first_kv_cycle < 0 && !j.done) begin
      repeat (10) @(posedge clk);
      env.drain_log();
    end
    if (j.first_kv_cycle < 0) env.error($sformatf("%s finished without a KV read", j.name));
  endtask

  // The results of the two overflowing jobs are undefined and are not
  // compared. Their records, result writes and every other job are.
  task automatic test_fp32_overflow();
    aw_tb_job overflow_data;
    aw_tb_job overflow_scale;
    aw_tb_job urgent;
    aw_tb_job batch[$];
    tb_mem_cfg.set_random(100, 400, 20);

    // Overflowing bulk job between two ordinary ones, and an urgent job
    overflow_data = overflow_data_job();
    batch = '{window_job(3 * 64 - 5, 2, 1'b0, "before_data"), overflow_data,
              window_job(2 * 64 - 30, 1, 1'b0, "after_data")};
    submit(batch, 1'b0);
    wait_first_kv(overflow_data);
    urgent = window_job(2 * 64 - 7, 1, 1'b0, "urgent_beside_data");
    submit_one(urgent, 1'b1);
    wait_idle();
    expect_outcome(overflow_data, AW_ST_OK, 4);
    expect_out_of_range(overflow_data);

    // Overflowing urgent job into three streaming bulk jobs
    batch = '{window_job(3 * 64, 2, 1'b0, "bulk_0"), window_job(2 * 64 - 1, 1, 1'b0, "bulk_1"),
              window_job(3 * 64 - 40, 2, 1'b0, "bulk_2")};
    submit(batch, 1'b0);
    wait_first_kv(batch[0]);
    overflow_scale = overflow_scale_job();
    submit_one(overflow_scale, 1'b1);
    wait_idle();
    expect_outcome(overflow_scale, AW_ST_OK, 2);
    expect_out_of_range(overflow_scale);

    // Four ordinary jobs on the contexts, buffers and arrays used above
    batch = '{window_job(2 * 64 - 3, 1, 1'b0, "reuse_0"), window_job(64, 0, 1'b0, "reuse_1"),
              window_job(2 * 64 - 50, 1, 1'b0, "reuse_2")};
    submit(batch, 1'b0);
    submit_one(window_job(2 * 64 - 11, 1, 1'b0, "reuse_urgent"), 1'b1);
    wait_idle();

    if (env.undefined_skipped != 2)
      env.error($sformatf("results of %0d jobs left uncompared, 2 expected",
                          env.undefined_skipped));
  endtask

  // ---------------------------------------------------------------------------
  // Records handled by the test itself
  // ---------------------------------------------------------------------------

  // Cycle of the last record address handshake on the master port
  longint record_aw_cycle = -1;
  always @(posedge clk)
    if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= env.cring_base &&
        m_axi_awaddr < env.cring_base + (16 << env.cring_log2))
      record_aw_cycle <= tb_cycle;

  function automatic bit [47:0] record_addr(bit [15:0] index);
    return env.cring_base + 16 * (index % (1 << env.cring_log2));
  endfunction

  // Waits for CRING_PROD to pass index, with the completion service off
  task automatic wait_record(bit [15:0] index);
    bit [31:0] data;
    do begin
      repeat (20) @(posedge clk);
      u_axil.read32(AW_REG_CRING_PROD, data);
      env.drain_log();
    end while (data[15:0] == index);
  endtask

  // Retires the next record and hands its entry back. A record whose write
  // failed is not in memory, so the bytes the block tried to write are put
  // there first and checked like any other record.
  task automatic retire_next(bit expect_fail = 1'b0);
    bit [47:0] addr = record_addr(env.cring_cons);
    env.drain_log();
    if (!env.record_resp.exists(addr)) begin
      env.error($sformatf("record %0d at %h: no write seen", env.cring_cons, addr));
      return;
    end
    if ((env.record_resp[addr] != 2'b00) != expect_fail)
      env.error($sformatf("record %0d at %h: write response %0d", env.cring_cons, addr,
                          env.record_resp[addr]));
    if (expect_fail) begin
      bit [511:0] line = '0;
      line[8*addr[5:0]+:128] = env.record_attempt[addr];
      tb_mem.write_line({addr[47:6], 6'h00}, line, 64'hFFFF << addr[5:0]);
    end
    env.record_resp.delete(addr);
    env.retire(env.cring_cons);
    env.cring_cons++;
    u_axil.write32(AW_REG_CRING_CONS, env.cring_cons);
  endtask

  // One job from doorbell to retired record, its record write failing when
  // asked to
  task automatic run_manual(aw_tb_job j, bit record_fails = 1'b0);
    bit [15:0] index = env.cring_cons;
    bit [47:0] line = record_addr(index) >> 6;
    if (record_fails) tb_mem.wr_err[line] = 1'b1;
    submit_one(j);
    wait_record(index);
    tb_mem.wr_err.delete(line);
    retire_next(record_fails);
  endtask

  // ---------------------------------------------------------------------------
  // Record write errors
  // ---------------------------------------------------------------------------

  task automatic test_record_write_error();
    aw_tb_job  batch[$];
    aw_tb_seq  s;
    bit [15:0] first_index;
    service_on = 1'b0;
    wait (service_idle);
    u_axil.write32(AW_REG_INT_ENABLE, 32'h4);

    // A good record sets DONE only, which is not enabled
    run_manual(window_job(64, 0, 1'b0, "before_record_error"));
    expect_reg(AW_REG_INT_STATUS, 32'h1, "INT_STATUS after a good record");
    expect_reg(AW_REG_ERR_STATUS, 32'h0, "ERR_STATUS after a good record");
    if (irq !== 1'b0) env.error("irq high with only DONE set and enabled RECERR");

    // First failed record: RECERR in both registers, INDEX, irq, ring moves
    first_index = env.cring_cons;
    run_manual(window_job(100, 1, 1'b0, "record_error_ok_job"), 1'b1);
    expect_reg(AW_REG_CRING_PROD, 32'(env.cring_cons), "CRING_PROD after a failed record");
    expect_reg(AW_REG_INT_STATUS, 32'h5, "INT_STATUS after a failed record");
    expect_reg(AW_REG_ERR_STATUS, {first_index, 16'h0001}, "ERR_STATUS after a failed record");
    if (irq !== 1'b1) env.error("irq low with RECERR set and enabled");

    // Second failure keeps the first INDEX; this job also fails by itself
    s = env.new_seq(4);
    s.invalid[1] = 1'b1;
    run_manual(env.make_job(s, 130, 1'b0, env.window_mask(2), 1'b0, "record_error_fault_job"),
               1'b1);
    expect_reg(AW_REG_INT_STATUS, 32'h7, "INT_STATUS after a failed record of a failed job");
    expect_reg(AW_REG_ERR_STATUS, {first_index, 16'h0001}, "ERR_STATUS keeps the first INDEX");

    // W1C: a zero write keeps both, a one clears RECERR with its INDEX
    u_axil.write32(AW_REG_ERR_STATUS, 32'h0);
    expect_reg(AW_REG_ERR_STATUS, {first_index, 16'h0001}, "ERR_STATUS after writing 0");
    u_axil.write32(AW_REG_ERR_STATUS, 32'h1);
    expect_reg(AW_REG_ERR_STATUS, 32'h0, "ERR_STATUS after clearing RECERR");
    if (irq !== 1'b1) env.error("irq dropped although INT_STATUS.RECERR is still set");
    u_axil.write32(AW_REG_INT_STATUS, 32'h4);
    expect_reg(AW_REG_INT_STATUS, 32'h3, "INT_STATUS after clearing RECERR");
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) env.error("irq high after RECERR was cleared");

    // A later failure records its own index; with the enable off irq stays low
    u_axil.write32(AW_REG_INT_ENABLE, 32'h0);
    run_manual(window_job(30, 0, 1'b1, "record_error_append_job"), 1'b1);
    expect_reg(AW_REG_ERR_STATUS, {env.cring_cons - 16'd1, 16'h0001},
               "ERR_STATUS INDEX of a failure after clearing");
    if (irq !== 1'b0) env.error("irq high with every enable clear");
    u_axil.write32(AW_REG_INT_ENABLE, 32'h7);
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) env.error("irq low after enabling a set RECERR");
    u_axil.write32(AW_REG_INT_STATUS, 32'h7);
    u_axil.write32(AW_REG_ERR_STATUS, 32'h1);

    // Later jobs complete normally
    service_on = 1'b1;
    for (int i = 0; i < 4; i++)
      batch.push_back(window_job($urandom_range(1, 3 * 64), $urandom_range(0, 2), i == 0,
                                 $sformatf("after_record_error_%0d", i)));
    submit(batch, 1'b0);
    wait_idle();
    expect_reg(AW_REG_ERR_STATUS, 32'h0, "ERR_STATUS after good records");
  endtask

  // ---------------------------------------------------------------------------
  // Full completion ring
  // ---------------------------------------------------------------------------

  // Every write to the completion ring is checked against the consumer index
  // that the block holds, taken from CRING_CONS writes on the AXI4-Lite port.
  // A record takes the index seen at the first of its address and data
  // handshakes. A CRING_CONS write accepted at that same edge does not count,
  // because the block cannot have seen it yet.
  localparam int RING_GUARD_BYTES = 4096;

  typedef struct {
    bit [47:0] addr;
    int        beats;
    longint    cycle;
    bit [15:0] cons;
  } ring_aw_t;

  typedef struct {
    bit [63:0] strb;
    longint    cycle;
    bit [15:0] cons;
  } ring_w_t;

  bit              ring_watch;
  int              ring_writes;
  bit       [15:0] ring_cons_seen;
  ring_aw_t        ring_aw       [$];
  ring_w_t         ring_w        [$];
  int              ring_beats_taken;
  bit              lite_aw_seen;
  bit              lite_w_seen;
  bit       [11:0] lite_addr;
  bit       [31:0] lite_data;
  bit       [ 3:0] lite_strb;

  function automatic void check_ring_write(ring_aw_t aw, ring_w_t w);
    bit [47:0] line = {aw.addr[47:6], 6'h00};
    int        entries = 1 << env.cring_log2;
    bit [15:0] index = 16'(ring_writes);
    bit [15:0] cons = aw.cycle <= w.cycle ? aw.cons : w.cons;
    bit [47:0] first = line;
    int        entry;
    if (line + 64 * aw.beats <= env.cring_base || line >= env.cring_base + RING_GUARD_BYTES) return;
    for (int byte_index = 63; byte_index >= 0; byte_index--)
      if (w.strb[byte_index]) first = line + byte_index;
    if (aw.beats != 1 || first[3:0] != 0 || w.strb != 64'hFFFF << first[5:0] ||
        first < env.cring_base || first >= env.cring_base + 16 * entries) begin
      env.error($sformatf(
                "write of %0d beats at %h, strobes %h (cycle %0d), touches the completion ring outside its %0d entries",
                aw.beats,
                aw.addr,
                w.strb,
                aw.cycle,
                entries
                ));
      return;
    end
    entry = (first - env.cring_base) / 16;
    if (entry != index % entries)
      env.error($sformatf("record %0d written to entry %0d, expected entry %0d", index, entry,
                          index % entries));
    if (16'(index - cons) >= entries)
      env.error($sformatf(
                "record %0d written at cycle %0d into entry %0d, which holds unconsumed record %0d (CRING_CONS %0d)",
                index,
                aw.cycle < w.cycle ? aw.cycle : w.cycle,
                entry,
                index - 16'(entries),
                cons
                ));
    ring_writes++;
  endfunction

  // Write data follows the order of the write addresses
  function automatic void match_ring_writes();
    while (ring_aw.size() != 0 && ring_w.size() != 0) begin
      ring_w_t w = ring_w.pop_front();
      if (ring_beats_taken == 0) check_ring_write(ring_aw[0], w);
      ring_beats_taken++;
      if (ring_beats_taken == ring_aw[0].beats) begin
        void'(ring_aw.pop_front());
        ring_beats_taken = 0;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_cons_seen   = '0;
      ring_beats_taken = 0;
      lite_aw_seen     = 1'b0;
      lite_w_seen      = 1'b0;
      ring_aw.delete();
      ring_w.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready)
        ring_aw.push_back('{m_axi_awaddr, m_axi_awlen + 1, tb_cycle, ring_cons_seen});
      if (m_axi_wvalid && m_axi_wready) ring_w.push_back('{m_axi_wstrb, tb_cycle, ring_cons_seen});
      if (ring_watch) match_ring_writes();
      else begin
        ring_aw.delete();
        ring_w.delete();
      end

      // CRING_CONS as written on the register port
      if (s_axil_awvalid && s_axil_awready) begin
        lite_aw_seen = 1'b1;
        lite_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        lite_w_seen = 1'b1;
        lite_data = s_axil_wdata;
        lite_strb = s_axil_wstrb;
      end
      if (lite_aw_seen && lite_w_seen) begin
        if ({lite_addr[11:2], 2'b00} == AW_REG_CRING_CONS) begin
          if (lite_strb[0]) ring_cons_seen[7:0] = lite_data[7:0];
          if (lite_strb[1]) ring_cons_seen[15:8] = lite_data[15:8];
        end
        lite_aw_seen = 1'b0;
        lite_w_seen  = 1'b0;
      end
    end
  end

  // Polls CRING_PROD until it passes index, and never lets it run more than
  // the ring's size ahead of the entries handed back
  task automatic wait_ring_past(bit [15:0] index);
    int        entries = 1 << env.cring_log2;
    bit [31:0] data;
    do begin
      repeat (20) @(posedge clk);
      u_axil.read32(AW_REG_CRING_PROD, data);
      env.drain_log();
      if (16'(data[15:0] - env.cring_cons) > entries)
        env.error($sformatf("CRING_PROD %0d is more than %0d entries ahead of CRING_CONS %0d",
                            data[15:0], entries, env.cring_cons));
    end while (16'(data[15:0] - env.cring_cons) <= 16'(index - env.cring_cons));
  endtask

  task automatic test_cring_full();
    localparam int JOBS = 5;
    localparam int HOLD_CYCLES = 20000;
    int        entries = 1 << env.cring_log2;
    aw_tb_job  batch[$];
    bit [31:0] data;
    longint    start;
    service_on = 1'b0;
    wait (service_idle);
    ring_watch = 1'b1;

    for (int n = 0; n < JOBS; n++)
      batch.push_back(window_job($urandom_range(1, 128), $urandom_range(0, 1), 1'b0,
                                 $sformatf("cring_full_%0d", n)));
    submit(batch, 1'b0);

    // Ring fills
    wait_ring_past(16'(entries - 1));
    expect_reg(AW_REG_INT_STATUS, 32'h1, "INT_STATUS with the completion ring full");
    if (irq !== 1'b1) env.error("irq low with DONE set and enabled");

    // Held full
    start = tb_cycle;
    while (tb_cycle - start < HOLD_CYCLES) begin
      repeat (500) @(posedge clk);
      u_axil.read32(AW_REG_CRING_PROD, data);
      env.drain_log();
      env.cov.sample_cring(data[15:0] == entries);
      if (data[15:0] != entries)
        env.error($sformatf("CRING_PROD %0d with the ring full and CRING_CONS 0, expected %0d",
                            data[15:0], entries));
    end
    if (ring_writes != entries)
      env.error($sformatf("%0d record writes with the ring full, expected %0d", ring_writes,
                          entries));
    expect_reg(AW_REG_CNT_COMPLETED, entries, "CNT_COMPLETED with the ring full");
    expect_reg(AW_REG_CRING_PROD, entries, "CRING_PROD at the end of the hold");
    u_axil.write32(AW_REG_INT_STATUS, 32'h1);
    expect_reg(AW_REG_INT_STATUS, 32'h0, "INT_STATUS cleared with the ring full");

    // Entries handed back one at a time
    for (int n = 0; n < JOBS; n++) begin
      wait_ring_past(16'(n));
      retire_next();
    end
    expect_reg(AW_REG_CRING_PROD, JOBS, "CRING_PROD after every entry was handed back");
    expect_reg(AW_REG_INT_STATUS, 32'h1, "INT_STATUS after the later records");
    if (ring_writes != JOBS)
      env.error($sformatf("%0d record writes for %0d jobs", ring_writes, JOBS));
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [11:0] offset;
    bit [31:0] reset;
    bit [31:0] mask;
    int        kind;
  } aw_reg_t;

  localparam int REG_RO = 0;
  localparam int REG_RW = 1;
  localparam int REG_W1C = 2;
  localparam int REG_RANGE = 3;

  function automatic void register_map(output aw_reg_t map[$]);
    map = '{
        '{AW_REG_ID, AW_ID_RST, 32'h0, REG_RO},
        '{AW_REG_VERSION, VERSION_VALUE, 32'h0, REG_RO},
        '{AW_REG_CTRL, AW_CTRL_RST, 32'h1, REG_RW},
        '{AW_REG_STATUS, 32'h0, 32'h0, REG_RO},
        '{AW_REG_INT_STATUS, 32'h0, 32'h7, REG_W1C},
        '{AW_REG_INT_ENABLE, AW_INT_ENABLE_RST, 32'h7, REG_RW},
        '{AW_REG_ERR_STATUS, 32'h0, 32'hFFFF_0001, REG_W1C},
        '{AW_REG_KV_BASE_LO, 32'h0, 32'hFFFF_8000, REG_RW},
        '{AW_REG_KV_BASE_HI, 32'h0, 32'h0000_FFFF, REG_RW},
        '{AW_REG_KV_HEADS, AW_KV_HEADS_RST, 32'h1FF, REG_RANGE},
        '{AW_REG_KV_INFLIGHT, AW_KV_INFLIGHT_RST, 32'h3F, REG_RANGE},
        '{AW_REG_URING_BASE_LO, 32'h0, 32'hFFFF_FFC0, REG_RW},
        '{AW_REG_URING_BASE_HI, 32'h0, 32'h0000_FFFF, REG_RW},
        '{AW_REG_URING_SIZE, AW_RING_SIZE_RST, 32'hF, REG_RANGE},
        '{AW_REG_URING_PROD, 32'h0, 32'h0000_FFFF, REG_RW},
        '{AW_REG_URING_CONS, 32'h0, 32'h0, REG_RO},
        '{AW_REG_BRING_BASE_LO, 32'h0, 32'hFFFF_FFC0, REG_RW},
        '{AW_REG_BRING_BASE_HI, 32'h0, 32'h0000_FFFF, REG_RW},
        '{AW_REG_BRING_SIZE, AW_RING_SIZE_RST, 32'hF, REG_RANGE},
        '{AW_REG_BRING_PROD, 32'h0, 32'h0000_FFFF, REG_RW},
        '{AW_REG_BRING_CONS, 32'h0, 32'h0, REG_RO},
        '{AW_REG_CRING_BASE_LO, 32'h0, 32'hFFFF_FFF0, REG_RW},
        '{AW_REG_CRING_BASE_HI, 32'h0, 32'h0000_FFFF, REG_RW},
        '{AW_REG_CRING_SIZE, AW_RING_SIZE_RST, 32'hF, REG_RANGE},
        '{AW_REG_CRING_PROD, 32'h0, 32'h0, REG_RO},
        '{AW_REG_CRING_CONS, 32'h0, 32'h0000_FFFF, REG_RW},
        '{AW_REG_CNT_ACCEPTED, 32'h0, 32'h0, REG_RO},
        '{AW_REG_CNT_COMPLETED, 32'h0, 32'h0, REG_RO},
        '{AW_REG_CNT_FAILED, 32'h0, 32'h0, REG_RO},
        '{AW_REG_CNT_PAGES, 32'h0, 32'h0, REG_RO},
        '{AW_REG_CNT_SATURATIONS, 32'h0, 32'h0, REG_RO}
    };
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Every word of the window that the map leaves unused, in the first 256
  // bytes, and a few above
  function automatic void unused_offsets(output bit [11:0] offsets[$]);
    aw_reg_t map[$];
    register_map(map);
    offsets.delete();
    for (int offset = 0; offset < 256; offset += 4) begin
      bit used = 1'b0;
      foreach (map[i]) if (map[i].offset == offset) used = 1'b1;
      if (!used) offsets.push_back(12'(offset));
    end
    offsets.push_back(12'h100);
    offsets.push_back(12'h400);
    offsets.push_back(12'h7FC);
    offsets.push_back(12'hFFC);
    offsets.push_back(12'(4 * $urandom_range(64, 1023)));
  endfunction

  task automatic expect_map(string when);
    aw_reg_t map[$];
    register_map(map);
    foreach (map[i]) expect_reg(map[i].offset, map[i].reset, when);
  endtask

  // A range register write, sampled for coverage, then its expected value
  task automatic range_write(bit [11:0] offset, int register, bit [31:0] value,
                             bit [31:0] expected, string what);
    u_axil.write32(offset, value);
    env.cov.sample_csr_value(register, value);
    expect_reg(offset, expected, what);
  endtask

  // Read and write of one register presented in one cycle. The read must
  // return the value before the write.
  task automatic same_cycle(bit [11:0] offset, bit [31:0] value, bit [31:0] old_value,
                            bit [31:0] new_value, string what);
    bit [31:0] data;
    u_axil.delay_max = 0;
    @(posedge clk);
    fork
      u_axil.read32(offset, data);
      u_axil.write32(offset, value);
    join
    u_axil.delay_max = 3;
    if (u_axil.last_ar_cycle != u_axil.last_w_cycle || u_axil.last_aw_cycle != u_axil.last_w_cycle)
      env.error($sformatf(
                "%s: read and write presented together were accepted at cycles %0d (AR), %0d (AW) and %0d (W)",
                what, u_axil.last_ar_cycle, u_axil.last_aw_cycle, u_axil.last_w_cycle));
    else env.cov.sample_special(1);
    if (data !== old_value)
      env.error($sformatf("%s: read in the write's cycle returns %h, expected %h", what, data,
                          old_value));
    expect_reg(offset, new_value, {what, ", after the write"});
  endtask

  // W1C of INT_STATUS.DONE swept across the cycle in which a record sets it.
  // DONE is set before each try, so irq shows the order: a dip when the
  // clear comes first, no dip when clear and set meet and the set wins, and
  // a fall when the set comes first.
  task automatic w1c_sweep();
    int        outcome  [int];
    int        offsets         = 20;
    longint    record_delay;
    aw_tb_job  j;
    int        low;
    int        high;
    bit [31:0] data;

    // Record address to B handshake, fixed in the measurement mode
    tb_mem_cfg.set_measure();
    u_axil.write32(AW_REG_INT_ENABLE, 32'h1);
    run_manual(window_job(10, 0, 1'b0, "w1c_calibration"));
    record_delay = env.record_write_cycle[record_addr(env.cring_cons - 1)] - record_aw_cycle;

    for (int attempt = 0; attempt < offsets; attempt++) begin
      bit [47:0] addr;
      longint    launch;
      longint    delta;
      bit        fell;
      bit        rose;
      int        result;
      u_axil.read32(AW_REG_INT_STATUS, data);
      if (!data[0]) run_manual(window_job(10, 0, 1'b0, "w1c_set_done"));
      if (irq !== 1'b1) env.error("irq low with DONE set and enabled");
      j = window_job(10, 0, 1'b0, $sformatf("w1c_meets_set_%0d", attempt));
      addr = record_addr(env.cring_cons);
      record_aw_cycle = -1;
      submit_one(j);
      while (record_aw_cycle < 0) @(posedge clk);
      launch = record_aw_cycle + record_delay - offsets / 2 + attempt - 2;
      while (tb_cycle < launch) @(posedge clk);
      fell = 1'b0;
      rose = 1'b0;
      u_axil.delay_max = 0;
      fork
        u_axil.write32(AW_REG_INT_STATUS, 32'h1);
        repeat (40) begin
          @(posedge clk);
          if (irq !== 1'b1) fell = 1'b1;
          else if (fell) rose = 1'b1;
        end
      join
      u_axil.delay_max = 3;
      wait_record(env.cring_cons);
      env.drain_log();
      delta = u_axil.last_w_cycle - env.record_write_cycle[addr];
      result = !fell ? 1 : rose ? 0 : 2;
      if (outcome.exists(int'(delta)) && outcome[int'(delta)] != result)
        env.error($sformatf("W1C at %0d cycles from the record gave two outcomes", delta));
      outcome[int'(delta)] = result;
      $display("W1C_SWEEP delta=%0d %s", delta, result == 0 ? "clear then set" :
               result == 1 ? "set wins" : "set then clear");
      retire_next();
    end

    // Clear before set, then exactly one meeting where the set wins, then set
    // before clear
    low  = 1 << 30;
    high = -(1 << 30);
    foreach (outcome[delta]) begin
      if (delta < low) low = delta;
      if (delta > high) high = delta;
    end
    if (outcome[low] != 0 || outcome[high] != 2)
      env.error("W1C sweep did not reach from clear-first to set-first");
    else begin
      int wins = 0;
      for (int delta = low; delta <= high; delta++) begin
        if (!outcome.exists(delta)) begin
          env.error($sformatf("W1C sweep skipped %0d cycles from the record", delta));
          continue;
        end
        if (outcome[delta] == 1) wins++;
        if (delta > low && outcome.exists(delta - 1) && outcome[delta] < outcome[delta-1])
          env.error($sformatf("W1C outcomes out of order at %0d", delta));
      end
      if (wins != 1)
        env.error($sformatf(
                  "W1C meeting a set of INT_STATUS.DONE: %0d cycles where the bit stays set, expected 1",
                  wins));
      else env.cov.sample_special(0);
    end
    tb_mem_cfg.set_random(100, 400, 20);
  endtask

  // Reset while jobs and register accesses are under way, then a read and a
  // write presented in the first cycle after the release
  task automatic reset_with_access();
    bit [31:0] heads;
    bit [31:0] base;
    aw_tb_job  batch[$];
    for (int i = 0; i < 3; i++)
      batch.push_back(window_job(3 * 64, 2, i == 1, $sformatf("abandoned_%0d", i)));
    submit(batch, 1'b0);
    fork
      repeat (400) begin
        bit [31:0] data;
        if (u_axil.abort) break;
        u_axil.write32(AW_REG_KV_BASE_HI, {16'h0, env.cfg.kv_base[47:32]});
        if (u_axil.abort) break;
        u_axil.read32(AW_REG_CNT_ACCEPTED, data);
      end
    join_none
    repeat ($urandom_range(300, 1500)) @(posedge clk);

    pull_reset();
    env.record_resp.delete();
    tb_kv_limit = 16;
    repeat ($urandom_range(2, 10)) @(posedge clk);
    u_axil.abort = 1'b0;
    u_axil.delay_max = 0;
    @(negedge clk);
    rst_n = 1'b1;
    fork
      u_axil.read32(AW_REG_KV_HEADS, heads);
      u_axil.write32(AW_REG_KV_BASE_LO, 32'h1234_8000);
    join
    u_axil.delay_max = 3;
    env.cov.sample_special(2);
    if (heads !== AW_KV_HEADS_RST)
      env.error($sformatf("KV_HEADS reads %h in the first access after reset", heads));
    expect_reg(AW_REG_KV_BASE_LO, 32'h1234_8000, "KV_BASE_LO written in the first cycle after reset");
    u_axil.write32(AW_REG_KV_BASE_LO, 32'h0);
  endtask

  task automatic test_registers();
    aw_reg_t   map[$];
    bit [11:0] unused[$];
    bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
    int        limits  [3] = '{1, 32, 16};
    register_map(map);
    unused_offsets(unused);
    service_on = 1'b0;
    wait (service_idle);

    // ---- Reset values and unused offsets ----
    expect_map("reset value");
    foreach (unused[i]) expect_reg(unused[i], 32'h0, "unused offset");

    // ---- Writes that must change nothing ----
    foreach (map[i])
      if (map[i].kind == REG_RO) u_axil.write32(map[i].offset, 32'hFFFF_FFFF);
    foreach (unused[i]) u_axil.write32(unused[i], 32'hFFFF_FFFF);
    u_axil.write32(AW_REG_INT_STATUS, 32'hFFFF_FFFF);
    u_axil.write32(AW_REG_ERR_STATUS, 32'hFFFF_FFFF);
    expect_map("after writes to RO, W1C and unused offsets");
    foreach (unused[i]) expect_reg(unused[i], 32'h0, "unused offset after a write");

    // ---- Read and write registers, full words ----
    foreach (map[i]) begin
      if (map[i].kind != REG_RW) continue;
      foreach (patterns[p]) begin
        u_axil.write32(map[i].offset, patterns[p]);
        expect_reg(map[i].offset, patterns[p] & map[i].mask, "full-word write");
      end
      u_axil.write32(map[i].offset, map[i].reset);
    end

    // ---- Byte strobes ----
    foreach (map[i]) begin
      bit [31:0] value;
      if (map[i].kind != REG_RW) continue;
      value = 32'h1357_9BDF & map[i].mask;
      u_axil.write32(map[i].offset, 32'h1357_9BDF);
      for (int strobe = 0; strobe < 16; strobe++) begin
        bit [31:0] data_word = $urandom();
        u_axil.write_strb(map[i].offset, data_word, 4'(strobe));
        value = ((value & ~strobe_mask(4'(strobe))) | (data_word & strobe_mask(4'(strobe)))) &
            map[i].mask;
        expect_reg(map[i].offset, value, $sformatf("write with strobe %b", 4'(strobe)));
      end
      u_axil.write32(map[i].offset, map[i].reset);
    end
    expect_map("after the read and write registers were restored");

    // ---- Range rules ----
    range_write(AW_REG_KV_HEADS, 0, 256, 256, "KV_HEADS 256");
    range_write(AW_REG_KV_HEADS, 0, 0, 256, "KV_HEADS 0 ignored");
    range_write(AW_REG_KV_HEADS, 0, 257, 256, "KV_HEADS 257 ignored");
    range_write(AW_REG_KV_HEADS, 0, 511, 256, "KV_HEADS 511 ignored");
    range_write(AW_REG_KV_HEADS, 0, 1, 1, "KV_HEADS 1");
    range_write(AW_REG_KV_HEADS, 0, 37, 37, "KV_HEADS 37");
    range_write(AW_REG_KV_INFLIGHT, 1, 32, 32, "KV_INFLIGHT 32");
    range_write(AW_REG_KV_INFLIGHT, 1, 0, 32, "KV_INFLIGHT 0 ignored");
    range_write(AW_REG_KV_INFLIGHT, 1, 33, 32, "KV_INFLIGHT 33 ignored");
    range_write(AW_REG_KV_INFLIGHT, 1, 63, 32, "KV_INFLIGHT 63 ignored");
    range_write(AW_REG_KV_INFLIGHT, 1, 1, 1, "KV_INFLIGHT 1");
    range_write(AW_REG_KV_INFLIGHT, 1, 20, 20, "KV_INFLIGHT 20");
    range_write(AW_REG_KV_INFLIGHT, 1, 16, 16, "KV_INFLIGHT 16");
    foreach (map[i]) begin
      if (map[i].kind != REG_RANGE || map[i].mask != 32'hF) continue;
      range_write(map[i].offset, 2, 12, 12, "ring size 12");
      range_write(map[i].offset, 2, 13, 12, "ring size 13 stored as 12");
      range_write(map[i].offset, 2, 15, 12, "ring size 15 stored as 12");
      range_write(map[i].offset, 2, 0, 0, "ring size 0");
      range_write(map[i].offset, 2, 5, 5, "ring size 5");
    end

    // ---- Read and write of one register in one cycle ----
    same_cycle(AW_REG_INT_ENABLE, 32'h5, 32'h0, 32'h5, "INT_ENABLE");
    same_cycle(AW_REG_KV_BASE_HI, 32'h00AB, 32'h0, 32'h00AB, "KV_BASE_HI");
    same_cycle(AW_REG_KV_HEADS, 32'h2, 32'h25, 32'h2, "KV_HEADS");
    same_cycle(AW_REG_KV_HEADS, 32'h0, 32'h2, 32'h2, "KV_HEADS with an ignored value");
    u_axil.write32(AW_REG_INT_ENABLE, 32'h0);
    u_axil.write32(AW_REG_KV_BASE_HI, 32'h0);

    // ---- Blocks set up; W1C, KV_INFLIGHT at its limits ----
    init_block();
    run_manual(window_job(64, 0, 1'b0, "registers_done"));
    expect_reg(AW_REG_INT_STATUS, 32'h1, "INT_STATUS after an ok record");
    begin
      aw_tb_job bad = window_job(64, 0, 1'b0, "registers_failed");
      bad.job.len    = 0;
      bad.job.rsvd   = 2'b10;
      bad.bad_fields = 1'b1;
      run_manual(bad);
    end
    expect_reg(AW_REG_INT_STATUS, 32'h3, "INT_STATUS after a failed record");
    expect_reg(AW_REG_STATUS, 32'h0, "STATUS when idle");
    u_axil.write32(AW_REG_INT_STATUS, 32'h0);
    expect_reg(AW_REG_INT_STATUS, 32'h3, "INT_STATUS after writing 0");
    u_axil.write_strb(AW_REG_INT_STATUS, 32'h0000_0003, 4'b0010);
    expect_reg(AW_REG_INT_STATUS, 32'h3, "INT_STATUS after a 1 in a byte without strobe");
    same_cycle(AW_REG_INT_STATUS, 32'h1, 32'h3, 32'h2, "INT_STATUS");
    u_axil.write32(AW_REG_INT_STATUS, 32'h2);
    expect_reg(AW_REG_INT_STATUS, 32'h0, "INT_STATUS after clearing FAILED");
    run_manual(window_job(64, 0, 1'b0, "registers_recerr"), 1'b1);
    expect_reg(AW_REG_ERR_STATUS, {env.cring_cons - 16'd1, 16'h0001}, "ERR_STATUS after RECERR");
    u_axil.write_strb(AW_REG_ERR_STATUS, 32'hFFFF_FFFF, 4'b1100);
    expect_reg(AW_REG_ERR_STATUS, {env.cring_cons - 16'd1, 16'h0001},
               "ERR_STATUS after ones in the INDEX bytes alone");
    u_axil.write32(AW_REG_ERR_STATUS, 32'h1);
    expect_reg(AW_REG_ERR_STATUS, 32'h0, "ERR_STATUS after clearing RECERR");
    u_axil.write32(AW_REG_INT_STATUS, 32'h7);

    foreach (limits[i]) begin
      int limit = limits[i];
      u_axil.write32(AW_REG_KV_INFLIGHT, limit);
      tb_kv_limit = limit;
      tb_mem_cfg.set_random(100, 400, 0);
      run_manual(window_job(6 * 64, 5, 1'b0, $sformatf("kv_inflight_%0d", limit)));
    end

    // ---- W1C meeting a set ----
    w1c_sweep();

    // ---- Reset in mid-traffic ----
    reset_with_access();
    expect_map("after a reset in mid-traffic");
    init_block();
    service_on = 1'b1;
    submit_one(window_job(2 * 64, 1, 1'b1, "after_reset_append"));
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Long runs
  // ---------------------------------------------------------------------------

  // A row maximum that rises by 60 on the last of 1,000 pages. Q holds only
  // dimension 0 and the scale is ln 2, so a score is K's dimension 0 in the
  // log2 domain. Page 0 sets the maximum to 2 (about 1 in -I8), and token 10
  // of page 999 lifts it to 62.
  task automatic test_max_rise_1000();
    aw_tb_seq s = env.new_seq(1001);
    aw_maskd  m = new();
    aw_tb_job j;
    m.bitmap = 1'b1;
    for (int i = 0; i < 16; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back(i == 15 ? 64'h0000_00FF_FFFF_FFFF : '1);
    end
    j = env.make_job(s, 1000 * 64, 1'b0, m, 1'b0, "max_rise_1000");
    if (j.visited.size() != 1000 || j.visited[$] != 999)
      env.error($sformatf("max_rise_1000 visits %0d pages", j.visited.size()));
    j.job.scale = to_fp32($ln(2.0));
    q_first_dim(j, 1.0, 0.0);
    for (int t = 0; t < 64; t++) k_first_dim(j, 999, t, t == 10 ? 62.0 : 0.0, t == 10 ? 127 : 0);
    if (VARIANT) begin
      bit [47:0] entry = j.seq.scaddr + 8 * (999 * env.cfg.kv_heads + j.seq.head);
      tb_mem.write32(entry, to_fp32(62.0 / 127.0));
    end else k_first_dim(j, 0, 0, 2.0, 0);
    tb_mem_cfg.set_measure();
    submit_one(j);
    wait_idle();
    check_budget("LATENCY", 1000, j.record_cycle - j.doorbell_cycle, 520 * 1000 + 1500);
  endtask

  // DR-08 at full length: q = 0 over all 16,384 pages of a 1,048,576-token
  // context, so every weight is 1 and each result is V = 1.0078125. Every
  // block-table entry points at one physical page to keep memory small.
  task automatic test_two_level_full();
    aw_tb_seq   s = env.new_seq(16384);
    aw_maskd    m = new();
    aw_tb_job   j;
    bit [ 30:0] ppn = env.next_ppn++;
    bit [ 47:0] page;
    bit [511:0] line;
    m.bitmap = 1'b1;
    for (int i = 0; i < 256; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back('1);
    end
    for (int p = 0; p < 16384; p++) begin
      s.ppn[p]    = ppn;
      s.filled[p] = 1'b1;
    end
    j = env.make_job(s, 1048576, 1'b0, m, 1'b0, "two_level_full");
    if (j.visited.size() != 16384)
      env.error($sformatf("two_level_full visits %0d pages", j.visited.size()));
    env.fill_q(j, 0.0);
    env.fill_kv(s, 0, 64);
    page = env.page_addr(s, 0);
    if (VARIANT) begin
      line = {64{8'd127}};
      for (int offset = 8192; offset < 16384; offset += 64) tb_mem.write_line(page + offset, line, '1);
      for (int p = 0; p < 16384; p++) set_scales(j, p, 0.01, 1.0078125 / 127.0);
    end else begin
      for (int e = 0; e < 32; e++) line[16*e+:16] = 16'h3F81;
      for (int offset = 16384; offset < 32768; offset += 64) tb_mem.write_line(page + offset, line, '1);
    end
    tb_mem_cfg.set_measure();
    submit_one(j);
    wait_idle();
    $display("ACCURACY worst row error %0.3f x 2^-8", env.worst_err);
    check_budget("LATENCY", 16384, j.record_cycle - j.doorbell_cycle, 520 * 16384 + 1500);
  endtask

  // The bitmap_last_page job under random latency and backpressure, then the
  // same single leaf bit behind a summary with every bit set and every other
  // leaf word empty, which makes the decoder walk all 256 leaf words
  task automatic test_single_bit_full();
    aw_tb_seq s = env.new_seq(16384);
    aw_maskd  m = new();
    aw_tb_job j;
    tb_mem_cfg.set_random(100, 400, 20);
    m.bitmap = 1'b1;
    m.summary[255] = 1'b1;
    m.leaves.push_back(64'h8000_0000_0000_0000);
    j = env.make_job(s, 1048576, 1'b0, m, 1'b0, "single_bit_random_memory");
    submit_one(j);
    wait_idle();

    m = new();
    m.bitmap = 1'b1;
    for (int i = 0; i < 256; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back(i == 255 ? 64'h8000_0000_0000_0000 : 64'h0);
    end
    tb_mem_cfg.set_measure();
    j = env.make_job(s, 1048576, 1'b0, m, 1'b0, "single_bit_full_summary");
    if (j.visited.size() != 1 || j.visited[0] != 16383)
      env.error($sformatf("single_bit_full_summary visits %p", j.visited));
    submit_one(j);
    wait_idle();
    check_budget("LATENCY", 1, j.record_cycle - j.doorbell_cycle, 520 + 1500);
  endtask

  // ---------------------------------------------------------------------------
  // Register channel shared by polling and the completion service
  // ---------------------------------------------------------------------------

  bit share_polling = 1'b0;
  bit share_poller_idle = 1'b1;
  int share_polls = 0;

  // STATUS read back to back, with no pause between reads
  task automatic share_poller();
    bit [31:0] status;
    share_poller_idle = 1'b0;
    while (share_polling) begin
      u_axil.read32(AW_REG_STATUS, status);
      env.cov.sample_occupancy(status);
      share_polls++;
    end
    share_poller_idle = 1'b1;
  endtask

  // A tight STATUS poll beside the completion service, then the service
  // polling with no pause beside a slow poll. In both halves every job must
  // retire, each side must keep getting reads, and no read may be passed
  // by a caller that asked after it (the driver's fairness check).
  task automatic test_register_share();
    localparam int JOBS = 6;
    localparam int SLOW_POLLS = 40;
    aw_tb_job  batch[$];
    bit [31:0] status;
    int        rounds;
    int        contended;
    int        polls;
    tb_mem_cfg.set_random(100, 400, 20);

    // Tight poll against the service
    for (int n = 0; n < JOBS; n++)
      batch.push_back(window_job($urandom_range(1, 3 * 64), $urandom_range(0, 2), 1'b0,
                                 $sformatf("share_poll_%0d", n)));
    rounds = service_rounds;
    contended = u_axil.contended_reads;
    share_polling = 1'b1;
    fork
      share_poller();
    join_none
    submit(batch, 1'b0);
    wait_idle();
    share_polling = 1'b0;
    wait (share_poller_idle);
    $display("REGISTER_SHARE tight poll: %0d polls, %0d service rounds, %0d contended reads",
             share_polls, service_rounds - rounds, u_axil.contended_reads - contended);
    if (service_rounds - rounds < JOBS / 2)
      env.error($sformatf("%0d service rounds beside a tight poll", service_rounds - rounds));
    if (share_polls < 100)
      env.error($sformatf("%0d polls while %0d jobs ran", share_polls, JOBS));
    if (u_axil.contended_reads - contended < 10)
      env.error("the poll and the service never met on the read channel");

    // Service without a pause against a slow poll
    batch.delete();
    for (int n = 0; n < JOBS; n++)
      batch.push_back(window_job($urandom_range(1, 3 * 64), $urandom_range(0, 2), 1'b0,
                                 $sformatf("share_service_%0d", n)));
    rounds = service_rounds;
    contended = u_axil.contended_reads;
    polls = 0;
    service_pause = 0;
    submit(batch, 1'b0);
    for (int n = 0; n < SLOW_POLLS; n++) begin
      repeat ($urandom_range(20, 80)) @(posedge clk);
      u_axil.read32(AW_REG_STATUS, status);
      env.cov.sample_occupancy(status);
      polls++;
    end
    wait_idle();
    service_pause = 200;
    $display("REGISTER_SHARE busy service: %0d polls, %0d service rounds, %0d contended reads",
             polls, service_rounds - rounds, u_axil.contended_reads - contended);
    if (service_rounds - rounds < SLOW_POLLS)
      env.error($sformatf("%0d service rounds with no pause", service_rounds - rounds));
    if (u_axil.contended_reads - contended < SLOW_POLLS / 4)
      env.error("the service and the poll never met on the read channel");
  endtask

  `include "tests/quarter.svh"

  // ---------------------------------------------------------------------------
  // Tests in files of their own
  // ---------------------------------------------------------------------------

  `include "tests/bulk_pause.svh"
  `include "tests/error_rank.svh"
  `include "tests/q_unaligned.svh"
  `include "tests/soak.svh"
  `include "tests/formats.svh"
  `include "tests/merge.svh"
  `include "tests/tree.svh"
  `include "tests/tree_probe.svh"
  `include "tests/accuracy_cancel.svh"
  `include "tests/lower_line.svh"
  `include "tests/slot_reuse.svh"
  `include "tests/bitmap_gap.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  // Pick the test with one if statement each, not with a case statement.
  // Every test is inlined here, and Verilator splits this block into C++
  // functions only between statements, so a case statement became one
  // function that gcc compiled for over 20 minutes.
`define AW_TB_TEST(name, test) \
    if (test_name == name) begin \
      test_found = 1'b1; \
      test(); \
    end

  initial begin
    int cycles_arg;
    int checker_failures;
    bit test_found;
    tb_cycle   = 0;
    tb_mem     = new();
    tb_mem_cfg = new();
    tb_log     = new();
    env        = new(VARIANT, KV_HEADS);
    tb_cov     = env.cov;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "one_page";
    // Cycle bounds: a few times what each test needs at 520 cycles a page
    max_cycles = 60000;
    case (test_name)
      "fault_order", "random", "two_level_short", "urgent_no_pages", "urgent_start", "latency",
          "urgent_same_pair_readonly", "reset_mid_traffic", "back_to_back", "registers",
          "record_write_error", "single_bit_full", "cring_full", "kv_error_pages_behind",
          "urgent_slot_sweep_append":
      max_cycles = 150000;
      "merge_basic", "merge_errors", "merge_error_reads", "merge_error_order",
          "merge_fail_then_merge", "merge_urgent_wait", "merge_urgent_start", "reset_mid_merge",
          "merge_accuracy":
      max_cycles = 150000;
      "merge_end_to_end": max_cycles = 400000;
      "tree_full_context", "tree_node_jobs", "tree_random", "tree_mask_reads", "tree_latency",
          "tree_accuracy", "tree_no_block_select":
      max_cycles = 150000;
      "max_rise_1000": max_cycles = 2000000;
      "two_level_full": max_cycles = 20000000;
      default: ;
    endcase
    if ($value$plusargs("max_cycles=%d", cycles_arg)) max_cycles = cycles_arg;
    if (!$value$plusargs("dump_cases=%s", env.dump_dir)) env.dump_dir = "";
    env.verbose = $test$plusargs("verbose");
    $display("test %s on %s, watchdog at %0d cycles", test_name, VARIANT_NAME,
             max_cycles);

    // A small completion ring fills up under the random mix
    if (test_name == "random") begin
      env.cring_log2 = 2;
      env.uring_log2 = 2;
    end
    if (test_name == "cring_full") env.cring_log2 = 1;
    start_reset($urandom_range(4, 12));
    // The registers test starts from reset values
    if (test_name != "registers") init_block();
    service_on = 1'b1;
    fork
      service();
    join_none

    test_found = 1'b0;
    `AW_TB_TEST("one_page",                    test_one_page)
    `AW_TB_TEST("multi_page",                  test_multi_page)
    `AW_TB_TEST("back_to_back",                test_back_to_back)
    `AW_TB_TEST("append",                      test_append)
    `AW_TB_TEST("append_new_page",             test_append_new_page)
    `AW_TB_TEST("tail_stale",                  test_tail_stale)
    `AW_TB_TEST("append_order",                test_append_order)
    `AW_TB_TEST("fault_below_tail_append",     test_fault_below_tail_append)
    `AW_TB_TEST("bad_mask_append",             test_bad_mask_append)
    `AW_TB_TEST("fault_order",                 test_fault_order)
    `AW_TB_TEST("cache_stale",                 test_cache_stale)
    `AW_TB_TEST("accuracy_dr07",               test_accuracy_dr07)
    `AW_TB_TEST("accuracy_random",             test_accuracy_random)
    `AW_TB_TEST("two_level_short",             test_two_level_short)
    `AW_TB_TEST("urgent_start",                test_urgent_start)
    `AW_TB_TEST("urgent_no_pages",             test_urgent_no_pages)
    `AW_TB_TEST("latency",                     test_latency)
    `AW_TB_TEST("result_write_error",          test_result_write_error)
    `AW_TB_TEST("len_zero",                    test_len_zero)
    `AW_TB_TEST("len_zero_append",             test_len_zero_append)
    `AW_TB_TEST("same_pair_urgent",            test_same_pair_urgent)
    `AW_TB_TEST("urgent_slot_pressure",        test_urgent_slot_pressure)
    `AW_TB_TEST("ptw_round_robin",             test_ptw_round_robin)
    `AW_TB_TEST("urgent_slot_sweep",           test_urgent_slot_sweep)
    `AW_TB_TEST("urgent_start_loaded",         test_urgent_start_loaded)
    `AW_TB_TEST("append_unvisited_tail",       test_append_unvisited_tail)
    `AW_TB_TEST("append_no_visit",             test_append_no_visit)
    `AW_TB_TEST("urgent_same_pair_readonly",   test_urgent_same_pair_readonly)
    `AW_TB_TEST("q_error_append",              test_q_error_append)
    `AW_TB_TEST("reset_mid_traffic",           test_reset_mid_traffic)
    `AW_TB_TEST("random",                      test_random_with_trees)
    `AW_TB_TEST("bitmap_last_page",            test_bitmap_last_page)
    `AW_TB_TEST("i8_zero_vscale",              test_i8_zero_vscale)
    `AW_TB_TEST("mask_field_maxima",           test_mask_field_maxima)
    `AW_TB_TEST("error_ops",                   test_error_ops)
    `AW_TB_TEST("append_write_error",          test_append_write_error)
    `AW_TB_TEST("drop_start",                  test_drop_start)
    `AW_TB_TEST("page_period",                 test_page_period)
    `AW_TB_TEST("append_special",              test_append_special)
    `AW_TB_TEST("write_backlog",               test_write_backlog)
    `AW_TB_TEST("kv_inflight_mid",             test_kv_inflight_mid)
    `AW_TB_TEST("append_last_slot_unvisited",  test_append_last_slot_unvisited)
    `AW_TB_TEST("two_parked",                  test_two_parked)
    `AW_TB_TEST("kv_inflight_lower",           test_kv_inflight_lower)
    `AW_TB_TEST("mask_leaf_unneeded",          test_mask_leaf_unneeded)
    `AW_TB_TEST("mask_leaf_needed",            test_mask_leaf_needed)
    `AW_TB_TEST("mask_straddle",               test_mask_straddle)
    `AW_TB_TEST("mask_bitmap_clear",           test_mask_bitmap_clear)
    `AW_TB_TEST("mask_len_zero",               test_mask_len_zero)
    `AW_TB_TEST("mask_line_extent",            test_mask_line_extent)
    `AW_TB_TEST("mask_burst_split",            test_mask_burst_split)
    `AW_TB_TEST("mask_footprint_edge",         test_mask_footprint_edge)
    `AW_TB_TEST("append_unneeded_leaf_error",  test_append_unneeded_leaf_error)
    `AW_TB_TEST("latency_append",              test_latency_append)
    `AW_TB_TEST("latency_far_page",            test_latency_far_page)
    `AW_TB_TEST("latency_late_leaf",           test_latency_late_leaf)
    `AW_TB_TEST("latency_late_leaf_urgent",    test_latency_late_leaf_urgent)
    `AW_TB_TEST("urgent_append_long",          test_urgent_append_long)
    `AW_TB_TEST("mask_error_order",            test_mask_error_order)
    `AW_TB_TEST("mask_header_after_abort",     test_mask_header_after_abort)
    `AW_TB_TEST("mask_overlap_write",          test_mask_overlap_write)
    `AW_TB_TEST("i8_subnormal_scales",         test_i8_subnormal_scales)
    `AW_TB_TEST("fp32_overflow",               test_fp32_overflow)
    `AW_TB_TEST("kv_error_below_tail_append",  test_kv_error_below_tail_append)
    `AW_TB_TEST("record_write_error",          test_record_write_error)
    `AW_TB_TEST("cring_full",                  test_cring_full)
    `AW_TB_TEST("registers",                   test_registers)
    `AW_TB_TEST("max_rise_1000",               test_max_rise_1000)
    `AW_TB_TEST("two_level_full",              test_two_level_full)
    `AW_TB_TEST("single_bit_full",             test_single_bit_full)
    `AW_TB_TEST("register_share",              test_register_share)
    `AW_TB_TEST("kv_error_k1_late_k0",         test_kv_error_k1_late_k0)
    `AW_TB_TEST("kv_error_v1_after_v0",        test_kv_error_v1_after_v0)
    `AW_TB_TEST("quarters_out_of_order",       test_quarters_out_of_order)
    `AW_TB_TEST("append_write_error_one_page", test_append_write_error_one_page)
    `AW_TB_TEST("reset_mid_page",              test_reset_mid_page)
    `AW_TB_TEST("urgent_append_fail_drain",    test_urgent_append_fail_drain)
    `AW_TB_TEST("drop_behind_running",         test_drop_behind_running)
    `AW_TB_TEST("kv_error_k1_late",            test_kv_error_k1_late)
    `AW_TB_TEST("kv_error_pages_behind",       test_kv_error_pages_behind)
    `AW_TB_TEST("qk_early_start",              test_qk_early_start)
    `AW_TB_TEST("urgent_slot_sweep_append",    test_urgent_slot_sweep_append)
    `AW_TB_TEST("bulk_pause",                  test_bulk_pause)
    `AW_TB_TEST("error_rank",                  test_error_rank)
    `AW_TB_TEST("q_unaligned",                 test_q_unaligned)
    `AW_TB_TEST("soak",                        test_soak)
    `AW_TB_TEST("urgent_append_fail_pause",    test_urgent_append_fail_pause)
    `AW_TB_TEST("nan_elements",                test_nan_elements)
    `AW_TB_TEST("scale_extremes",              test_scale_extremes)
    `AW_TB_TEST("append_zero_scales",          test_append_zero_scales)
    `AW_TB_TEST("append_small_products",       test_append_small_products)
    `AW_TB_TEST("append_large_scales",         test_append_large_scales)
    `AW_TB_TEST("bad_descriptor",              test_bad_descriptor)
    `AW_TB_TEST("merge_basic",                 test_merge_basic)
    `AW_TB_TEST("merge_latency",               test_merge_latency)
    `AW_TB_TEST("merge_special_values",        test_merge_special_values)
    `AW_TB_TEST("merge_range_edges",           test_merge_range_edges)
    `AW_TB_TEST("merge_straddle",              test_merge_straddle)
    `AW_TB_TEST("merge_bad_desc",              test_merge_bad_desc)
    `AW_TB_TEST("merge_errors",                test_merge_errors)
    `AW_TB_TEST("merge_error_reads",           test_merge_error_reads)
    `AW_TB_TEST("merge_error_order",           test_merge_error_order)
    `AW_TB_TEST("merge_fail_then_merge",       test_merge_fail_then_merge)
    `AW_TB_TEST("merge_parked",                test_merge_parked)
    `AW_TB_TEST("merge_urgent_wait",           test_merge_urgent_wait)
    `AW_TB_TEST("merge_urgent_start",          test_merge_urgent_start)
    `AW_TB_TEST("reset_mid_merge",             test_reset_mid_merge)
    `AW_TB_TEST("merge_accuracy",              test_merge_accuracy)
    `AW_TB_TEST("merge_end_to_end",            test_merge_end_to_end)
    `AW_TB_TEST("tree_basic",                  test_tree_basic)
    `AW_TB_TEST("tree_block_boundary",         test_tree_block_boundary)
    `AW_TB_TEST("tree_len_eq_t",               test_tree_len_eq_t)
    `AW_TB_TEST("tree_full_context",           test_tree_full_context)
    `AW_TB_TEST("tree_no_block_select",        test_tree_no_block_select)
    `AW_TB_TEST("tree_append",                 test_tree_append)
    `AW_TB_TEST("tree_node_jobs",              test_tree_node_jobs)
    `AW_TB_TEST("tree_zero_row",               test_tree_zero_row)
    `AW_TB_TEST("tree_hidden_nan",             test_tree_hidden_nan)
    `AW_TB_TEST("tree_bad_t",                  test_tree_bad_t)
    `AW_TB_TEST("tree_line1_error",            test_tree_line1_error)
    `AW_TB_TEST("tree_mask_reads",             test_tree_mask_reads)
    `AW_TB_TEST("tree_random",                 test_tree_random)
    `AW_TB_TEST("tree_reset",                  test_tree_reset)
    `AW_TB_TEST("tree_latency",                test_tree_latency)
    `AW_TB_TEST("tree_accuracy",               test_tree_accuracy)
    `AW_TB_TEST("tree_partial_nan",            test_tree_partial_nan)
    `AW_TB_TEST("tree_hidden_special",         test_tree_hidden_special)
    `AW_TB_TEST("tree_latency_offset",         test_tree_latency_offset)
    `AW_TB_TEST("tree_probe_edges",            test_tree_probe_edges)
    `AW_TB_TEST("tree_probe_mix",              test_tree_probe_mix)
    `AW_TB_TEST("accuracy_cancel",             test_accuracy_cancel)
    `AW_TB_TEST("latency_lower_line",          test_latency_lower_line)
    `AW_TB_TEST("slot_reuse",                  test_slot_reuse)
    `AW_TB_TEST("bitmap_gap",                  test_bitmap_gap)
    if (!test_found) env.error($sformatf("no test named %s", test_name));

    repeat (50) @(posedge clk);
    service_on = 1'b0;
    wait (service_idle);
    env.final_checks(accepted);
    check_counters();
    env.cov.report();
    u_axil.report();
`ifdef AW_TB_GLS
    // A netlist has no bound checkers, so the scoreboard and driver decide
    $display("CHECKED %0d records", env.records);
    checker_failures = 0;
`else
    $display(
        "CHECKED %0d starts, %0d page tokens, %0d slot allocations, %0d quarters, %0d tickets, %0d tail reads, %0d records",
        dut.u_attn.u_aw_attn_sva.starts, dut.u_attn.u_aw_attn_sva.tokens,
        dut.u_attn.u_aw_attn_sva.allocs, dut.u_attn.u_aw_attn_sva.quarters_done,
        dut.u_attn.u_aw_attn_sva.tickets, dut.u_attn.u_aw_attn_sva.tail_reads_checked, env.records);
    checker_failures = dut.u_attn.u_aw_attn_sva.failures;
`endif
    if (env.errors == 0 && u_axil.errors == 0 && checker_failures == 0)
      $display("TEST PASSED");
    else
      $display(
          "TEST FAILED: %0d scoreboard, %0d register and %0d checker errors",
          env.errors,
          u_axil.errors,
          checker_failures
      );
    $finish;
  end

endmodule
