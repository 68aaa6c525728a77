// ============================================================================
// tb_aw_csr_ring.sv : Ring wraps, slot reuse and descriptor checks of aw_csr
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_csr_ring;

  // ---- Register offsets ----
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_INT_STATUS = 12'h010;
  localparam bit [11:0] REG_INT_ENABLE = 12'h014;
  localparam bit [11:0] REG_ERR_STATUS = 12'h018;
  localparam bit [11:0] REG_URING_BASE_LO = 12'h040;
  localparam bit [11:0] REG_URING_BASE_HI = 12'h044;
  localparam bit [11:0] REG_URING_SIZE = 12'h048;
  localparam bit [11:0] REG_URING_PROD = 12'h04C;
  localparam bit [11:0] REG_URING_CONS = 12'h050;
  localparam bit [11:0] REG_BRING_OFFSET = 12'h020;
  localparam bit [11:0] REG_CRING_BASE_LO = 12'h080;
  localparam bit [11:0] REG_CRING_BASE_HI = 12'h084;
  localparam bit [11:0] REG_CRING_SIZE = 12'h088;
  localparam bit [11:0] REG_CRING_PROD = 12'h08C;
  localparam bit [11:0] REG_CRING_CONS = 12'h090;
  localparam bit [11:0] REG_CNT_ACCEPTED = 12'h0A0;
  localparam bit [11:0] REG_CNT_COMPLETED = 12'h0A4;
  localparam bit [11:0] REG_CNT_FAILED = 12'h0A8;
  localparam bit [11:0] REG_CNT_PAGES = 12'h0AC;

  // ---- Rings: index 0 bulk, 1 urgent, as the record's RING bit ----
  localparam int BULK = 0;
  localparam int URGENT = 1;
  localparam int CRING_LOG2 = 2;
  localparam bit [47:0] RING_BASE[2] = '{48'h0000_1234_5000, 48'h0000_00AB_C000};
  localparam bit [47:0] CRING_BASE = 48'h0000_7000_0F00;

  // ---- Run length ----
  // Every submission ring passes 65,535 to 0 once and the completion ring
  // twice. The last index before each wrap is held for the checks there.
  localparam int JOBS = 65536 + 1024;
  localparam int WRAP_HOLD = 65534;
  localparam int RECORDS = 2 * JOBS;
  localparam int FULL_HOLD_CYCLES = 400;
  localparam int DRAIN_CYCLES = 20000;
  localparam longint MAX_CYCLES = 4000000;

  // ---- Slot reuse run ----
  localparam int HOLD_CYCLES = 300;
  localparam int RELEASE_CYCLES = 2000;
  localparam int READ_WAIT_CYCLES = 200;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  // ---- Record fields ----
  localparam bit [1:0] ST_OK = 2'd0;
  localparam bit [1:0] ST_FAULT = 2'd1;
  localparam bit [1:0] ST_BUSERR = 2'd2;
  localparam bit [1:0] ST_BADDESC = 2'd3;
  localparam bit [2:0] MODE_NONE = 3'd0;
  localparam bit [2:0] MODE_ZERO = 3'd1;
  localparam bit [2:0] MODE_PV = 3'd2;
  localparam bit [2:0] MODE_MERGE = 3'd4;

  int ring_log2[2] = '{3, 2};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("%0t ERROR: %s", $time, text);
  endfunction

  // ==========================================================================
  // ---- DUT ----
  // ==========================================================================
  logic           rst_n = 1'b0;
  logic           s_axil_awvalid = 1'b0;
  logic           s_axil_awready;
  logic   [ 11:0] s_axil_awaddr = '0;
  logic           s_axil_wvalid = 1'b0;
  logic           s_axil_wready;
  logic   [ 31:0] s_axil_wdata = '0;
  logic   [  3:0] s_axil_wstrb = '0;
  logic           s_axil_bvalid;
  logic           s_axil_bready = 1'b0;
  logic   [  1:0] s_axil_bresp;
  logic           s_axil_arvalid = 1'b0;
  logic           s_axil_arready;
  logic   [ 11:0] s_axil_araddr = '0;
  logic           s_axil_rvalid;
  logic           s_axil_rready = 1'b0;
  logic   [ 31:0] s_axil_rdata;
  logic   [  1:0] s_axil_rresp;
  logic           irq;
  logic           csr_rd_valid;
  logic           fetch_rd_ready = 1'b0;
  logic   [ 47:0] csr_rd_addr;
  logic   [  4:0] csr_rd_beats;
  logic   [  1:0] csr_rd_ctx;
  logic           csr_rd_urgent;
  logic   [  7:0] csr_rd_user;
  logic           fetch_rd_valid = 1'b0;
  logic   [511:0] fetch_rd_data = '0;
  logic           fetch_rd_err = 1'b0;
  logic   [  1:0] fetch_rd_ctx = '0;
  logic   [ 47:0] csr_kv_base;
  logic   [  8:0] csr_kv_heads;
  logic   [  5:0] csr_kv_inflight;
  logic           csr_start_valid;
  logic   [  1:0] csr_start_ctx;
  logic           csr_start_urgent;
  logic           csr_start_merge;
  logic           csr_start_alone;
  logic   [511:0] csr_start_desc;
  logic           sched_end_valid = 1'b0;
  logic           csr_end_ready;
  logic   [  1:0] sched_end_ctx = '0;
  logic   [  1:0] sched_end_status = '0;
  logic   [ 14:0] sched_end_pages = '0;
  logic   [  2:0] sched_end_mode = '0;
  logic           csr_tkt_valid;
  logic           out_tkt_ready = 1'b0;
  logic   [  1:0] csr_tkt_ctx;
  logic   [  2:0] csr_tkt_mode;
  logic   [ 47:0] csr_tkt_out_addr;
  logic   [ 47:0] csr_tkt_rec_addr;
  logic   [127:0] csr_tkt_record;
  logic           out_rec_done = 1'b0;
  logic   [  1:0] out_rec_done_ctx = '0;
  logic           out_rec_done_err = 1'b0;

  aw_csr #(
      .VARIANT(0)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (3'd0),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (3'd0),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .irq                   (irq),
      .csr_rd_valid          (csr_rd_valid),
      .fetch_rd_ready        (fetch_rd_ready),
      .csr_rd_addr           (csr_rd_addr),
      .csr_rd_beats          (csr_rd_beats),
      .csr_rd_ctx            (csr_rd_ctx),
      .csr_rd_urgent         (csr_rd_urgent),
      .csr_rd_user           (csr_rd_user),
      .fetch_rd_valid        (fetch_rd_valid),
      .fetch_rd_data         (fetch_rd_data),
      .fetch_rd_err          (fetch_rd_err),
      .fetch_rd_last         (1'b1),
      .fetch_rd_ctx          (fetch_rd_ctx),
      .fetch_rd_user         (8'd0),
      .fetch_rd_beat         (4'd0),
      .csr_kv_base           (csr_kv_base),
      .csr_kv_heads          (csr_kv_heads),
      .csr_kv_inflight       (csr_kv_inflight),
      .csr_start_valid       (csr_start_valid),
      .csr_start_ctx         (csr_start_ctx),
      .csr_start_urgent      (csr_start_urgent),
      .csr_start_merge       (csr_start_merge),
      .csr_start_alone       (csr_start_alone),
      .csr_start_desc        (csr_start_desc),
      .sched_end_valid       (sched_end_valid),
      .csr_end_ready         (csr_end_ready),
      .sched_end_ctx         (sched_end_ctx),
      .sched_end_status      (sched_end_status),
      .sched_end_pages       (sched_end_pages),
      .sched_end_mode        (sched_end_mode),
      .append_sat_count      ('0),
      .csr_tkt_valid         (csr_tkt_valid),
      .out_tkt_ready         (out_tkt_ready),
      .csr_tkt_ctx           (csr_tkt_ctx),
      .csr_tkt_mode          (csr_tkt_mode),
      .csr_tkt_out_addr      (csr_tkt_out_addr),
      .csr_tkt_rec_addr      (csr_tkt_rec_addr),
      .csr_tkt_record        (csr_tkt_record),
      .out_rec_done          (out_rec_done),
      .out_rec_done_ctx      (out_rec_done_ctx),
      .out_rec_done_err      (out_rec_done_err),
      .out_rec_done_rewritten(1'b0)
  );

  // ==========================================================================
  // ---- Jobs ----
  // ==========================================================================
  typedef struct {
    bit [511:0] desc;
    bit         read_error;
    bit [1:0]   status;
    bit [14:0]  pages;
    bit [2:0]   mode;
    longint     read_cycle;
    bit         returned;
  } job_t;

  // Jobs between doorbell and retired record, by ring and index. A ring
  // holds at most 2^SIZE of them, so an index names one job. Records of
  // different jobs may post in any order.
  job_t        ring_job   [2]           [bit [15:0]];
  bit   [511:0] desc_mem                [bit [47:0]];
  int unsigned submitted  [2];
  int unsigned rung       [2];
  int unsigned reads      [2];
  int unsigned retired    [2];
  bit   [15:0] prod       [2];
  int unsigned next_tag = 1;
  int          tag_ring   [bit [31:0]];
  bit   [15:0] tag_index  [bit [31:0]];

  // Faults placed at chosen indices
  int unsigned read_error_at[2];
  int unsigned bad_desc_at  [2];
  int unsigned rec_error_at [2];

  function automatic bit [47:0] slot_addr(bit [47:0] base, int unsigned index, int log2,
                                          int bytes);
    return base + 48'(bytes * (index % (1 << log2)));
  endfunction

  // A descriptor that passes every check of the list, or fails check 1
  function automatic bit [511:0] make_desc(bit [31:0] tag, bit bad);
    bit [511:0] d = '0;
    d[31:0]    = tag;
    d[63:32]   = 32'h5000_0000 + tag;
    d[84:64]   = bad ? 21'd1048577 : 21'(1 + tag % 4096);
    d[127:96]  = 32'h3F80_0000;
    d[191:128] = 64'h0000_0100_0000_0000 + 64'(tag) * 4096;
    d[255:192] = 64'h0000_0200_0000_0000 + 64'(tag) * 64;
    d[383:320] = 64'h0000_0300_0000_0000 + 64'(tag) * 128;
    d[447:384] = 64'h0000_0400_0000_0000 + 64'(tag) * 8192;
    return d;
  endfunction

  // ---- Merge descriptors ----
  // One job in five is a merge. Its SCALE, BTADDR, SCADDR, MASKADDR and
  // APADDR hold values that would fail an attention job, because a merge
  // job leaves them unchecked. One merge in eleven fails one of checks 9 to
  // 13, taken in turn. One attention job in 97 sets TREE, and every other
  // one of these has LEN 0, which fails check 3.
  localparam int MERGE_BAD_KINDS = 8;

  function automatic bit is_merge(bit [31:0] tag);
    return tag % 5 == 2;
  endfunction

  function automatic int merge_bad_kind(bit [31:0] tag);
    return (tag % 11 == 7) ? int'((tag / 11) % MERGE_BAD_KINDS) : -1;
  endfunction

  function automatic bit [6:0] merge_count(bit [31:0] tag);
    return 7'(1 + tag % 64);
  endfunction

  function automatic bit [511:0] make_merge_desc(bit [31:0] tag);
    bit [511:0] d = '0;
    d[31:0]    = tag;
    d[63:32]   = 32'h6000_0000 + tag;
    d[84:64]   = 21'(merge_count(tag));
    d[85]      = 1'b1;
    d[127:96]  = 32'h7FC0_0000;
    d[191:128] = 64'h0000_0500_0000_0000 + 64'(tag) * 512;
    d[255:192] = 64'hFFFF_0000_0000_0013;
    d[319:256] = 64'h8000_0000_0000_0021;
    d[383:320] = 64'h0000_0600_0000_0040;
    d[447:384] = 64'h0000_0700_0000_0000 + 64'(tag) * 8192;
    d[511:448] = 64'h0001_0000_0000_0007;
    case (merge_bad_kind(tag))
      0: d[84:64] = 21'd0;
      1: d[84:64] = 21'd65;
      2: d[84:64] = 21'd1048576;
      3: d[87] = 1'b1;
      4: d[86] = 1'b1;
      5: d[95:88] = 8'd1;
      6: d[191:128] = d[191:128] | 64'h0001_0000_0000_0020;
      7: d[447:384] = d[447:384] | 64'h0000_0000_0000_0010;
      default: ;
    endcase
    return d;
  endfunction

  // Ends from the rest of the block: most jobs ok, some with a page fault
  function automatic job_t make_job(int ring, int unsigned count);
    job_t j;
    bit [31:0] tag = next_tag++;
    bit merge = is_merge(tag) && count != bad_desc_at[ring];
    bit tree = !merge && tag % 97 == 0;
    bit tree_bad = tree && tag % 194 == 0;
    j.read_error = count == read_error_at[ring];
    j.desc = merge ? make_merge_desc(tag) : make_desc(tag, count == bad_desc_at[ring]);
    if (tree) j.desc[86] = 1'b1;
    if (tree_bad) j.desc[84:64] = 21'd0;
    j.read_cycle = -1;
    j.returned = 1'b0;
    j.pages = 15'(tag % 5);
    if (j.read_error) begin
      j.status = ST_BUSERR;
      j.pages  = '0;
      j.mode   = MODE_NONE;
    end else if (count == bad_desc_at[ring] || tree_bad || (merge && merge_bad_kind(tag) >= 0)) begin
      j.status = ST_BADDESC;
      j.pages  = '0;
      j.mode   = MODE_NONE;
    end else if (merge) begin
      // A failed merge counts the partials before the failing one
      j.status = (tag % 13 == 0) ? ST_BUSERR : ST_OK;
      j.pages  = (tag % 13 == 0) ? 15'(tag % merge_count(tag)) : 15'(merge_count(tag));
      j.mode   = (tag % 13 == 0) ? MODE_NONE : MODE_MERGE;
    end else if (tag % 13 == 0) begin
      j.status = ST_FAULT;
      j.mode   = MODE_NONE;
    end else begin
      j.status = ST_OK;
      j.mode   = j.pages == 0 ? MODE_ZERO : MODE_PV;
    end
    return j;
  endfunction

  function automatic job_t job_by_tag(bit [31:0] tag, output bit found, output bit urgent);
    job_t none;
    found  = tag_ring.exists(tag);
    urgent = found && tag_ring[tag] == URGENT;
    if (found && ring_job[tag_ring[tag]].exists(tag_index[tag]))
      return ring_job[tag_ring[tag]][tag_index[tag]];
    found = 1'b0;
    return none;
  endfunction

  // ==========================================================================
  // ---- Read port stub ----
  // ==========================================================================
  // Descriptor reads are checked against the next slot of their ring and
  // answered one to three cycles later, in order, with the memory's data at
  // that time. A held entry is answered only once released, and the beats
  // behind it pass it.
  typedef struct {
    bit [1:0]  ctx;
    int        ring;
    bit [15:0] index;
    bit [47:0] addr;
    bit        err;
    longint    due;
  } beat_t;

  beat_t     beats    [$];
  bit        held     [2][bit [15:0]];
  int        ctx_ring [4];
  bit [15:0] ctx_index[4];

  function automatic void take_read();
    int        ring = csr_rd_urgent ? URGENT : BULK;
    bit [15:0] index = 16'(reads[ring]);
    bit [47:0] want = slot_addr(RING_BASE[ring], reads[ring], ring_log2[ring], 64);
    if (reads[ring] >= rung[ring])
      fail($sformatf("ring %0d read at index %h with no work rung (%0d rung)", ring, index,
                     rung[ring]));
    else if (csr_rd_addr != want)
      fail($sformatf("ring %0d index %h read at %h, expected slot address %h", ring, index,
                     csr_rd_addr, want));
    else if (csr_rd_beats != 5'd1 || csr_rd_user != 8'd0)
      fail($sformatf("descriptor read of %0d beats, user %h", csr_rd_beats, csr_rd_user));
    else if (!ring_job[ring].exists(index))
      fail($sformatf("ring %0d index %h read with no job there", ring, index));
    else begin
      ring_job[ring][index].read_cycle = cycle;
      ctx_ring[csr_rd_ctx]  = ring;
      ctx_index[csr_rd_ctx] = index;
      beats.push_back('{csr_rd_ctx, ring, index, csr_rd_addr, ring_job[ring][index].read_error,
                        cycle + $urandom_range(1, 3)});
    end
    reads[ring]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_rd_ready <= 1'b0;
      fetch_rd_valid <= 1'b0;
      beats.delete();
    end else begin
      if (csr_rd_valid && fetch_rd_ready) take_read();
      fetch_rd_valid <= 1'b0;
      for (int i = 0; i < beats.size(); i++) begin
        beat_t b;
        b = beats[i];
        if (!held[b.ring].exists(b.index)) begin
          if (b.due <= cycle) begin
            fetch_rd_valid <= 1'b1;
            fetch_rd_ctx   <= b.ctx;
            fetch_rd_data  <= desc_mem[b.addr];
            fetch_rd_err   <= b.err;
            if (ring_job[b.ring].exists(b.index)) ring_job[b.ring][b.index].returned = 1'b1;
            beats.delete(i);
          end
          break;
        end
      end
      fetch_rd_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // ==========================================================================
  // ---- Scheduler stub ----
  // ==========================================================================
  typedef struct {
    bit [1:0]  ctx;
    bit [1:0]  status;
    bit [14:0] pages;
    bit [2:0]  mode;
    longint    due;
  } end_t;

  end_t ends[$];
  int unsigned merge_starts = 0;
  int unsigned merge_refused = 0;

  function automatic void take_start();
    bit   found;
    bit   urgent;
    job_t j = job_by_tag(csr_start_desc[31:0], found, urgent);
    int   ring = ctx_ring[csr_start_ctx];
    bit [15:0] index = ctx_index[csr_start_ctx];
    if (ring_job[ring].exists(index) && csr_start_desc != ring_job[ring][index].desc)
      fail($sformatf("ring %0d index %h started with tag %h, expected the descriptor written first (tag %h)",
                     ring, index, csr_start_desc[31:0], ring_job[ring][index].desc[31:0]));
    if (!found || j.read_error || j.status == ST_BADDESC)
      fail($sformatf("start of context %0d with tag %h, which should not start", csr_start_ctx,
                     csr_start_desc[31:0]));
    else if (csr_start_desc != j.desc || csr_start_urgent != urgent)
      fail($sformatf("start of tag %h with another descriptor or ring", csr_start_desc[31:0]));
    else if (csr_start_merge != j.desc[85])
      fail($sformatf("start of tag %h with merge flag %b", csr_start_desc[31:0], csr_start_merge));
    else begin
      merge_starts += int'(csr_start_merge);
      ends.push_back('{csr_start_ctx, j.status, j.pages, j.mode, cycle + $urandom_range(1, 4)});
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_end_valid <= 1'b0;
      ends.delete();
    end else begin
      if (csr_start_valid) take_start();
      if (sched_end_valid && csr_end_ready) sched_end_valid <= 1'b0;
      if ((!sched_end_valid || csr_end_ready) && ends.size() != 0 && ends[0].due <= cycle) begin
        sched_end_valid  <= 1'b1;
        sched_end_ctx    <= ends[0].ctx;
        sched_end_status <= ends[0].status;
        sched_end_pages  <= ends[0].pages;
        sched_end_mode   <= ends[0].mode;
        void'(ends.pop_front());
      end
    end
  end

  // ==========================================================================
  // ---- Output stub and completion memory ----
  // ==========================================================================
  // Each ticket must name the entry of the next completion index, may only
  // be issued while that entry is free, and is written at once. The record
  // posts one to four cycles later, failed at the chosen indices.
  typedef struct {
    bit [1:0] ctx;
    bit       err;
    bit       failed;
    longint   due;
  } done_t;

  bit          posted_any = 1'b0;
  bit          posted_failed = 1'b0;
  bit          posted_recerr = 1'b0;
  bit [127:0]  rec_mem      [int];
  bit          rec_written  [int];
  int unsigned tickets = 0;
  bit [15:0]   cons_seen = '0;
  longint      tkt_first_valid = -1;
  done_t       dones[$];

  function automatic void take_ticket();
    bit [15:0] index = 16'(tickets);
    int        slot = tickets % (1 << CRING_LOG2);
    bit [47:0] want = slot_addr(CRING_BASE, tickets, CRING_LOG2, 16);
    int        ring = csr_tkt_record[36];
    bit [15:0] ring_index = csr_tkt_record[63:48];
    if (16'(index - cons_seen) >= 16'(1 << CRING_LOG2))
      fail($sformatf("completion entry %h reserved with CRING_CONS at %h, ring of %0d", index,
                     cons_seen, 1 << CRING_LOG2));
    if (csr_tkt_rec_addr != want)
      fail($sformatf("completion index %h written at %h, expected %h", index, csr_tkt_rec_addr,
                     want));
    if (ring_job[ring].exists(ring_index)) begin
      job_t j = ring_job[ring][ring_index];
      if (csr_tkt_mode != j.mode)
        fail($sformatf("ticket of ring %0d index %h in mode %0d, expected %0d", ring, ring_index,
                       csr_tkt_mode, j.mode));
      if (j.mode != MODE_NONE && csr_tkt_out_addr != j.desc[431:384])
        fail($sformatf("ticket of ring %0d index %h with result address %h", ring, ring_index,
                       csr_tkt_out_addr));
      if (j.read_cycle < 0 || csr_tkt_record[127:96] == 0 ||
          longint'(csr_tkt_record[127:96]) > tkt_first_valid - j.read_cycle)
        fail($sformatf("record of ring %0d index %h counts %0d cycles, read at %0d, ticket at %0d",
                       ring, ring_index, csr_tkt_record[127:96], j.read_cycle, tkt_first_valid));
    end
    rec_mem[slot]     = csr_tkt_record;
    rec_written[slot] = 1'b1;
    dones.push_back('{csr_tkt_ctx, tickets == rec_error_at[0] || tickets == rec_error_at[1],
                      csr_tkt_record[33:32] != ST_OK, cycle + $urandom_range(1, 4)});
    tickets++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tkt_ready <= 1'b0;
      out_rec_done  <= 1'b0;
      dones.delete();
    end else begin
      if (csr_tkt_valid && tkt_first_valid < 0) tkt_first_valid = cycle;
      if (csr_tkt_valid && out_tkt_ready) begin
        take_ticket();
        tkt_first_valid = -1;
      end
      out_rec_done <= 1'b0;
      if (dones.size() != 0 && dones[0].due <= cycle) begin
        out_rec_done     <= 1'b1;
        out_rec_done_ctx <= dones[0].ctx;
        out_rec_done_err <= dones[0].err;
        posted_any    = 1'b1;
        posted_failed |= dones[0].failed;
        posted_recerr |= dones[0].err;
        void'(dones.pop_front());
      end
      out_tkt_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // ==========================================================================
  // ---- Register access ----
  // ==========================================================================
  task automatic write32(bit [11:0] addr, bit [31:0] data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= addr;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    do begin
      @(posedge clk);
      if (s_axil_awready && s_axil_awvalid) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wready && s_axil_wvalid) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end while (!(aw_done && w_done));
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    s_axil_bready <= 1'b0;
    if (s_axil_bresp != 2'b00) fail($sformatf("write of %h: response %0d", addr, s_axil_bresp));
  endtask

  task automatic read32(bit [11:0] addr, output bit [31:0] data);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    s_axil_rready <= 1'b0;
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) fail($sformatf("read of %h: response %0d", addr, s_axil_rresp));
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] data;
    read32(addr, data);
    if (data !== want) fail($sformatf("%s: register %h reads %h, expected %h", what, addr, data, want));
  endtask

  function automatic bit [11:0] ring_reg(int ring, bit [11:0] urgent_offset);
    return ring == URGENT ? urgent_offset : urgent_offset + REG_BRING_OFFSET;
  endfunction

  // ==========================================================================
  // ---- Software ----
  // ==========================================================================
  int unsigned cap           [2];
  int unsigned records = 0;
  int unsigned cons_cap = RECORDS;
  bit [15:0]   cring_cons = '0;
  int unsigned pages_sum = 0;
  int unsigned failed_sum = 0;

  // A new job written into the slot of the next producer index
  function automatic void put(int ring);
    bit [15:0] index = 16'(submitted[ring]);
    job_t      j = make_job(ring, submitted[ring]);
    if (ring_job[ring].exists(index))
      fail($sformatf("ring %0d index %h reused before its record", ring, index));
    ring_job[ring][index] = j;
    tag_ring[j.desc[31:0]] = ring;
    tag_index[j.desc[31:0]] = index;
    desc_mem[slot_addr(RING_BASE[ring], submitted[ring], ring_log2[ring], 64)] = j.desc;
    submitted[ring]++;
  endfunction

  task automatic doorbell(int ring);
    prod[ring] = 16'(submitted[ring]);
    fork
      begin
        write32(ring_reg(ring, REG_URING_PROD), {16'd0, prod[ring]});
      end
      begin
        // Work counts as rung from the W handshake on, before it takes effect
        do @(posedge clk); while (!(s_axil_wvalid && s_axil_wready));
        rung[ring] = submitted[ring];
      end
    join
  endtask

  // Up to a ring's free entries, counted by retired records
  task automatic submit(int ring, int unsigned count);
    int unsigned free = (1 << ring_log2[ring]) - (submitted[ring] - retired[ring]);
    if (count > free) count = free;
    if (count > cap[ring] - submitted[ring]) count = cap[ring] - submitted[ring];
    if (count == 0) return;
    repeat (count) put(ring);
    doorbell(ring);
  endtask

  // Every record between CRING_CONS and CRING_PROD, checked against its job
  task automatic retire();
    bit [31:0] data;
    bit [15:0] cring_prod;
    int unsigned waiting;
    read32(REG_CRING_PROD, data);
    cring_prod = data[15:0];
    waiting = 16'(cring_prod - cring_cons);
    if (data[31:16] != 0 || waiting > (1 << CRING_LOG2))
      fail($sformatf("CRING_PROD reads %h with CRING_CONS at %h", data, cring_cons));
    while (cring_cons != cring_prod && records < cons_cap) begin
      int         slot = cring_cons % (1 << CRING_LOG2);
      bit [127:0] r = rec_mem[slot];
      int         ring = r[36];
      bit [15:0]  index = r[63:48];
      if (!rec_written[slot]) fail($sformatf("completion index %h posted but not written", cring_cons));
      else if (!ring_job[ring].exists(index))
        fail($sformatf("record %h names ring %0d index %h, which holds no job", r, ring, index));
      else begin
        job_t      j = ring_job[ring][index];
        bit [31:0] tag = j.read_error ? 32'd0 : j.desc[31:0];
        if (r[31:0] != tag || r[33:32] != j.status || r[35:34] != 0 || r[47:37] != 0 ||
            r[79:64] != {1'b0, j.pages} || r[95:80] != 0)
          fail($sformatf(
              "completion index %h: record %h, expected tag %h status %0d ring %0d index %h pages %0d",
              cring_cons, r, tag, j.status, ring, index, j.pages));
        pages_sum += j.pages;
        merge_refused += int'(j.desc[85] && !j.read_error && j.status == ST_BADDESC);
        if (j.status != ST_OK) failed_sum++;
        tag_ring.delete(j.desc[31:0]);
        tag_index.delete(j.desc[31:0]);
        ring_job[ring].delete(index);
        retired[ring]++;
      end
      rec_written[slot] = 1'b0;
      cring_cons++;
      records++;
    end
    if (cring_cons != cons_seen) begin
      cons_seen = cring_cons;
      write32(REG_CRING_CONS, {16'd0, cring_cons});
    end
  endtask

  // The consumer index read back has not moved back since the last read, is
  // not past the reads issued, and has passed only entries whose beat has
  // returned. A retired entry has returned.
  bit [15:0] cons_read[2] = '{16'd0, 16'd0};

  task automatic check_cons(int ring);
    bit [31:0] data;
    bit [15:0] step;
    read32(ring_reg(ring, REG_URING_CONS), data);
    step = data[15:0] - cons_read[ring];
    if (data[31:16] != 0 || step > 16'(16'(reads[ring]) - cons_read[ring])) begin
      fail($sformatf("ring %0d consumer index reads %h, after %h and with %0d reads issued", ring,
                     data, cons_read[ring], reads[ring]));
      return;
    end
    for (int k = 0; k < step; k++) begin
      bit [15:0] index;
      index = cons_read[ring] + 16'(k);
      if (ring_job[ring].exists(index) && !ring_job[ring][index].returned)
        fail($sformatf("ring %0d consumer index reads %h before the beat of index %h returned",
                       ring, data[15:0], index));
    end
    cons_read[ring] = data[15:0];
  endtask

  task automatic pump();
    submit(URGENT, $urandom_range(1, 1 << ring_log2[URGENT]));
    submit(BULK, $urandom_range(1, 1 << ring_log2[BULK]));
    retire();
    if ($urandom_range(0, 7) == 0) check_cons($urandom_range(0, 1));
  endtask

  task automatic drain();
    longint start = cycle;
    while (retired[URGENT] != submitted[URGENT] || retired[BULK] != submitted[BULK]) begin
      if (cycle - start > DRAIN_CYCLES) begin
        fail($sformatf("%0d urgent and %0d bulk jobs not retired after %0d cycles",
                       submitted[URGENT] - retired[URGENT], submitted[BULK] - retired[BULK],
                       DRAIN_CYCLES));
        break;
      end
      repeat (4) @(posedge clk);
      retire();
    end
  endtask

  // INT_STATUS and irq as the records posted since the last clear require,
  // then both cleared. No record may post meanwhile.
  task automatic check_interrupt(string where);
    bit [31:0] want = {29'd0, posted_recerr, posted_failed, posted_any};
    bit [31:0] data;
    read32(REG_INT_STATUS, data);
    if (data !== want) fail($sformatf("%s: INT_STATUS %h, expected %h", where, data, want));
    if (irq !== (want != 0)) fail($sformatf("%s: irq %b with INT_STATUS %h", where, irq, data));
    posted_any    = 1'b0;
    posted_failed = 1'b0;
    posted_recerr = 1'b0;
    write32(REG_INT_STATUS, 32'h7);
    if (want[2]) write32(REG_ERR_STATUS, 32'h1);
    repeat (2) @(posedge clk);
    expect_reg(REG_INT_STATUS, 32'h0, {where, ", INT_STATUS after clearing"});
    if (irq !== 1'b0) fail($sformatf("%s: irq high after INT_STATUS was cleared", where));
  endtask

  // ---- Completion ring held full across its wrap ----
  // CRING_CONS stops two entries short of the wrap while jobs keep ending,
  // so the ring fills with indices 65,534 to 1 and CRING_PROD must stop
  // 2^SIZE ahead of it. The record at rec_index fails its write.
  task automatic cring_full_check(int unsigned hold, bit [15:0] rec_index, string where);
    bit [31:0] data;
    bit [15:0] full_prod = 16'(hold + (1 << CRING_LOG2));
    longint    start;
    cons_cap = hold;
    while (records < hold) pump();
    start = cycle;
    do begin
      submit(URGENT, 1 << ring_log2[URGENT]);
      submit(BULK, 1 << ring_log2[BULK]);
      read32(REG_CRING_PROD, data);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: CRING_PROD at %h, the ring never filled", where, data));
        break;
      end
    end while (data[15:0] != full_prod);
    repeat (FULL_HOLD_CYCLES) @(posedge clk);
    expect_reg(REG_CRING_PROD, {16'd0, full_prod}, {where, ", CRING_PROD with the ring full"});
    if (tickets != hold + (1 << CRING_LOG2))
      fail($sformatf("%s: %0d completion entries reserved with the ring full, %0d expected", where,
                     tickets, hold + (1 << CRING_LOG2)));
    read32(REG_STATUS, data);
    if (data[3:0] == 4'h0) fail($sformatf("%s: STATUS %h, no job waits for an entry", where, data));
    expect_reg(REG_ERR_STATUS, {rec_index, 16'h0001}, {where, ", ERR_STATUS with the ring full"});
    if (!posted_recerr) fail($sformatf("%s: the failed record write was not posted", where));
    check_interrupt({where, " with the ring full"});
    cons_cap = RECORDS;
    retire();
    while (records < hold + (1 << CRING_LOG2) + 8) pump();
    drain();
    check_interrupt({where, " after the ring was released"});
  endtask

  // ---- Submission ring across its wrap ----
  // The ring stops at index 65,534 and every job drains. One doorbell then
  // fills the ring, taking its producer index past the wrap, and the ring
  // must stop again once the consumer index has followed.
  task automatic ring_wrap_check(int ring, string where);
    int other = 1 - ring;
    bit [31:0] after = 16'(WRAP_HOLD + (1 << ring_log2[ring]));
    cap[ring] = WRAP_HOLD;
    while (submitted[ring] < WRAP_HOLD) pump();
    cap[other] = submitted[other];
    drain();
    expect_reg(ring_reg(ring, REG_URING_PROD), WRAP_HOLD, {where, ", producer index before"});
    expect_reg(ring_reg(ring, REG_URING_CONS), WRAP_HOLD, {where, ", consumer index before"});
    check_interrupt({where, ", before"});
    repeat (50) @(posedge clk);

    cap[ring] = JOBS;
    submit(ring, 1 << ring_log2[ring]);
    drain();
    repeat (50) @(posedge clk);
    expect_reg(ring_reg(ring, REG_URING_PROD), after, {where, ", producer index after"});
    expect_reg(ring_reg(ring, REG_URING_CONS), after, {where, ", consumer index after"});
    if (reads[ring] != submitted[ring])
      fail($sformatf("%s: %0d descriptor reads for %0d entries", where, reads[ring],
                     submitted[ring]));
    check_interrupt({where, ", after"});
  endtask

  // ==========================================================================
  // ---- Slot reuse ----
  // ==========================================================================
  // Software keeps each ring full by its consumer index, and writes a slot
  // again as soon as the index has passed it, while the stub holds chosen
  // beats. Each index must still run the descriptor written for it.
  localparam int CASE_GOOD = 0;
  localparam int CASE_READ_ERROR = 1;
  localparam int CASE_BAD_DESC = 2;
  localparam int CASE_DISABLED = 3;

  int unsigned limit[2];

  task automatic setup_rings();
    write32(REG_URING_BASE_LO, RING_BASE[URGENT][31:0]);
    write32(REG_URING_BASE_HI, {16'd0, RING_BASE[URGENT][47:32]});
    write32(REG_URING_SIZE, ring_log2[URGENT]);
    write32(ring_reg(BULK, REG_URING_BASE_LO), RING_BASE[BULK][31:0]);
    write32(ring_reg(BULK, REG_URING_BASE_HI), {16'd0, RING_BASE[BULK][47:32]});
    write32(ring_reg(BULK, REG_URING_SIZE), ring_log2[BULK]);
    write32(REG_CRING_BASE_LO, CRING_BASE[31:0]);
    write32(REG_CRING_BASE_HI, {16'd0, CRING_BASE[47:32]});
    write32(REG_CRING_SIZE, CRING_LOG2);
    write32(REG_INT_ENABLE, 32'h7);
    write32(REG_CTRL, 32'h1);
  endtask

  // Free entries by the consumer index last read, up to the ring's limit
  task automatic refill(int ring);
    int unsigned count = 0;
    while (16'(16'(submitted[ring]) - cons_read[ring]) < (1 << ring_log2[ring]) &&
           submitted[ring] < limit[ring]) begin
      put(ring);
      count++;
    end
    if (count != 0) doorbell(ring);
  endtask

  task automatic poll(int ring);
    check_cons(ring);
    refill(ring);
  endtask

  task automatic poll_for(int ring, int cycles);
    longint start = cycle;
    while (cycle - start < cycles) poll(ring);
  endtask

  task automatic wait_reads(int ring, int unsigned count, string where);
    longint start = cycle;
    while (reads[ring] < count) begin
      if (cycle - start > READ_WAIT_CYCLES) begin
        fail($sformatf("%s: ring %0d made %0d reads, %0d expected", where, ring, reads[ring],
                       count));
        return;
      end
      @(posedge clk);
    end
  endtask

  // Every job up to the limit rung and passed by the consumer index
  task automatic poll_to_limit(int ring, string where);
    longint start = cycle;
    while (cons_read[ring] != 16'(limit[ring]) || submitted[ring] != limit[ring]) begin
      if (cycle - start > RELEASE_CYCLES) begin
        fail($sformatf("%s: ring %0d consumer index at %h with %0d of %0d jobs rung", where, ring,
                       cons_read[ring], submitted[ring], limit[ring]));
        break;
      end
      poll(ring);
    end
  endtask

  // Then every record retired
  task automatic finish_case(int ring, string where);
    poll_to_limit(ring, where);
    drain();
    expect_reg(ring_reg(ring, REG_URING_CONS), 16'(limit[ring]), {where, ", consumer index"});
  endtask

  // One entry, its beat held. The next job goes into the same slot once the
  // consumer index has passed the entry.
  task automatic reuse_one(int ring, int kind, string where);
    int unsigned first = submitted[ring];
    limit[ring]         = first + 2;
    read_error_at[ring] = kind == CASE_READ_ERROR ? first : NEVER;
    bad_desc_at[ring]   = kind == CASE_BAD_DESC ? first : NEVER;
    held[ring][16'(first)] = 1'b1;
    refill(ring);
    wait_reads(ring, first + 1, where);
    if (kind == CASE_DISABLED) write32(REG_CTRL, 32'h0);
    poll_for(ring, HOLD_CYCLES);
    held[ring].delete(16'(first));
    if (kind == CASE_DISABLED) begin
      // The beat passes the entry with CTRL.ENABLE clear, and the next job
      // is not read until it is set again.
      longint start = cycle;
      while (submitted[ring] != limit[ring] && cycle - start < RELEASE_CYCLES) poll(ring);
      repeat (50) @(posedge clk);
      if (reads[ring] != first + 1)
        fail($sformatf("%s: %0d reads of ring %0d with CTRL.ENABLE clear", where,
                       reads[ring] - first, ring));
      write32(REG_CTRL, 32'h1);
    end
    finish_case(ring, where);
    read_error_at[ring] = NEVER;
    bad_desc_at[ring]   = NEVER;
  endtask

  // Two entries, both beats held and the later one released first. The
  // consumer index must wait for the earlier one.
  task automatic reuse_order(int ring, string where);
    int unsigned first = submitted[ring];
    limit[ring] = first + 4;
    held[ring][16'(first)] = 1'b1;
    held[ring][16'(first+1)] = 1'b1;
    refill(ring);
    wait_reads(ring, first + 2, where);
    held[ring].delete(16'(first + 1));
    poll_for(ring, HOLD_CYCLES);
    if (ring_job[ring].exists(16'(first + 1)) && !ring_job[ring][16'(first+1)].returned)
      fail($sformatf("%s: index %h not answered while index %h was held", where, first + 1,
                     first));
    held[ring].delete(16'(first));
    finish_case(ring, where);
  endtask

  // A beat of one ring held while two entries of the other are read. Each
  // consumer index follows the beats of its own ring. No job younger than
  // the held one starts before its beat, so the other ring stops there.
  task automatic reuse_cross(int ring, string where);
    int          other = 1 - ring;
    int unsigned first = submitted[ring];
    limit[ring]  = first + 2;
    limit[other] = submitted[other] + 2;
    held[ring][16'(first)] = 1'b1;
    refill(ring);
    wait_reads(ring, first + 2, where);
    poll_to_limit(other, where);
    check_cons(ring);
    if (cons_read[ring] != 16'(first))
      fail($sformatf("%s: consumer index of ring %0d at %h while index %h is held", where, ring,
                     cons_read[ring], first));
    held[ring].delete(16'(first));
    finish_case(ring, where);
    finish_case(other, where);
  endtask

  // Every record of the run in the counters
  task automatic check_counters(string where);
    expect_reg(REG_CNT_ACCEPTED, records, {where, ", CNT_ACCEPTED"});
    expect_reg(REG_CNT_COMPLETED, records, {where, ", CNT_COMPLETED"});
    expect_reg(REG_CNT_FAILED, failed_sum, {where, ", CNT_FAILED"});
    expect_reg(REG_CNT_PAGES, pages_sum, {where, ", CNT_PAGES"});
  endtask

  // Reset with an urgent beat held. The block and the stubs start again
  // from empty rings.
  task automatic reuse_reset(string where);
    int unsigned first = submitted[URGENT];
    limit[URGENT] = first + 1;
    held[URGENT][16'(first)] = 1'b1;
    refill(URGENT);
    wait_reads(URGENT, first + 1, where);
    repeat (10) @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    for (int ring = 0; ring < 2; ring++) begin
      submitted[ring] = 0;
      rung[ring]      = 0;
      reads[ring]     = 0;
      retired[ring]   = 0;
      cons_read[ring] = '0;
      ring_job[ring].delete();
      held[ring].delete();
    end
    tag_ring.delete();
    tag_index.delete();
    rec_mem.delete();
    rec_written.delete();
    tickets         = 0;
    cons_seen       = '0;
    tkt_first_valid = -1;
    cring_cons      = '0;
    records         = 0;
    pages_sum       = 0;
    failed_sum      = 0;
    posted_any      = 1'b0;
    posted_failed   = 1'b0;
    posted_recerr   = 1'b0;
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int ring = 0; ring < 2; ring++) begin
      expect_reg(ring_reg(ring, REG_URING_PROD), 32'h0, {where, ", producer index"});
      expect_reg(ring_reg(ring, REG_URING_CONS), 32'h0, {where, ", consumer index"});
    end
    check_counters({where, ", after reset"});
    ring_log2 = '{0, 0};
    setup_rings();
    reuse_one(URGENT, CASE_GOOD, {where, ", urgent job after reset"});
    reuse_one(BULK, CASE_GOOD, {where, ", bulk job after reset"});
  endtask

  task automatic slot_reuse_run();
    string ring_name[2] = '{"bulk", "urgent"};
    read_error_at = '{NEVER, NEVER};
    bad_desc_at   = '{NEVER, NEVER};
    rec_error_at  = '{NEVER, NEVER};
    ring_log2     = '{0, 0};
    setup_rings();
    for (int ring = 1; ring >= 0; ring--) begin
      reuse_one(ring, CASE_GOOD, {ring_name[ring], " ring, one entry"});
      reuse_one(ring, CASE_READ_ERROR, {ring_name[ring], " ring, read error"});
      reuse_one(ring, CASE_BAD_DESC, {ring_name[ring], " ring, bad descriptor"});
      reuse_one(ring, CASE_DISABLED, {ring_name[ring], " ring, CTRL.ENABLE cleared"});
    end

    // Rings of two entries, changed while disabled and empty
    write32(REG_CTRL, 32'h0);
    ring_log2 = '{1, 1};
    write32(REG_URING_SIZE, ring_log2[URGENT]);
    write32(ring_reg(BULK, REG_URING_SIZE), ring_log2[BULK]);
    write32(REG_CTRL, 32'h1);
    for (int ring = 1; ring >= 0; ring--)
      reuse_order(ring, {ring_name[ring], " ring, beats out of order"});
    reuse_cross(URGENT, "urgent beat held under bulk jobs");
    reuse_cross(BULK, "bulk beat held under urgent jobs");
    reuse_reset("reset with a beat held");
    check_counters("at the end");
    $display("SLOT_REUSE %0d urgent and %0d bulk jobs after the reset, %0d cycles",
             retired[URGENT], retired[BULK], cycle);
  endtask

  // ==========================================================================
  // ---- Ring wraps ----
  // ==========================================================================
  task automatic ring_wrap_run();
    longint start;
    // A descriptor read error just before the urgent wrap and a bad
    // descriptor just after the bulk wrap. Record writes fail at completion
    // index 65,535 and at the second pass of index 0.
    read_error_at = '{1000, 65535};
    bad_desc_at   = '{65536, 2000};
    rec_error_at  = '{65535, 131072};
    setup_rings();
    start = cycle;

    // The completion ring wraps at 65,536 and 131,072 records and each
    // submission ring at 65,536 jobs, so the bulk ring is held back until
    // the urgent wrap and the second completion wrap have passed.
    cring_full_check(65534, 16'hFFFF, "first completion wrap");
    cap[BULK] = 58000;
    ring_wrap_check(URGENT, "urgent ring wrap");
    cap[BULK] = 65000;
    cring_full_check(131070, 16'h0000, "second completion wrap");
    ring_wrap_check(BULK, "bulk ring wrap");
    cap[URGENT] = JOBS;
    while (records < RECORDS) pump();
    drain();

    // Final counts
    for (int ring = 0; ring < 2; ring++) begin
      expect_reg(ring_reg(ring, REG_URING_PROD), 16'(JOBS), "final producer index");
      expect_reg(ring_reg(ring, REG_URING_CONS), 16'(JOBS), "final consumer index");
    end
    expect_reg(REG_CRING_PROD, 16'(RECORDS), "final CRING_PROD");
    expect_reg(REG_CNT_ACCEPTED, RECORDS, "CNT_ACCEPTED");
    expect_reg(REG_CNT_COMPLETED, RECORDS, "CNT_COMPLETED");
    expect_reg(REG_CNT_FAILED, failed_sum, "CNT_FAILED");
    expect_reg(REG_CNT_PAGES, pages_sum, "CNT_PAGES");
    check_interrupt("at the end");

    $display("RING_WRAP %0d urgent and %0d bulk jobs, %0d records, %0d failed, %0d cycles",
             retired[URGENT], retired[BULK], records, failed_sum, cycle - start);
    $display("MERGE_CHECKS %0d merge jobs started, %0d refused as bad descriptors", merge_starts,
             merge_refused);
    if (merge_starts == 0 || merge_refused == 0) fail("no merge job started or refused");
  endtask

  // ==========================================================================
  // ---- Main ----
  // ==========================================================================
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ring_wrap";
    for (int ring = 0; ring < 2; ring++) begin
      cap[ring] = JOBS;
      submitted[ring] = 0;
      rung[ring] = 0;
      reads[ring] = 0;
      retired[ring] = 0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (test_name == "ring_wrap") ring_wrap_run();
    else if (test_name == "slot_reuse") slot_reuse_run();
    else fail($sformatf("no test named %s", test_name));

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_aw_csr_ring failed");
    end
    $finish;
  end

  initial begin
    wait (cycle >= MAX_CYCLES);
    $display("TEST FAILED (timeout at cycle %0d, %0d records)", cycle, records);
    $fatal(1, "tb_aw_csr_ring timeout");
  end

endmodule
