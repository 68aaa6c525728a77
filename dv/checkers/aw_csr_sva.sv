// ============================================================================
// aw_csr_sva.sv : register port, job lifecycle and ring checker
// ============================================================================

module aw_csr_sva #(
    parameter VARIANT = 0
) (
    input logic         clk,
    input logic         rst_n,
    // AXI4-Lite
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 11:0] s_axil_awaddr,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 11:0] s_axil_araddr,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    // Descriptor reads
    input logic         csr_rd_valid,
    input logic         fetch_rd_ready,
    input logic [ 47:0] csr_rd_addr,
    input logic [  4:0] csr_rd_beats,
    input logic [  1:0] csr_rd_ctx,
    input logic         csr_rd_urgent,
    input logic [  7:0] csr_rd_user,
    input logic         fetch_rd_valid,
    input logic [511:0] fetch_rd_data,
    input logic         fetch_rd_err,
    input logic         fetch_rd_last,
    input logic [  1:0] fetch_rd_ctx,
    input logic [  8:0] csr_kv_heads,
    input logic [  5:0] csr_kv_inflight,
    // Start and end
    input logic         csr_start_valid,
    input logic [  1:0] csr_start_ctx,
    input logic         csr_start_urgent,
    input logic         csr_start_merge,
    input logic         csr_start_alone,
    input logic [511:0] csr_start_desc,
    input logic [  3:0] csr_urgent_accept,
    input logic         sched_end_valid,
    input logic         csr_end_ready,
    input logic [  1:0] sched_end_ctx,
    input logic [  1:0] sched_end_status,
    input logic [ 14:0] sched_end_pages,
    input logic [  2:0] sched_end_mode,
    // Tickets and records
    input logic         csr_tkt_valid,
    input logic         out_tkt_ready,
    input logic [  1:0] csr_tkt_ctx,
    input logic [  2:0] csr_tkt_mode,
    input logic [ 47:0] csr_tkt_out_addr,
    input logic [ 47:0] csr_tkt_rec_addr,
    input logic [127:0] csr_tkt_record,
    input logic         out_rec_done,
    input logic [  1:0] out_rec_done_ctx,
    // Ring state inside the unit
    input logic [ 47:0] regs_uring_base,
    input logic [  3:0] regs_uring_size,
    input logic [ 15:0] regs_uring_prod,
    input logic [ 47:0] regs_bring_base,
    input logic [  3:0] regs_bring_size,
    input logic [ 15:0] regs_bring_prod,
    input logic [ 15:0] ring_uring_cons,
    input logic [ 15:0] ring_bring_cons,
    input logic [ 47:0] regs_cring_base,
    input logic [  3:0] regs_cring_size,
    input logic [ 15:0] regs_cring_cons,
    input logic [ 15:0] cring_prod,
    input logic [ 15:0] cring_reserved,
    input logic [  3:0] ring_busy
);

  localparam int CTX = 4;

  // ---- Descriptor check ----
  // Written from the descriptor check list, independently of the RTL.
  function automatic logic addr_fault(logic [63:0] addr, int align);
    return (addr[63:48] != 16'd0) || ((addr & ((64'd1 << align) - 64'd1)) != 64'd0);
  endfunction

  function automatic logic desc_fault(logic [511:0] d, logic [8:0] heads);
    logic [20:0] len;
    logic app, tree, field_fault, addr_bad;
    len  = d[84:64];
    tree = d[86];
    app  = d[87];
    // Merge job: K in LEN, the list at QADDR, the result area at OUTADDR
    if (d[85]) begin
      return (len == 21'd0) || (len > 21'd64) || app || tree || ({1'b0, d[95:88]} >= heads) ||
          addr_fault(d[191:128], 6) || addr_fault(d[447:384], 6);
    end
    field_fault = (len > 21'd1048576) || (len == 21'd0 && app) || (len == 21'd0 && tree) ||
        ({1'b0, d[95:88]} >= heads) || (d[126:119] == 8'hFF);
    addr_bad = addr_fault(d[191:128], 6);
    addr_bad |= addr_fault(d[255:192], 6);
    addr_bad |= addr_fault(d[383:320], 7);
    addr_bad |= addr_fault(d[447:384], 6);
    if (VARIANT != 0) addr_bad |= addr_fault(d[319:256], 6);
    if (app) addr_bad |= addr_fault(d[511:448], 6);
    return field_fault || addr_bad;
  endfunction

  function automatic logic [47:0] slot_address(logic [47:0] base, logic [15:0] index,
                                               logic [3:0] size, int shift);
    logic [15:0] mask;
    mask = (16'd1 << size) - 16'd1;
    return base + (48'(index & mask) << shift);
  endfunction

  // ---- Transfers ----
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;
  wire rd_fire = csr_rd_valid && fetch_rd_ready;
  wire end_fire = sched_end_valid && csr_end_ready;
  wire tkt_fire = csr_tkt_valid && out_tkt_ready;

  wire [63:0] rd_payload = {csr_rd_addr, csr_rd_beats, csr_rd_ctx, csr_rd_urgent, csr_rd_user};
  wire [21:0] end_payload = {sched_end_ctx, sched_end_status, sched_end_pages, sched_end_mode};
  wire [228:0] tkt_payload = {
    csr_tkt_ctx, csr_tkt_mode, csr_tkt_out_addr, csr_tkt_rec_addr, csr_tkt_record
  };

  // ---- Shadow of every job ----
  // A context is in flight from its descriptor read to its posted record.
  logic started = 1'b0;
  int aw_open, w_open, ar_open;
  logic [CTX-1:0] inflight, fetching, desc_ok, urgent, begun, ended, own_end, ticketed, merge;
  logic [CTX-1:0] older[CTX];
  logic [511:0] desc[CTX];
  logic [15:0] ring_index[CTX];
  logic [15:0] uring_issue, bring_issue;
  logic [1:0] end_status[CTX];
  logic [14:0] end_pages[CTX];
  logic [2:0] end_mode[CTX];
  logic [1:0] end_order[CTX];
  int end_count;
  logic [1:0] tkt_order[CTX];
  int tkt_count;
  logic [31:0] cycle_count = '0;
  logic [31:0] accept_cycle[CTX];

  function automatic logic dependent(int a, int b);
    return (desc[a][63:32] == desc[b][63:32]) && (desc[a][95:88] == desc[b][95:88]) &&
        (desc[a][87] || desc[b][87]);
  endfunction



  always @(posedge clk) begin
    started <= 1'b1;
    cycle_count <= cycle_count + 32'd1;
    if (!rst_n) begin
      aw_open <= 0;
      w_open <= 0;
      ar_open <= 0;
      inflight <= '0;
      fetching <= '0;
      desc_ok <= '0;
      urgent <= '0;
      begun <= '0;
      ended <= '0;
      own_end <= '0;
      ticketed <= '0;
      merge <= '0;
      end_count <= 0;
      tkt_count <= 0;
      uring_issue <= '0;
      bring_issue <= '0;
      for (int c = 0; c < CTX; c++) older[c] <= '0;
    end else begin
      aw_open <= aw_open + int'(aw_fire) - int'(b_fire);
      w_open  <= w_open + int'(w_fire) - int'(b_fire);
      ar_open <= ar_open + int'(ar_fire) - int'(r_fire);
      if (rd_fire) begin
        inflight[csr_rd_ctx] <= 1'b1;
        fetching[csr_rd_ctx] <= 1'b1;
        urgent[csr_rd_ctx] <= csr_rd_urgent;
        begun[csr_rd_ctx] <= 1'b0;
        ended[csr_rd_ctx] <= 1'b0;
        own_end[csr_rd_ctx] <= 1'b0;
        ticketed[csr_rd_ctx] <= 1'b0;
        merge[csr_rd_ctx] <= 1'b0;
        ring_index[csr_rd_ctx] <= csr_rd_urgent ? uring_issue : bring_issue;
        if (csr_rd_urgent) uring_issue <= uring_issue + 16'd1;
        else bring_issue <= bring_issue + 16'd1;
        accept_cycle[csr_rd_ctx] <= cycle_count;
        for (int c = 0; c < CTX; c++) older[c][csr_rd_ctx] <= 1'b0;
        older[csr_rd_ctx] <= inflight;
      end
      if (fetch_rd_valid) begin
        fetching[fetch_rd_ctx] <= 1'b0;
        desc_ok[fetch_rd_ctx] <= !fetch_rd_err;
        desc[fetch_rd_ctx] <= fetch_rd_data;
        merge[fetch_rd_ctx] <= !fetch_rd_err && fetch_rd_data[85];
        // The unit ends a bad or unreadable descriptor on its own.
        if (fetch_rd_err || desc_fault(fetch_rd_data, csr_kv_heads)) begin
          own_end[fetch_rd_ctx] <= 1'b1;
          end_status[fetch_rd_ctx] <= fetch_rd_err ? 2'd2 : 2'd3;
          end_pages[fetch_rd_ctx] <= '0;
          end_mode[fetch_rd_ctx] <= 3'd0;
        end
      end
      if (csr_start_valid) begin
        begun[csr_start_ctx] <= 1'b1;
      end
      if (end_fire) begin
        ended[sched_end_ctx] <= 1'b1;
        end_status[sched_end_ctx] <= sched_end_status;
        end_pages[sched_end_ctx] <= sched_end_pages;
        end_mode[sched_end_ctx] <= sched_end_mode;
      end
      // Order of scheduler ends still waiting for their tickets
      begin : end_queue
        logic [1:0] order[CTX];
        int n;
        n = 0;
        for (int i = 0; i < end_count; i++) begin
          if (!(tkt_fire && !own_end[csr_tkt_ctx] && i == 0)) begin
            order[n] = end_order[i];
            n++;
          end
        end
        if (end_fire) begin
          order[n] = sched_end_ctx;
          n++;
        end
        for (int i = 0; i < n; i++) end_order[i] <= order[i];
        end_count <= n;
      end
      // Order of tickets still waiting for their records
      begin : ticket_queue
        logic [1:0] order[CTX];
        int n;
        n = 0;
        for (int i = 0; i < tkt_count; i++) begin
          if (!(out_rec_done && i == 0)) begin
            order[n] = tkt_order[i];
            n++;
          end
        end
        if (tkt_fire) begin
          order[n] = csr_tkt_ctx;
          n++;
        end
        for (int i = 0; i < n; i++) tkt_order[i] <= order[i];
        tkt_count <= n;
      end
      if (tkt_fire) begin
        ticketed[csr_tkt_ctx] <= 1'b1;
      end
      if (out_rec_done) begin
        inflight[out_rec_done_ctx] <= 1'b0;
      end
    end
  end

  // ---- Previous cycle ----
  // live keeps every comparison with the previous cycle away from reset. It
  // holds the sampled rst_n as well, because disable iff reads the current
  // value, which a release in the same time step has already raised.
  logic run_q = 1'b0;
  logic [15:0] uring_cons_q, bring_cons_q, cring_prod_q, cring_reserved_q;
  logic [15:0] uring_issue_q, bring_issue_q;
  logic urgent_beat_q, urgent_beat_qq, bulk_beat_q, bulk_beat_qq, cring_room_q;
  logic [CTX-1:0] inflight_q;
  logic [1:0] done_q = '0;
  logic [1:0] done_ctx_q[2];
  logic b_wait_q, r_wait_q, aw_wait_q, w_wait_q, ar_wait_q, rd_wait_q, end_wait_q, tkt_wait_q;
  logic [ 1:0] bresp_q;
  logic [33:0] r_payload_q;
  logic [11:0] awaddr_q, araddr_q;
  logic [35:0] w_payload_q;
  logic [63:0] rd_payload_q;
  logic [21:0] end_payload_q;
  logic [228:0] tkt_payload_q;

  wire live = rst_n && run_q;

  always @(posedge clk) begin
    run_q            <= rst_n;
    uring_cons_q     <= ring_uring_cons;
    bring_cons_q     <= ring_bring_cons;
    cring_prod_q     <= cring_prod;
    cring_reserved_q <= cring_reserved;
    uring_issue_q    <= uring_issue;
    bring_issue_q    <= bring_issue;
    urgent_beat_q    <= fetch_rd_valid && urgent[fetch_rd_ctx];
    urgent_beat_qq   <= urgent_beat_q;
    bulk_beat_q      <= fetch_rd_valid && !urgent[fetch_rd_ctx];
    bulk_beat_qq     <= bulk_beat_q;
    cring_room_q     <= {1'b0, 16'(cring_reserved - regs_cring_cons)} < (17'd1 << regs_cring_size);
    inflight_q       <= inflight;
    done_q           <= {done_q[0], rst_n && out_rec_done};
    done_ctx_q[0]    <= out_rec_done_ctx;
    done_ctx_q[1]    <= done_ctx_q[0];
    b_wait_q         <= s_axil_bvalid && !s_axil_bready;
    r_wait_q         <= s_axil_rvalid && !s_axil_rready;
    aw_wait_q        <= s_axil_awvalid && !s_axil_awready;
    w_wait_q         <= s_axil_wvalid && !s_axil_wready;
    ar_wait_q        <= s_axil_arvalid && !s_axil_arready;
    rd_wait_q        <= csr_rd_valid && !fetch_rd_ready;
    end_wait_q       <= sched_end_valid && !csr_end_ready;
    tkt_wait_q       <= csr_tkt_valid && !out_tkt_ready;
    bresp_q          <= s_axil_bresp;
    r_payload_q      <= {s_axil_rdata, s_axil_rresp};
    awaddr_q         <= s_axil_awaddr;
    araddr_q         <= s_axil_araddr;
    w_payload_q      <= {s_axil_wdata, s_axil_wstrb};
    rd_payload_q     <= rd_payload;
    end_payload_q    <= end_payload;
    tkt_payload_q    <= tkt_payload;
  end

  // Kept as plain signals, because an assertion samples these but not the
  // globals that a function reads.
  logic start_parked;
  int   bulk_jobs;
  logic [CTX-1:0] parked;
  logic [CTX-1:0] uring_passed, bring_passed;

  always_comb begin
    start_parked = 1'b0;
    bulk_jobs = 0;
    for (int k = 0; k < CTX; k++) begin
      if (older[csr_start_ctx][k] && inflight[k] && (fetching[k] || (desc_ok[k] && dependent(
              csr_start_ctx, k
          )))) begin
        start_parked = 1'b1;
      end
      bulk_jobs += int'(inflight[k] && !urgent[k]);
    end
    // Contexts awaiting a beat whose index the consumer index has passed
    for (int c = 0; c < CTX; c++) begin
      uring_passed[c] = inflight[c] && fetching[c] && urgent[c] &&
          16'(ring_index[c] - ring_uring_cons) >= 16'(uring_issue - ring_uring_cons);
      bring_passed[c] = inflight[c] && fetching[c] && !urgent[c] &&
          16'(ring_index[c] - ring_bring_cons) >= 16'(bring_issue - ring_bring_cons);
    end
    for (int c = 0; c < CTX; c++) begin
      parked[c] = 1'b0;
      for (int k = 0; k < CTX; k++) begin
        if (inflight[c] && !fetching[c] && desc_ok[c] && !own_end[c] && !begun[c] &&
            older[c][k] && inflight[k] && !fetching[k] && desc_ok[k] && dependent(c, k)) begin
          parked[c] = 1'b1;
        end
      end
    end
  end

  // ---- Urgent acceptance history ----
  // The unit sees an end of its own and a parked job a cycle after this
  // shadow does, and a released job a cycle later, so each rule below
  // allows that cycle.
  logic [CTX-1:0] accept_q, urgent_rd_q, parked_q, parked_qq, own_end_q, merge_q;

  always @(posedge clk) begin
    accept_q    <= csr_urgent_accept;
    urgent_rd_q <= (rd_fire && csr_rd_urgent) ? (CTX'(1) << csr_rd_ctx) : '0;
    parked_q    <= parked;
    parked_qq   <= parked_q;
    own_end_q   <= own_end;
    merge_q     <= merge;
  end

  wire [47:0] rec_addr_expected = slot_address(
      regs_cring_base, cring_reserved_q, regs_cring_size, 4
  );

  wire [47:0] rd_addr_expected = csr_rd_urgent ?
      slot_address(regs_uring_base, uring_issue, regs_uring_size, 6) :
      slot_address(regs_bring_base, bring_issue, regs_bring_size, 6);

  // The entry was reserved in the previous cycle
  wire [31:0] cycles_expected = cycle_count - 32'd1 - accept_cycle[csr_tkt_ctx];

  // ---- Register port in reset ----
  a_axil_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("aw_csr: register port open in reset");

  // ---- Register port handshakes ----
  a_axil_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && b_wait_q |-> s_axil_bvalid && s_axil_bresp == bresp_q)
  else $error("aw_csr: write response withdrawn before bready");

  a_axil_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && r_wait_q |-> s_axil_rvalid && {s_axil_rdata, s_axil_rresp} == r_payload_q)
  else $error("aw_csr: read response withdrawn or changed before rready");

  a_axil_b_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open > 0 && w_open > 0)
  else $error("aw_csr: write response without a write");

  a_axil_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open > 0)
  else $error("aw_csr: read response without a read");

  a_axil_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00))
  else $error("aw_csr: response other than OKAY");

  a_axil_aw_held_by_master :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && aw_wait_q |-> s_axil_awvalid && s_axil_awaddr == awaddr_q)
  else $error("aw_csr: master withdrew or changed awaddr before awready");

  a_axil_w_held_by_master :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && w_wait_q |-> s_axil_wvalid && {s_axil_wdata, s_axil_wstrb} == w_payload_q)
  else $error("aw_csr: master withdrew or changed write data before wready");

  a_axil_ar_held_by_master :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && ar_wait_q |-> s_axil_arvalid && s_axil_araddr == araddr_q)
  else $error("aw_csr: master withdrew or changed araddr before arready");

  // ---- Descriptor reads ----
  a_rd_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |->
      !csr_rd_valid && !csr_start_valid && !csr_tkt_valid && !csr_end_ready)
  else $error("aw_csr: request or ready raised in reset");

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && rd_wait_q |-> csr_rd_valid && rd_payload == rd_payload_q)
  else $error("aw_csr: descriptor read withdrawn or changed before ready");

  a_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_rd_valid |-> csr_rd_beats == 5'd1 && csr_rd_addr[5:0] == 6'd0)
  else $error("aw_csr: descriptor read is not one aligned beat");

  a_rd_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> csr_rd_addr == rd_addr_expected)
  else $error("aw_csr: descriptor read at %h, expected the next slot at %h",
              $sampled(csr_rd_addr), $sampled(rd_addr_expected));

  a_rd_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fire |-> (csr_rd_urgent ? regs_uring_prod != uring_issue : regs_bring_prod != bring_issue))
  else $error("aw_csr: descriptor read of a ring that holds no work");

  a_rd_free_context :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !inflight[csr_rd_ctx])
  else $error("aw_csr: descriptor read into context %0d, which holds a job", csr_rd_ctx);

  a_rd_bulk_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire && !csr_rd_urgent |-> bulk_jobs < 3)
  else $error("aw_csr: fourth bulk job accepted");

  a_rd_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_rd_valid |-> inflight[fetch_rd_ctx] && fetching[fetch_rd_ctx] && fetch_rd_last)
  else $error("aw_csr: descriptor beat for context %0d, which awaits none", fetch_rd_ctx);

  // ---- Ring indices ----
  a_ring_cons_reset :
  assert property (@(posedge clk) started && !rst_n |->
      ring_uring_cons == 16'd0 && ring_bring_cons == 16'd0)
  else $error("aw_csr: consumer index other than 0 in reset");

  // A consumer index moves two cycles after a beat of its ring, forward and
  // never past the next entry to be read.
  a_uring_cons_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && ring_uring_cons != uring_cons_q |-> urgent_beat_qq &&
      16'(ring_uring_cons - uring_cons_q) <= 16'(uring_issue_q - uring_cons_q))
  else $error("aw_csr: urgent consumer index moved from %h to %h without a beat, or past %h",
              $sampled(uring_cons_q), $sampled(ring_uring_cons), $sampled(uring_issue_q));

  a_bring_cons_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && ring_bring_cons != bring_cons_q |-> bulk_beat_qq &&
      16'(ring_bring_cons - bring_cons_q) <= 16'(bring_issue_q - bring_cons_q))
  else $error("aw_csr: bulk consumer index moved from %h to %h without a beat, or past %h",
              $sampled(bring_cons_q), $sampled(ring_bring_cons), $sampled(bring_issue_q));

  a_uring_cons_returned :
  assert property (@(posedge clk) disable iff (!rst_n) uring_passed == '0)
  else $error("aw_csr: URING_CONS %h passed the unanswered read of context %b",
              $sampled(ring_uring_cons), $sampled(uring_passed));

  a_bring_cons_returned :
  assert property (@(posedge clk) disable iff (!rst_n) bring_passed == '0)
  else $error("aw_csr: BRING_CONS %h passed the unanswered read of context %b",
              $sampled(ring_bring_cons), $sampled(bring_passed));

  a_cring_prod_behind_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) 16'(cring_reserved - cring_prod) <= 16'd4)
  else $error("aw_csr: completion producer index passed the reserved index");

  a_cring_prod_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && cring_prod != cring_prod_q |-> cring_prod == cring_prod_q + 16'd1)
  else $error("aw_csr: completion producer index jumped");

  a_cring_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && cring_reserved != cring_reserved_q |-> cring_room_q)
  else $error("aw_csr: completion entry reserved in a full ring");

  // ---- Start ----
  a_start_runnable :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_start_valid |-> inflight[csr_start_ctx] && !fetching[csr_start_ctx] &&
      desc_ok[csr_start_ctx] && !own_end[csr_start_ctx] && !begun[csr_start_ctx])
  else $error("aw_csr: start for context %0d, which is not waiting to start", csr_start_ctx);

  a_start_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) csr_start_valid |-> !start_parked)
  else $error("aw_csr: start of context %0d before an earlier dependent job", csr_start_ctx);

  a_start_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_start_valid |->
      csr_start_desc == desc[csr_start_ctx] && csr_start_urgent == urgent[csr_start_ctx] &&
      csr_start_merge == desc[csr_start_ctx][85])
  else $error("aw_csr: start payload differs from the descriptor read");

  // A start is alone when no other context held a job as it was chosen
  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_start_valid |->
      csr_start_alone == (($past(ring_busy) & ~(4'b0001 << csr_start_ctx)) == 4'b0000))
  else $error("aw_csr: start of context %0d alone is %b beside busy contexts %b", csr_start_ctx,
              csr_start_alone, $past(ring_busy));

  // ---- Tree jobs ----
  a_start_tree :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_start_valid && csr_start_desc[86] |-> !csr_start_merge && csr_start_desc[84:64] != 21'd0)
  else $error("aw_csr: start of context %0d with TREE set and LEN 0 or KIND set", csr_start_ctx);

  // ---- Urgent acceptance ----
  a_accept_at_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      live |-> (urgent_rd_q & ~csr_urgent_accept) == '0)
  else $error("aw_csr: urgent descriptor read of context %b not shown as accepted",
              $sampled(urgent_rd_q));

  a_accept_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      live |-> (csr_urgent_accept & ~accept_q & ~(urgent_rd_q | parked_q | parked_qq)) == '0)
  else $error("aw_csr: urgent acceptance of context %b rose without an urgent descriptor read",
              $sampled(csr_urgent_accept & ~accept_q));

  // A merge job drops the acceptance once its descriptor is known, as a
  // job ended by the unit does, because it has no KV burst to wait for.
  a_accept_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (csr_urgent_accept & ~(inflight & urgent & ~begun & ~(own_end & own_end_q) &
                             ~(merge & merge_q) & ~(parked & parked_q))) == '0)
  else $error("aw_csr: urgent acceptance of context %b, which holds no unstarted urgent job",
              $sampled(csr_urgent_accept));

  // ---- Ends ----
  a_end_of_started_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_fire |-> inflight[sched_end_ctx] && begun[sched_end_ctx] && !ended[sched_end_ctx])
  else $error("aw_csr: end taken for context %0d, which runs no started job", sched_end_ctx);

  a_end_held_by_sched :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && end_wait_q |-> sched_end_valid && end_payload == end_payload_q)
  else $error("aw_csr: end withdrawn or changed before ready");

  // ---- Tickets ----
  a_tkt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && tkt_wait_q |-> csr_tkt_valid && tkt_payload == tkt_payload_q)
  else $error("aw_csr: ticket withdrawn or changed before ready");

  a_tkt_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tkt_fire |-> inflight[csr_tkt_ctx] && !ticketed[csr_tkt_ctx] &&
      (ended[csr_tkt_ctx] || own_end[csr_tkt_ctx] && !fetching[csr_tkt_ctx]))
  else $error("aw_csr: ticket for context %0d without one pending end", csr_tkt_ctx);

  a_tkt_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tkt_fire && !own_end[csr_tkt_ctx] |-> end_count > 0 && end_order[0] == csr_tkt_ctx)
  else $error("aw_csr: ticket for context %0d overtakes an earlier end", csr_tkt_ctx);

  a_tkt_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      tkt_fire |->
      csr_tkt_mode == end_mode[csr_tkt_ctx] &&
      csr_tkt_record[31:0] == (desc_ok[csr_tkt_ctx] ? desc[csr_tkt_ctx][31:0] : 32'd0) &&
      csr_tkt_record[33:32] == end_status[csr_tkt_ctx] &&
      csr_tkt_record[35:34] == 2'd0 && csr_tkt_record[36] == urgent[csr_tkt_ctx] &&
      csr_tkt_record[47:37] == 11'd0 && csr_tkt_record[63:48] == ring_index[csr_tkt_ctx] &&
      csr_tkt_record[79:64] == {1'b0, end_pages[csr_tkt_ctx]} &&
      (csr_tkt_record[95:80] == 16'd0 ||
       (VARIANT != 0 && !own_end[csr_tkt_ctx] && !merge[csr_tkt_ctx])) &&
      csr_tkt_out_addr == desc[csr_tkt_ctx][431:384])
  else $error("aw_csr: ticket fields of context %0d differ from its job", csr_tkt_ctx);

  a_tkt_rec_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && cring_reserved != cring_reserved_q |->
      csr_tkt_valid && csr_tkt_rec_addr == rec_addr_expected)
  else $error("aw_csr: ticket record address is not the reserved entry");

  a_tkt_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && cring_reserved != cring_reserved_q |->
      csr_tkt_valid && csr_tkt_record[127:96] == cycles_expected)
  else
    $error("aw_csr: record CYCLES %0d of context %0d, expected %0d",
           $sampled(csr_tkt_record[127:96]), $sampled(csr_tkt_ctx), $sampled(cycles_expected));

  // ---- Records ----
  a_done_in_ticket_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rec_done |-> tkt_count > 0 && tkt_order[0] == out_rec_done_ctx)
  else $error("aw_csr: record done for context %0d out of ticket order", out_rec_done_ctx);

  a_done_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && done_q[1] |-> !ring_busy[done_ctx_q[1]])
  else $error("aw_csr: context %0d not freed after its record", done_ctx_q[1]);

  a_busy_tracks_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      live |-> (inflight & ~ring_busy) == '0 && (ring_busy & ~(inflight | inflight_q)) == '0)
  else $error("aw_csr: STATUS.BUSY %b differs from the jobs in flight %b", ring_busy, inflight);

endmodule
