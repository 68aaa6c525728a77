// ============================================================================
// bulk_pause.svh : Bulk KV bursts held back for an urgent job
// ============================================================================

  // ---------------------------------------------------------------------------
  // Read addresses seen on the master port
  // ---------------------------------------------------------------------------

  // Every read address handshake is kept with the slot state of the cycle
  // before it, in which the block chose the burst.
  typedef struct {
    bit [47:0] addr;
    int        beats;
    longint    cycle;
    bit        slot_free;
  } pause_ar_t;

  bit        pause_watch;
  pause_ar_t pause_ars      [$];
  bit        pause_slot_free;

`ifndef AW_TB_GLS
  always @(posedge clk) begin
    if (pause_watch && m_axi_arvalid && m_axi_arready)
      pause_ars.push_back('{m_axi_araddr, m_axi_arlen + 1, tb_cycle, pause_slot_free});
    pause_slot_free <= |dut.u_attn.kvbuf_slot_free;
  end
`endif

  function automatic bit bulk_kv_read(aw_tb_job bulk[$], pause_ar_t ar);
    foreach (bulk[i]) if (env.is_kv_read(bulk[i], ar.addr, 64 * ar.beats)) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  // Three bulk jobs stream when an urgent job is rung. From the urgent
  // job's first read after its descriptor to its first KV burst, no bulk KV
  // burst may be chosen while a slot is free. With +pause_from_accept the
  // window opens at the descriptor read itself, the job's acceptance. Bulk
  // bursts must be seen just before the window, so that the pause has
  // something to hold, and again between the urgent job's first KV burst
  // and its record.
  localparam int PAUSE_LEAD_CYCLES = 400;

  task automatic test_bulk_pause();
    aw_tb_job bulk         [$];
    aw_tb_job urgent;
    longint   accept       = -1;
    longint   start        = -1;
    longint   first_kv     = -1;
    int       lead         = 0;
    int       before_start = 0;
    int       held         = 0;
    int       held_full    = 0;
    int       resumed      = 0;
    bit       from_accept  = $test$plusargs("pause_from_accept");

`ifdef AW_TB_GLS
    env.error("bulk_pause needs the slot state, which a netlist does not have");
`else
    tb_mem_cfg.set_measure();
    pause_watch = 1'b1;
    start_bulk_stream(6, bulk);
    urgent = window_job(2 * 64, 1, 1'b0, "urgent_into_stream");
    submit_one(urgent, 1'b1);
    wait_idle();
    pause_watch = 1'b0;

    // Window edges
    foreach (pause_ars[i]) begin
      pause_ar_t ar = pause_ars[i];
      int unsigned bytes = 64 * ar.beats;
      if (accept < 0 && env.inside_range(ar.addr, bytes, urgent.desc_addr, 64)) accept = ar.cycle;
      else if (accept >= 0 && start < 0 && env.is_control_read(urgent, ar.addr, bytes))
        start = ar.cycle;
      if (first_kv < 0 && env.is_kv_read(urgent, ar.addr, bytes)) first_kv = ar.cycle;
    end
    if (accept < 0 || start < 0 || first_kv < 0) begin
      env.error($sformatf("urgent job reads not seen (descriptor %0d, start %0d, first KV %0d)",
                          accept, start, first_kv));
      return;
    end

    // Bulk KV bursts around the window
    foreach (pause_ars[i]) begin
      pause_ar_t ar = pause_ars[i];
      if (!bulk_kv_read(bulk, ar)) continue;
      if (ar.cycle >= accept - PAUSE_LEAD_CYCLES && ar.cycle < accept) lead++;
      else if (ar.cycle >= accept && ar.cycle < start && ar.slot_free) before_start++;
      else if (ar.cycle >= start && ar.cycle < first_kv) begin
        if (ar.slot_free) held++;
        else held_full++;
      end else if (ar.cycle > first_kv && ar.cycle < urgent.record_cycle) resumed++;
    end

    $display(
        "BULK_PAUSE accept=%0d start=%0d first_kv=%0d lead=%0d before_start=%0d held=%0d held_full=%0d resumed=%0d",
        accept, start, first_kv, lead, before_start, held, held_full, resumed);
    if (lead == 0)
      env.error($sformatf("no bulk KV burst in the %0d cycles before the urgent descriptor read",
                          PAUSE_LEAD_CYCLES));
    if (held != 0)
      env.error($sformatf(
                "%0d bulk KV bursts issued with a slot free between the urgent job's first read after its descriptor (cycle %0d) and its first KV burst (cycle %0d)",
                held, start, first_kv));
    if (from_accept && before_start != 0)
      env.error($sformatf(
                "%0d bulk KV bursts issued with a slot free between the urgent descriptor read (cycle %0d) and the job's next read (cycle %0d)",
                before_start, accept, start));
    if (resumed == 0)
      env.error("no bulk KV burst between the urgent job's first KV burst and its record");
    pause_ars.delete();
`endif
  endtask
