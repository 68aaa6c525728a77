// ============================================================================
// aw_axi_mem.sv : AXI4 memory model with latency, backpressure and errors
// ============================================================================

module aw_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  5:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic [  3:0] arqos,
    output logic         rvalid,
    input  logic         rready,
    output logic [  5:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  5:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awlock,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic [  3:0] awqos,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  5:0] bid,
    output logic [  1:0] bresp
);

  import aw_model_pkg::*;
  import aw_tb_pkg::*;

  localparam int MAX_READS = 32;
  localparam int MAX_WRITES = 8;

  typedef struct {
    bit [5:0]   id;
    bit [47:0]  addr;
    int         beats;
    int         sent;
    longint     ready;
    bit         kv;
    bit [511:0] data[16];
    bit [1:0]   resp[16];
  } rd_burst_t;

  typedef struct {
    bit [5:0]   id;
    bit [47:0]  addr;
    int         beats;
    int         got;
    bit [511:0] data[16];
    bit [63:0]  strb[16];
  } wr_burst_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } wr_beat_t;

  typedef struct {
    wr_burst_t burst;
    bit [1:0]  resp;
    longint    ready;
    bit        applied;
  } wr_resp_t;

  rd_burst_t reads[$];
  int current;
  wr_burst_t aw_queue[$];
  wr_beat_t w_queue[$];
  wr_resp_t b_queue[$];
  int b_current;
  int writes_open;

  // ---- Handshake hold checks ----
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [78:0] ar_payload_q;
  logic [78:0] aw_payload_q;
  logic [576:0] w_payload_q;
  wire [78:0] ar_payload = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};
  wire [78:0] aw_payload = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos};
  wire [576:0] w_payload = {wdata, wstrb, wlast};

  function automatic void protocol_error(string msg);
    tb_log.protocol_errors++;
    $error("memory port: %s (cycle %0d)", msg, tb_cycle);
  endfunction

  function automatic bit percent(int pct);
    return pct > 0 && $urandom_range(0, 99) < pct;
  endfunction

  function automatic void check_burst(string channel, bit [47:0] addr, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst, bit [3:0] cache);
    if (size != 3'd6) protocol_error($sformatf("%s size %0d, not 64-byte beats", channel, size));
    if (burst != 2'b01) protocol_error($sformatf("%s burst type %0d, not INCR", channel, burst));
    if (len > 8'd15) protocol_error($sformatf("%s length %0d beats above 16", channel, len + 1));
    if (cache != 4'b0011) protocol_error($sformatf("%s cache %b, not 0011", channel, cache));
    if ({addr[47:12], 12'h000} != ({addr[47:6], 6'h00} + 64 * len) >> 12 << 12)
      protocol_error($sformatf("%s at %h with %0d beats crosses 4 KiB", channel, addr, len + 1));
  endfunction

  // ---- Read address ----
  function automatic int kv_open();
    int count = 0;
    foreach (reads[i]) count += reads[i].kv;
    return count;
  endfunction

  function automatic void take_read();
    rd_burst_t b;
    int        delay;
    check_burst("read", araddr, arlen, arsize, arburst, arcache);
    if (arlock || arprot != 0 || arqos != 0)
      protocol_error($sformatf("read lock %0d prot %0d qos %0d", arlock, arprot, arqos));
    if (araddr[5:0] != 0) protocol_error($sformatf("read at %h not beat aligned", araddr));
    foreach (reads[i])
    if (reads[i].id == arid) protocol_error($sformatf("read ID %0d already outstanding", arid));
    if (reads.size() >= MAX_READS) protocol_error("more than 32 reads outstanding");
    b.id = arid;
    b.addr = {araddr[47:6], 6'h00};
    b.beats = arlen + 1;
    b.sent = 0;
    // The beat is driven one edge before the master samples it
    b.kv = tb_data_line.exists(b.addr >> 6) || b.addr >= tb_kv_base &&
        !(tb_control_line.exists(b.addr >> 6) && !(b.beats == 16 && b.addr[9:0] == 0));
    delay = tb_mem_cfg.measure ? 200 : $urandom_range(tb_mem_cfg.lat_min, tb_mem_cfg.lat_max);
    for (int k = 0; k <= arlen; k++) begin
      bit [47:0] line = b.addr + 64 * k;
      if (tb_line_delay.exists(line >> 6) && delay < tb_line_delay[line>>6] + tb_mem_cfg.lat_min)
        delay = tb_line_delay[line>>6] + tb_mem_cfg.lat_min;
    end
    b.ready = tb_cycle - 1 + delay;
    // Data is taken at the address handshake, so a read issued before a
    // write response cannot see that write. Lines of tb_late_line are read
    // again when their beats are driven.
    for (int k = 0; k < b.beats; k++) begin
      bit [47:0] line = b.addr + 64 * k;
      b.data[k] = tb_mem.read_line(line);
      b.resp[k] = !tb_mem.rd_err.exists(line >> 6) ? 2'b00 :
          tb_decerr.exists(line >> 6) || percent(25) ? 2'b11 : 2'b10;
    end
    reads.push_back(b);
    // A burst whose last beat moves at this edge no longer counts
    if (b.kv && kv_open() - (rvalid && rready && rlast && reads[current].kv) > tb_kv_limit)
      protocol_error($sformatf("%0d data bursts (KV and result) outstanding above KV_INFLIGHT %0d",
                               kv_open(), tb_kv_limit));
    if (tb_cov != null) begin
      bit [1:0] worst = 2'b00;
      for (int k = 0; k < b.beats; k++) if (b.resp[k] != 2'b00) worst = b.resp[k];
      tb_cov.sample_read_issue(reads.size(), kv_open(), b.kv, delay, tb_mem_cfg.measure);
      tb_cov.sample_read_resp(worst);
    end
    tb_log.reads.push_back('{b.addr, b.beats, arid, tb_cycle});
    tb_log.reads_total++;
    tb_log.last_read_cycle = tb_cycle;
  endfunction

  // Oldest ready burst, or a random ready one when interleaving
  function automatic int pick_read();
    int ready[$];
    int oldest = -1;
    foreach (reads[i]) begin
      if (reads[i].ready <= tb_cycle) begin
        ready.push_back(i);
        if (oldest < 0 || reads[i].ready < reads[oldest].ready) oldest = i;
      end
    end
    if (ready.size() == 0) return -1;
    if (tb_mem_cfg.interleave && !tb_mem_cfg.measure)
      return ready[$urandom_range(0, ready.size()-1)];
    return oldest;
  endfunction

  // ---- Write address and data ----
  function automatic void take_write_address();
    wr_burst_t b;
    check_burst("write", awaddr, awlen, awsize, awburst, awcache);
    if (awlock || awprot != 0 || awqos != 0)
      protocol_error($sformatf("write lock %0d prot %0d qos %0d", awlock, awprot, awqos));
    if (awid > 1) protocol_error($sformatf("write ID %0d, neither result nor append", awid));
    if (writes_open >= MAX_WRITES) protocol_error("more than 8 writes outstanding");
    writes_open++;
    if (tb_cov != null) tb_cov.sample_write_issue(writes_open);
    b.id = awid;
    b.addr = awaddr;
    b.beats = awlen + 1;
    b.got = 0;
    aw_queue.push_back(b);
  endfunction

  function automatic void match_write_data();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      wr_beat_t beat = w_queue.pop_front();
      int       k = aw_queue[0].got;
      aw_queue[0].data[k] = beat.data;
      aw_queue[0].strb[k] = beat.strb;
      if (k == 0 && aw_queue[0].addr[5:0] != 0 &&
          (beat.strb & ((64'd1 << aw_queue[0].addr[5:0]) - 1)) != 0)
        protocol_error($sformatf("write at %h strobes bytes below its address", aw_queue[0].addr));
      aw_queue[0].got++;
      if (beat.last != (aw_queue[0].got == aw_queue[0].beats))
        protocol_error(
            $sformatf(
            "write at %h: WLAST on beat %0d of %0d", aw_queue[0].addr, k + 1, aw_queue[0].beats));
      if (beat.last || aw_queue[0].got == aw_queue[0].beats) begin
        wr_resp_t r;
        r.burst = aw_queue.pop_front();
        r.resp  = 2'b00;
        for (int n = 0; n < r.burst.beats; n++)
        if (tb_mem.wr_err.exists((r.burst.addr >> 6) + n)) r.resp = percent(25) ? 2'b11 : 2'b10;
        r.ready = tb_cycle - 1 + (tb_mem_cfg.measure ? 200 :
                                  $urandom_range(tb_mem_cfg.b_delay_min, tb_mem_cfg.b_delay_max));
        if (tb_cov != null) begin
          tb_cov.sample_write_resp(r.resp);
          if (r.ready > tb_cycle) tb_cov.sample_stall(4);
        end
        r.applied = 1'b0;
        b_queue.push_back(r);
      end
    end
  endfunction

  // Earliest ready response whose ID has no older response waiting
  function automatic int pick_response();
    int best = -1;
    foreach (b_queue[i]) begin
      bit older_same_id = 0;
      for (int k = 0; k < i; k++) if (b_queue[k].burst.id == b_queue[i].burst.id) older_same_id = 1;
      if (!older_same_id && b_queue[i].ready <= tb_cycle &&
          (best < 0 || b_queue[i].ready < b_queue[best].ready))
        best = i;
    end
    return best;
  endfunction

  // Write data lands when its response is given, not before
  function automatic void apply_write(int index);
    wr_burst_t b = b_queue[index].burst;
    if (b_queue[index].applied) return;
    b_queue[index].applied = 1'b1;
    if (b_queue[index].resp != 2'b00) return;
    for (int k = 0; k < b.beats; k++)
    tb_mem.write_line({b.addr[47:6], 6'h00} + 64 * k, b.data[k], b.strb[k]);
  endfunction

  function automatic bit [47:0] first_strobed(wr_burst_t b);
    for (int byte_index = 0; byte_index < 64; byte_index++)
    if (b.strb[0][byte_index]) return {b.addr[47:6], 6'h00} + byte_index;
    return b.addr;
  endfunction

  // ---- Clocked behaviour ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      current = -1;
      b_current = -1;
      writes_open = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rresp <= '0;
      rdata <= '0;
      bid <= '0;
      bresp <= '0;
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
    end else begin
      // Valid held with a stable payload until ready
      if (ar_wait_q && (!arvalid || ar_payload !== ar_payload_q))
        protocol_error("read address withdrawn or changed before ready");
      if (aw_wait_q && (!awvalid || aw_payload !== aw_payload_q))
        protocol_error("write address withdrawn or changed before ready");
      if (w_wait_q && (!wvalid || w_payload !== w_payload_q))
        protocol_error("write data withdrawn or changed before ready");
      if (tb_cov != null) begin
        if (arvalid && !arready) tb_cov.sample_stall(0);
        if (awvalid && !awready) tb_cov.sample_stall(2);
        if (wvalid && !wready) tb_cov.sample_stall(3);
      end
      ar_wait_q <= arvalid && !arready;
      aw_wait_q <= awvalid && !awready;
      w_wait_q <= wvalid && !wready;
      ar_payload_q <= ar_payload;
      aw_payload_q <= aw_payload;
      w_payload_q <= w_payload;

      // Transfers of the cycle that ends here
      if (arvalid && arready) take_read();
      if (awvalid && awready) take_write_address();
      if (wvalid && wready) w_queue.push_back('{wdata, wstrb, wlast});
      match_write_data();

      if (rvalid && rready) begin
        reads[current].sent++;
        if (reads[current].sent == reads[current].beats) begin
          tb_log.read_ends.push_back('{reads[current].addr, reads[current].beats, reads[current].id,
                                      tb_cycle});
          reads.delete(current);
          current = -1;
        end
      end
      if (bvalid && bready) begin
        automatic wr_resp_t r = b_queue[b_current];
        tb_log.writes.push_back('{r.burst.addr, r.burst.beats, r.burst.id, r.resp, tb_cycle,
                                first_strobed(r.burst), r.burst.data[0], r.burst.strb[0]});
        tb_log.writes_total++;
        tb_log.last_write_cycle = tb_cycle;
        b_queue.delete(b_current);
        b_current = -1;
        writes_open--;
      end

      // Read data, held while refused
      if (!(rvalid && !rready)) begin
        if (current < 0 || (tb_mem_cfg.interleave && !tb_mem_cfg.measure)) current = pick_read();
        if (current >= 0 && percent(tb_mem_cfg.r_gap)) begin
          if (tb_cov != null) tb_cov.sample_stall(1);
          rvalid <= 1'b0;
        end else if (current >= 0) begin
          automatic int k = reads[current].sent;
          automatic bit [47:0] line = reads[current].addr + 64 * k;
          rvalid <= 1'b1;
          rid <= reads[current].id;
          rdata <= tb_late_line.exists(line >> 6) ? tb_mem.read_line(line) :
              reads[current].data[k];
          rresp <= reads[current].resp[k];
          rlast <= k == reads[current].beats - 1;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // Write response
      if (b_current < 0) begin
        b_current = pick_response();
        if (b_current >= 0) apply_write(b_current);
      end
      if (b_current >= 0 && !(bvalid && !bready)) begin
        bvalid <= 1'b1;
        bid <= b_queue[b_current].burst.id;
        bresp <= b_queue[b_current].resp;
      end else if (b_current < 0) begin
        bvalid <= 1'b0;
      end

      // Ready for the next cycle
      arready <= !tb_mem_cfg.ar_hold && !percent(tb_mem_cfg.ar_stall);
      awready <= !percent(tb_mem_cfg.aw_stall);
      wready  <= !percent(tb_mem_cfg.w_stall);
    end
  end

endmodule
