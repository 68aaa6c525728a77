// ============================================================================
// slot_reuse.svh : Submission slot refilled once the consumer index passes
// ============================================================================

  // ---------------------------------------------------------------------------
  // Descriptor reads of the watched slot
  // ---------------------------------------------------------------------------

  bit               reuse_watch;
  bit       [ 47:0] reuse_slot;
  bit       [  5:0] reuse_id;
  longint           reuse_presented = -1;
  longint           reuse_accepted  = -1;
  longint           reuse_returned  = -1;

  // First cycle the read waited for arready, its handshake, and its last
  // beat. It runs as a forked task, not an always block, so that the other
  // tests keep the random values of their seeds.
  task automatic watch_slot();
    while (reuse_watch) begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_araddr == reuse_slot) begin
        if (!m_axi_arready && reuse_presented < 0) reuse_presented = tb_cycle;
        if (m_axi_arready && reuse_accepted < 0) begin
          reuse_accepted = tb_cycle;
          reuse_id       = m_axi_arid;
        end
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && reuse_accepted >= 0 &&
          m_axi_rid == reuse_id && reuse_returned < 0)
        reuse_returned = tb_cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Software
  // ---------------------------------------------------------------------------

  task automatic read_cons(bit urgent, output bit [15:0] cons);
    bit [31:0] data;
    u_axil.read32(urgent ? AW_REG_URING_CONS : AW_REG_BRING_CONS, data);
    cons = data[15:0];
  endtask

  // One descriptor and its doorbell, with no wait for the jobs ahead to
  // finish. The caller has checked that the ring has room.
  task automatic post_job(aw_tb_job j, bit urgent);
    aw_tb_job    batch[$];
    int unsigned size = 1 << (urgent ? env.uring_log2 : env.bring_log2);
    bit [47:0]   base = urgent ? env.uring_base : env.bring_base;
    bit [15:0]   index = urgent ? env.uring_prod : env.bring_prod;
    j.urgent     = urgent;
    j.ring_index = index;
    j.desc_addr  = base + 64 * (index % size);
    tb_mem.write_line(j.desc_addr, j.job.pack(), '1);
    if (urgent) env.uring_prod++;
    else env.bring_prod++;
    env.pending.push_back(j);
    env.jobs.push_back(j);
    env.describe(j);
    env.cov.sample_job(j);
    accepted++;
    batch.push_back(j);
    env.take_snapshots(batch);
    env.predict_ready();
    u_axil.write32(urgent ? AW_REG_URING_PROD : AW_REG_BRING_PROD,
                   urgent ? env.uring_prod : env.bring_prod);
    j.doorbell_cycle = u_axil.last_w_cycle;
  endtask

  // The same job under a new tag
  function automatic aw_tb_job retagged(aw_tb_job j, string name);
    aw_tb_job copy = new();
    copy.name    = name;
    copy.seq     = j.seq;
    copy.mask    = j.mask;
    copy.qp      = j.qp;
    copy.visited = j.visited;
    copy.job     = j.job.copy();
    copy.job.tag = env.next_tag++;
    return copy;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  localparam int REUSE_HOLD_CYCLES = 400;
  localparam int REUSE_DATA_DELAY  = 600;

  // Ring of one entry. Software rings for the first job, then refills its
  // slot with the second as soon as PROD - CONS drops below 1. With
  // held_address the memory keeps arready low until the refill, or for
  // REUSE_HOLD_CYCLES if CONS does not move first. Otherwise the read is
  // accepted at once and its data, taken from memory as it is sent, returns
  // REUSE_DATA_DELAY cycles later. In both cases the record of each index
  // must carry the tag of the job written for that index.
  task automatic reuse_case(bit urgent, bit held_address, bit same_job);
    string       name = $sformatf("%s_%s", urgent ? "urgent" : "bulk",
                                  held_address ? "held_address" : "held_data");
    int unsigned size = 1 << (urgent ? env.uring_log2 : env.bring_log2);
    aw_tb_job    first = window_job(3 * 64, 2, 1'b0, {name, "_first"});
    aw_tb_job    second;
    bit [15:0]   cons;
    longint      refill = -1;
    longint      released = -1;
    longint      deadline;

    second = same_job ? retagged(first, {name, "_second"}) :
        window_job(2 * 64, 1, 1'b0, {name, "_second"});
    reuse_slot      = urgent ? env.uring_base : env.bring_base;
    reuse_presented = -1;
    reuse_accepted  = -1;
    reuse_returned  = -1;
    reuse_watch     = 1'b1;
    fork
      watch_slot();
    join_none
    if (held_address) begin
      tb_mem_cfg.ar_hold = 1'b1;
    end else begin
      tb_line_delay[reuse_slot>>6] = REUSE_DATA_DELAY;
      tb_late_line[reuse_slot>>6]  = 1'b1;
    end
    post_job(first, urgent);

    // Refill at the first CONS that allows it
    deadline = tb_cycle + REUSE_HOLD_CYCLES;
    while (refill < 0) begin
      bit [15:0] prod = urgent ? env.uring_prod : env.bring_prod;
      read_cons(urgent, cons);
      if (16'(prod - cons) < size) begin
        refill = tb_cycle;
        post_job(second, urgent);
      end else if (tb_mem_cfg.ar_hold && tb_cycle >= deadline) begin
        tb_mem_cfg.ar_hold = 1'b0;
        released = tb_cycle;
      end
    end
    if (tb_mem_cfg.ar_hold) begin
      repeat (20) @(posedge clk);
      tb_mem_cfg.ar_hold = 1'b0;
      released = tb_cycle;
    end
    wait_idle();
    reuse_watch = 1'b0;
    repeat (2) @(posedge clk);
    tb_line_delay.delete(reuse_slot >> 6);
    tb_late_line.delete(reuse_slot >> 6);

    $display(
        "SLOT_REUSE %s: read of index %0d presented at %0d, accepted at %0d, data back at %0d, arready released at %0d, slot refilled at %0d",
        name, first.ring_index, reuse_presented, reuse_accepted, reuse_returned, released, refill);
    if (held_address && (reuse_presented < 0 || reuse_presented > released))
      env.error($sformatf("%s: the descriptor read never waited on the held arready", name));
    if (!held_address && (reuse_accepted < 0 || reuse_returned < reuse_accepted + REUSE_DATA_DELAY))
      env.error($sformatf("%s: the descriptor data was not held back %0d cycles", name,
                          REUSE_DATA_DELAY));
  endtask

  // Urgent and bulk rings of one entry each. The held address cases refill
  // the slot with the first job under a new tag, the held data cases with
  // another job.
  task automatic test_slot_reuse();
    u_axil.write32(AW_REG_CTRL, 32'h0);
    env.uring_log2 = 0;
    env.bring_log2 = 0;
    init_block();
    tb_mem_cfg.set_random(100, 200, 0);
    reuse_case(1'b1, 1'b1, 1'b1);
    reuse_case(1'b0, 1'b1, 1'b1);
    reuse_case(1'b1, 1'b0, 1'b0);
    reuse_case(1'b0, 1'b0, 1'b0);
  endtask
