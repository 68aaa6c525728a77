// ============================================================================
// aw_tb_pkg.sv : Top-level testbench generators, scoreboard and coverage
// ============================================================================

package aw_tb_pkg;

  import aw_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Bus log
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [47:0] addr;
    int        beats;
    bit [5:0]  id;
    longint    cycle;
  } aw_rd_entry_t;

  typedef struct {
    bit [47:0] addr;
    int        beats;
    bit [5:0]  id;
    bit [1:0]  resp;
    longint    cycle;
    bit [47:0] first_byte;
    bit [511:0] first_beat;
    bit [63:0] first_strobe;
  } aw_wr_entry_t;

  class aw_bus_log;
    aw_rd_entry_t reads            [$];
    aw_rd_entry_t read_ends        [$];
    aw_wr_entry_t writes           [$];
    int           protocol_errors;
    longint       last_read_cycle;
    longint       last_write_cycle;
    int           reads_total;
    int           writes_total;
  endclass

  // ---------------------------------------------------------------------------
  // Memory model settings
  // ---------------------------------------------------------------------------

  class aw_mem_cfg;
    bit measure     = 1'b0;
    int lat_min     = 100;
    int lat_max     = 400;
    int ar_stall    = 20;
    int r_gap       = 15;
    int aw_stall    = 20;
    int w_stall     = 20;
    int b_delay_min = 0;
    int b_delay_max = 60;
    bit interleave  = 1'b1;
    bit ar_hold     = 1'b0;

    function void set_measure();
      measure     = 1'b1;
      lat_min     = 200;
      lat_max     = 200;
      ar_stall    = 0;
      r_gap       = 0;
      aw_stall    = 0;
      w_stall     = 0;
      b_delay_min = 200;
      b_delay_max = 200;
      interleave  = 1'b0;
    endfunction

    function void set_random(int lo, int hi, int stall);
      measure     = 1'b0;
      lat_min     = lo;
      lat_max     = hi;
      ar_stall    = stall;
      r_gap       = stall;
      aw_stall    = stall;
      w_stall     = stall;
      b_delay_min = 0;
      b_delay_max = 3 * stall;
      interleave  = 1'b1;
    endfunction
  endclass

  // Shared between the memory model, the testbench and the scoreboard
  aw_mem tb_mem;
  aw_mem_cfg tb_mem_cfg;
  aw_bus_log tb_log;
  longint tb_cycle;
  bit [47:0] tb_kv_base;
  int tb_kv_limit = 16;

  // Lines whose read errors are always DECERR. Mask lines that a test
  // places above KV_BASE: a burst that starts on one of them is a control
  // read unless it has the 16 beats and 1 KiB alignment of a KV burst.
  bit tb_decerr[aw_line_t];
  bit tb_control_line[aw_line_t];

  // Extra read latency of a burst that holds one of these lines
  int tb_line_delay[aw_line_t];

  // Lines whose read data is taken when its beat is driven, so that a write
  // made after the address handshake is seen
  bit tb_late_line[aw_line_t];

  // Result lines of merge partials. A burst that starts on one is a data
  // burst and counts against KV_INFLIGHT like a KV burst.
  bit tb_data_line[aw_line_t];

  // ---------------------------------------------------------------------------
  // Number helpers
  // ---------------------------------------------------------------------------

  localparam bit [15:0] BF16_POS_INF = 16'h7F80;
  localparam bit [15:0] BF16_NEG_INF = 16'hFF80;
  localparam bit [15:0] BF16_NAN = 16'h7FC1;

  function automatic bit [15:0] to_bf16(real value);
    bit [63:0] bits = $realtobits(value);
    int        exponent = int'(bits[62:52]) - 1023 + 127;
    if (value == 0.0 || exponent <= 0) return {bits[63], 15'd0};
    if (exponent >= 255) return {bits[63], 15'h7F80};
    return {bits[63], exponent[7:0], bits[51:45]};
  endfunction

  function automatic bit [31:0] to_fp32(real value);
    bit [63:0] bits = $realtobits(value);
    int        exponent = int'(bits[62:52]) - 1023 + 127;
    if (value == 0.0 || exponent <= 0) return {bits[63], 31'd0};
    return {bits[63], exponent[7:0], bits[51:29]};
  endfunction

  // Any E4M3 code but the two NaN codes
  function automatic bit [7:0] rand_e4m3();
    int code = $urandom_range(0, 253);
    return 8'(code < 127 ? code : code + 1);
  endfunction

  // Uniform in [-range, range)
  function automatic real rand_real(real range);
    return (real'($urandom_range(0, 1 << 20)) / real'(1 << 19) - 1.0) * range;
  endfunction

  function automatic bit [47:0] align_up(bit [47:0] value, int unsigned align);
    return (value + align - 1) & ~(48'(align) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Mask shape
  // ---------------------------------------------------------------------------

  // One randomize() per job picks the shape; the fields are then drawn against
  // the query page in post_randomize.
  class aw_mask_shape;
    rand bit     win_en;
    rand bit     dilated;
    rand bit     global_on;
    rand bit     bitmap;
    rand bit     full_size;
    int unsigned qp;
    aw_maskd     mask;

    constraint c_some {
      win_en || dilated || global_on || bitmap;
      full_size dist {
        0 := 4,
        1 := 1
      };
    }

    function void post_randomize();
      mask = new();
      mask.win_en = win_en;
      mask.bitmap = bitmap;
      if (win_en) mask.w = full_size ? 8'($urandom_range(0, 255)) : 8'($urandom_range(0, 3));
      if (dilated) begin
        mask.n = full_size ? 8'($urandom_range(1, 64)) : 8'($urandom_range(1, 3));
        mask.d = full_size ? 8'($urandom_range(1, 64)) : 8'($urandom_range(1, 4));
      end
      if (global_on) begin
        mask.g = full_size ? 4'd8 : 4'($urandom_range(1, 3));
        for (int g = 0; g < 8; g++) mask.globals[g] = 16'($urandom_range(0, qp));
        // Entries at or above G are ignored, so give them out-of-range values
        for (int g = mask.g; g < 8; g++) mask.globals[g] = 16'($urandom_range(0, 65535));
      end
      if (bitmap) begin
        int groups = qp / 64 + 1;
        int picks = full_size ? groups : $urandom_range(1, 2);
        for (int i = 0; i < picks; i++) mask.summary[$urandom_range(0, groups-1)] = 1'b1;
        // Summary bits above the query page's group are not read
        if (full_size) mask.summary[255] = 1'b1;
        for (int i = 0; i < 256; i++) begin
          if (mask.summary[i]) begin
            bit [63:0] leaf = '0;
            int        bits = full_size ? $urandom_range(1, 6) : 1;
            for (int b = 0; b < bits; b++) leaf[$urandom_range(0, 63)] = 1'b1;
            if ($urandom_range(0, 7) == 0) leaf = '0;
            mask.leaves.push_back(leaf);
          end
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Sequence: block table, scale array and physical pages of one (seq, head)
  // ---------------------------------------------------------------------------

  class aw_tb_seq;
    bit          [31:0] seq;
    bit          [ 7:0] head;
    bit          [47:0] btaddr;
    bit          [47:0] scaddr;
    int unsigned        max_pages;
    bit          [30:0] ppn[int];
    bit                 invalid[int];
    bit                 filled[int];
  endclass

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------

  class aw_tb_job;
    aw_job               job;
    aw_maskd             mask;
    aw_tb_seq            seq;
    aw_expect            exp;
    bit                  urgent;
    bit          [ 15:0] ring_index;
    bit          [ 47:0] desc_addr;
    bit                  desc_err;
    int                  qp;
    int unsigned         visited        [$];
    longint              doorbell_cycle;
    longint              record_cycle;
    longint              first_kv_cycle      = -1;
    bit                  predicted;
    bit                  done;
    bit          [127:0] record;
    int                  control_reads;
    int                  kv_reads;
    int                  mask_reads;
    int                  result_writes;
    int                  append_writes;
    bit                  bad_fields;
    longint              accept_cycle        = -1;
    aw_mem               snapshot;
    bit                  was_parked;
    aw_tb_job            partners       [$];
    string               name;

    // Taken at the doorbell for coverage
    bit                  append_nan;
    bit                  poisoned;
    int                  kscale_class        = 2;
    int                  vscale_class        = 2;

    // -F8: element classes met in the valid tokens of the first two visited
    // pages, one bit per class of aw_tb_cov::e4m3_class
    bit          [  4:0] e4m3_classes;

    // Visited page addresses, built at the first bus log entry
    bit                  kv_page        [bit [47:0]];
    bit                  kv_page_built;

    // Mask lines read, counted by index from the descriptor's first line,
    // and the bursts that touched them in issue order
    int                  mask_line_read [int];
    aw_rd_entry_t        mask_bursts    [$];

    // Result lines written and the last write response among them. A job
    // built with inputs outside the FP32 range sets results_undefined, and
    // its result values are then not compared.
    bit                  results_undefined;
    bit                  result_line    [int];
    longint              last_result_cycle   = -1;

    // Merge job: list entries as built, its list and partial reads in
    // issue order with the cycle of each one's last beat, and the cycle in
    // which the last list beat returned
    bit                  merge;
    bit          [ 47:0] entries        [$];
    aw_rd_entry_t        merge_bursts   [$];
    longint              merge_ends     [$];
    longint              list_end_cycle      = -1;
    longint              end_cycle           = -1;
    bit          [  6:0] row_kinds      [16];

    // Tree job: how its row words were built, and at the doorbell whether
    // line 1 alone fails and whether a token that no row sees holds a NaN
    int                  tree_map;
    bit                  line1_error;
    bit                  hidden_nan;

    // Tree rows that see an infinite element the test planted, whose values
    // are then undefined and not compared, like those of results_undefined
    bit          [ 15:0] rows_undefined;

    // Lines 0 to 1 + qp / 512 of the start read, none for LEN 0
    function int unsigned mask_bytes();
      return AW_BEAT_BYTES * aw_model::mask_read_lines(job);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------

  class aw_tb_cov;
    int                variant;

    // ---- Mask ----
    bit                win_en;
    bit                dilated;
    bit                global_on;
    bit                bitmap;
    int unsigned       pages;
    int unsigned       window;
    int unsigned       dilated_pages;
    int unsigned       stride;
    int unsigned       globals;
    int unsigned       summary_bits;
    bit                query_visited;

    // ---- Record ----
    bit          [1:0] status;
    bit                urgent;
    int                fail_op;
    int                desc_check;
    int                mask_check;
    int                error_position;
    bit                append;
    int                append_outcome;
    int unsigned       slot;
    int unsigned       saturations;
    bit                append_nan;
    bit                zero_scale;
    bit                parked;
    int unsigned       tail_tokens;
    bit                poisoned;
    int                kscale_class;
    int                vscale_class;

    // ---- -F8 ----
    localparam int F8_RECORD = 0;
    localparam int F8_ELEMENT = 1;
    localparam int F8_APPEND = 2;
    int                f8_event;
    int                element_class;
    int                append_class;

    // ---- Sampling events of the shared covergroups ----
    localparam int EV_STATUS = 0;
    localparam int EV_URGENT = 1;
    localparam int EV_READ = 2;
    localparam int EV_WRITE = 3;
    localparam int EV_STALL = 4;
    localparam int EV_READ_RESP = 5;
    localparam int EV_WRITE_RESP = 6;
    localparam int EV_CRING = 7;
    localparam int EV_ACCESS = 8;
    localparam int EV_VALUE = 9;
    localparam int EV_SPECIAL = 10;
    int                event_kind;
    bit                measure;
    bit                kv_read;

    // ---- Occupancy ----
    int unsigned       busy;
    int unsigned       urgent_busy;
    int unsigned       parked_busy;
    int unsigned       bulk_streaming;
    int unsigned       reads_open;
    int unsigned       kv_reads_open;
    int unsigned       writes_open;

    // ---- Memory ----
    int unsigned       latency;
    int                stall_channel;
    bit          [1:0] read_resp;
    bit          [1:0] write_resp;
    bit                cring_full;

    // ---- Registers ----
    int                reg_index;
    bit                reg_write;
    int                strobe_kind;
    int unsigned       field_value;
    int                range_register;
    bit                index_wrap;
    int                special_access;

    covergroup cg_mask;
      cp_win: coverpoint win_en;
      cp_dil: coverpoint dilated;
      cp_glob: coverpoint global_on;
      cp_bitmap: coverpoint bitmap;
      cp_sources: cross cp_win, cp_dil, cp_glob, cp_bitmap;
      cp_window: coverpoint window iff (win_en) {
        bins zero = {0};
        bins short_range = {[1 : 3]};
        bins long_range = {[4 : 254]};
        bins top = {255};
      }
      cp_dilated: coverpoint dilated_pages {
        bins none = {0}; bins one = {1}; bins some = {[2 : 63]}; bins top = {64};
      }
      cp_stride: coverpoint stride iff (dilated) {
        bins unit = {1}; bins mid = {[2 : 63]}; bins top = {64};
      }
      cp_globals: coverpoint globals {bins none = {0}; bins some = {[1 : 7]}; bins top = {8};}
      cp_summary: coverpoint summary_bits iff (bitmap) {
        bins none = {0}; bins one = {1}; bins some = {[2 : 8]}; bins many = {[9 : $]};
      }
      cp_pages: coverpoint pages {
        bins none = {0};
        bins one = {1};
        bins few = {[2 : 4]};
        bins several = {[5 : 16]};
        bins many = {[17 : 255]};
        bins huge = {[256 : $]};
      }
      cp_query_visited: coverpoint query_visited;
    endgroup

    // Failing operations follow the program order of the model
    covergroup cg_status;
      cp_status: coverpoint status;
      cp_variant: coverpoint variant {bins b16 = {0}; bins i8 = {1}; bins f8 = {3};}
      cp_pair: coverpoint variant {bins b16 = {0}; bins i8 = {1};}
      cp_urgent: coverpoint urgent;
      cp_status_ring: cross cp_status, cp_pair, cp_urgent;
      cp_fail_op: coverpoint fail_op {
        bins none = {AW_OP_NONE};
        bins desc_read = {AW_OP_DESC_READ};
        bins desc_check = {AW_OP_DESC_CHECK};
        bins mask_read = {AW_OP_MASK_READ};
        bins mask_check = {AW_OP_MASK_CHECK};
        bins leaf_read = {AW_OP_LEAF_READ};
        bins append_source = {AW_OP_APPEND_SRC};
        bins q_read = {AW_OP_Q_READ};
        bins table_line = {AW_OP_BT_LINE};
        bins scale_line = {AW_OP_SCALE_LINE};
        bins invalid_entry = {AW_OP_INVALID};
        bins append_write = {AW_OP_APPEND_WRITE};
        bins kv_read = {AW_OP_KV_READ};
        bins result_write = {AW_OP_RESULT_WRITE};
      }
      cp_desc_check: coverpoint desc_check iff (fail_op == AW_OP_DESC_CHECK) {
        bins check[] = {[1 : 8]};
      }
      cp_mask_check: coverpoint mask_check iff (fail_op == AW_OP_MASK_CHECK) {
        bins check[] = {[1 : 6]};
      }
      cp_error_position: coverpoint error_position iff (status == 1 || status == 2) {
        bins first = {0}; bins middle = {1}; bins last = {2};
      }
      cp_append_outcome: coverpoint append_outcome iff (append && status != 0) {
        bins not_written = {0}; bins written = {1}; bins either = {2};
      }
    endgroup

    covergroup cg_append;
      cp_slot: coverpoint slot iff (append) {
        bins new_page = {0}; bins middle = {[1 : 62]}; bins last = {63};
      }
      cp_query_visited: coverpoint query_visited iff (append);
      cp_new_page_visited: cross cp_slot, cp_query_visited;
      cp_saturations: coverpoint saturations iff (append && variant != 0) {
        bins none = {0}; bins some = {[1 : 255]}; bins all = {256};
      }
      cp_nan: coverpoint append_nan iff (append);
      cp_zero_scale: coverpoint zero_scale iff (append && variant != 0);
      cp_parked: coverpoint parked iff (append);
    endgroup

    covergroup cg_tail;
      cp_tokens: coverpoint tail_tokens iff (status == 0 && query_visited) {
        bins one = {1}; bins some = {[2 : 63]}; bins full = {64};
      }
      cp_poisoned: coverpoint poisoned iff (status == 0 && query_visited);
      cp_kscale: coverpoint kscale_class iff (variant == 1 && query_visited) {
        bins zero = {0}; bins subnormal = {1}; bins normal = {2};
      }
      cp_vscale: coverpoint vscale_class iff (variant == 1 && query_visited) {
        bins zero = {0}; bins subnormal = {1}; bins normal = {2};
      }
    endgroup

    // -F8 runs only: statuses, E4M3 element classes in valid tokens, the
    // outcomes of the -F8 append and the scales of the query page
    covergroup cg_f8;
      cp_status: coverpoint status iff (f8_event == F8_RECORD);
      cp_element: coverpoint element_class iff (f8_event == F8_ELEMENT) {
        bins zero = {0}; bins subnormal = {1}; bins normal = {2}; bins largest = {3};
        bins nan = {4};
      }
      cp_append: coverpoint append_class iff (f8_event == F8_APPEND) {
        bins subnormal_result = {0}; bins tie = {1}; bins saturation = {2}; bins nan = {3};
      }
      cp_kscale: coverpoint kscale_class iff (f8_event == F8_RECORD && query_visited) {
        bins zero = {0}; bins subnormal = {1}; bins normal = {2};
      }
      cp_vscale: coverpoint vscale_class iff (f8_event == F8_RECORD && query_visited) {
        bins zero = {0}; bins subnormal = {1}; bins normal = {2};
      }
    endgroup

    // Sampled at each STATUS read, urgent doorbell and burst issue
    covergroup cg_occupancy;
      cp_busy: coverpoint busy iff (event_kind == EV_STATUS) {bins level[] = {[0 : 4]};}
      cp_busy_urgent: coverpoint busy iff (event_kind == EV_STATUS && urgent_busy != 0) {
        bins level[] = {[1 : 4]};
      }
      cp_urgent: coverpoint urgent_busy iff (event_kind == EV_STATUS) {
        bins none = {0}; bins one = {1}; bins more = {[2 : 4]};
      }
      cp_parked: coverpoint parked_busy iff (event_kind == EV_STATUS) {
        bins none = {0}; bins one = {1}; bins more = {[2 : 4]};
      }
      cp_bulk_streaming: coverpoint bulk_streaming iff (event_kind == EV_URGENT) {
        bins level[] = {[0 : 3]};
      }
      cp_kv_reads: coverpoint kv_reads_open iff (event_kind == EV_READ && kv_read) {
        bins one = {1}; bins some = {[2 : 15]}; bins half = {16}; bins many = {[17 : 31]};
        bins full = {32};
      }
      cp_reads: coverpoint reads_open iff (event_kind == EV_READ) {
        bins one = {1}; bins some = {[2 : 15]}; bins half = {16}; bins many = {[17 : 31]};
        bins full = {32};
      }
      cp_writes: coverpoint writes_open iff (event_kind == EV_WRITE) {bins level[] = {[1 : 8]};}
    endgroup

    // Sampled at each read issue, stall, response and completion ring read
    covergroup cg_memory;
      cp_latency: coverpoint latency iff (event_kind == EV_READ && !measure) {
        bins low = {100}; bins mid = {[101 : 399]}; bins high = {400};
      }
      cp_stall: coverpoint stall_channel iff (event_kind == EV_STALL) {
        bins ar = {0}; bins r = {1}; bins aw = {2}; bins w = {3}; bins b = {4};
      }
      cp_read_resp: coverpoint read_resp iff (event_kind == EV_READ_RESP) {
        bins okay = {0}; bins slverr = {2}; bins decerr = {3};
      }
      cp_write_resp: coverpoint write_resp iff (event_kind == EV_WRITE_RESP) {
        bins okay = {0}; bins slverr = {2}; bins decerr = {3};
      }
      cp_cring_full: coverpoint cring_full iff (event_kind == EV_CRING);
    endgroup

    // Sampled at each register access, each value written to a checked
    // field, and each case that the registers test provokes. Register index
    // 31 stands for every unused offset.
    covergroup cg_csr;
      cp_reg: coverpoint reg_index iff (event_kind == EV_ACCESS) {bins offset[] = {[0 : 31]};}
      cp_dir: coverpoint reg_write iff (event_kind == EV_ACCESS);
      cp_reg_dir: cross cp_reg, cp_dir;
      cp_strobe: coverpoint strobe_kind iff (event_kind == EV_ACCESS && reg_write) {
        bins none = {0}; bins single = {1}; bins partial = {2}; bins full = {3};
      }
      cp_kv_heads: coverpoint field_value iff (event_kind == EV_VALUE && range_register == 0) {
        bins zero = {0}; bins one = {1}; bins mid = {[2 : 255]}; bins top = {256};
        bins above = {[257 : 511]};
      }
      cp_kv_inflight: coverpoint field_value iff (event_kind == EV_VALUE && range_register == 1) {
        bins zero = {0}; bins one = {1}; bins mid = {[2 : 15]}; bins reset = {16};
        bins high = {[17 : 31]}; bins top = {32}; bins above = {[33 : 63]};
      }
      cp_ring_size: coverpoint field_value iff (event_kind == EV_VALUE && range_register == 2) {
        bins zero = {0}; bins mid = {[1 : 11]}; bins top = {12}; bins above = {[13 : 15]};
      }
      cp_wrap: coverpoint index_wrap iff (event_kind == EV_VALUE && range_register == 3) {
        bins wrapped = {1};
      }
      cp_special: coverpoint special_access iff (event_kind == EV_SPECIAL) {
        bins w1c_meets_set = {0};
        bins read_write_same_cycle = {1};
        bins access_after_reset = {2};
      }
    endgroup

    // ---- Merge jobs ----
    // Row kinds of a merge, one bit each in aw_tb_job.row_kinds. Hidden
    // stands for NaN or infinite results in a partial whose y is negative
    // infinity, which the row must ignore.
    localparam int MERGE_RECORD = 0;
    localparam int MERGE_ROW = 1;
    localparam int MERGE_WAIT = 2;
    localparam int MERGE_WINDOW = 3;
    localparam int ROW_SKIPPED = 0;
    localparam int ROW_EMPTY = 1;
    localparam int ROW_NAN_LSE = 2;
    localparam int ROW_INF_LSE = 3;
    localparam int ROW_NAN_ELEMENT = 4;
    localparam int ROW_INF_ELEMENT = 5;
    localparam int ROW_HIDDEN = 6;
    localparam int ROW_KINDS = 7;
    int                merge_event;
    int unsigned       merge_k;
    int                merge_op;
    bit                merge_ok;
    bit                merge_straddle;
    int                row_kind;

    covergroup cg_merge;
      cp_k: coverpoint merge_k iff (merge_event == MERGE_RECORD) {
        bins one = {1}; bins some = {[2 : 63]}; bins top = {64};
      }
      cp_error: coverpoint merge_op iff (merge_event == MERGE_RECORD) {
        bins desc_check = {AW_OP_DESC_CHECK};
        bins list_read = {AW_OP_LIST_READ};
        bins list_check = {AW_OP_LIST_CHECK};
        bins lse_read = {AW_OP_LSE_READ};
        bins result_read = {AW_OP_PARTIAL_READ};
        bins result_write = {AW_OP_RESULT_WRITE};
      }
      cp_straddle: coverpoint merge_straddle iff (merge_event == MERGE_RECORD && merge_ok) {
        bins straddling = {1};
      }
      cp_row: coverpoint row_kind iff (merge_event == MERGE_ROW) {
        bins skipped = {ROW_SKIPPED};
        bins empty = {ROW_EMPTY};
        bins nan_lse = {ROW_NAN_LSE};
        bins inf_lse = {ROW_INF_LSE};
        bins nan_element = {ROW_NAN_ELEMENT};
        bins inf_element = {ROW_INF_ELEMENT};
        bins hidden = {ROW_HIDDEN};
      }
      cp_urgent_wait: coverpoint merge_event {bins waited = {MERGE_WAIT};}
      cp_end_window: coverpoint merge_event {bins met = {MERGE_WINDOW};}
    endgroup

    // ---- Tree jobs ----
    // Row maps of a tree job, and the row kinds of an ok tree job. A late
    // row sees no token of the first visited page and some token later.
    localparam int MAP_WORDS = 0;
    localparam int MAP_FOUR = 1;
    localparam int MAP_ONE = 2;
    localparam int MAP_GIVEN = 3;
    localparam int TREE_RECORD = 0;
    localparam int TREE_ROW = 1;
    localparam int TREE_ZERO_WORD = 0;
    localparam int TREE_UNSEEN = 1;
    localparam int TREE_ALL_UNSEEN = 2;
    localparam int TREE_LATE = 3;
    localparam int TREE_NAN_HIDDEN = 4;
    localparam int TREE_NAN_SOME = 5;
    localparam int TREE_FAIL_LEN_ZERO = 1;
    localparam int TREE_FAIL_BAD_T = 2;
    localparam int TREE_FAIL_LINE1 = 3;
    int                tree_event;
    bit          [1:0] tree_status;
    int                tree_fail;
    bit                tree_ok;
    int unsigned       tree_t;
    bit                tree_across;
    int                tree_block_only;
    bit                tree_len_eq_t;
    int unsigned       tree_qp;
    int                tree_map;
    bit                tree_append;
    int unsigned       tree_slot;
    bit                tree_parked;
    int                tree_row;

    covergroup cg_tree;
      cp_status: coverpoint tree_status iff (tree_event == TREE_RECORD);
      cp_fail: coverpoint tree_fail iff (tree_event == TREE_RECORD) {
        bins len_zero = {TREE_FAIL_LEN_ZERO};
        bins bad_t = {TREE_FAIL_BAD_T};
        bins line1 = {TREE_FAIL_LINE1};
      }
      cp_t: coverpoint tree_t iff (tree_event == TREE_RECORD && tree_ok) {
        bins one = {1}; bins some = {[2 : 15]}; bins top = {16};
      }
      cp_across: coverpoint tree_across iff (tree_event == TREE_RECORD && tree_ok);
      cp_block_only: coverpoint tree_block_only iff (tree_event == TREE_RECORD && tree_ok) {
        bins none = {0}; bins query = {1}; bins previous = {2}; bins both = {3};
      }
      cp_len_eq_t: coverpoint tree_len_eq_t iff (tree_event == TREE_RECORD && tree_ok) {
        bins equal = {1};
      }
      cp_qp: coverpoint tree_qp iff (tree_event == TREE_RECORD && tree_ok) {
        bins first = {0}; bins low = {[1 : 510]}; bins extent_step = {[511 : 512]};
        bins high = {[513 : 16382]}; bins last = {16383};
      }
      cp_map: coverpoint tree_map iff (tree_event == TREE_RECORD && tree_ok) {
        bins four_nodes = {MAP_FOUR}; bins one_node = {MAP_ONE};
      }
      cp_append_slot: coverpoint tree_slot iff (tree_event == TREE_RECORD && tree_ok && tree_append) {
        bins new_page = {0}; bins middle = {[1 : 62]}; bins last = {63};
      }
      cp_parked: coverpoint tree_parked iff (tree_event == TREE_RECORD && tree_ok) {
        bins parked = {1};
      }
      cp_row: coverpoint tree_row iff (tree_event == TREE_ROW) {
        bins zero_word = {TREE_ZERO_WORD};
        bins unseen = {TREE_UNSEEN};
        bins all_unseen = {TREE_ALL_UNSEEN};
        bins late = {TREE_LATE};
        bins nan_hidden = {TREE_NAN_HIDDEN};
        bins nan_some = {TREE_NAN_SOME};
      }
    endgroup

    function new(int variant_code);
      variant = variant_code;
      cg_tree = new();
      cg_merge = new();
      cg_mask = new();
      cg_status = new();
      cg_append = new();
      cg_tail = new();
      cg_f8 = new();
      cg_occupancy = new();
      cg_memory = new();
      cg_csr = new();
    endfunction

    static function int scale_class(bit [31:0] value);
      if (value[30:0] == 0) return 0;
      if (value[30:23] == 0) return 1;
      return 2;
    endfunction

    // 0 zero, 1 subnormal, 2 normal below 448, 3 448, 4 NaN
    static function int e4m3_class(bit [7:0] code);
      if (code[6:0] == 7'h7F) return 4;
      if (code[6:0] == 7'h7E) return 3;
      if (code[6:3] != 0) return 2;
      return code[2:0] == 0 ? 0 : 1;
    endfunction

    // At the doorbell
    function void sample_job(aw_tb_job j);
      if (j.merge) return;
      win_en = j.mask.win_en;
      dilated = j.mask.n != 0;
      global_on = j.mask.g != 0;
      bitmap = j.mask.bitmap;
      pages = j.visited.size();
      window = j.mask.w;
      dilated_pages = j.mask.n;
      stride = j.mask.d;
      globals = j.mask.g;
      summary_bits = 0;
      for (int i = 0; i <= j.qp / 64 && i < 256; i++) summary_bits += j.mask.summary[i];
      query_visited = 1'b0;
      foreach (j.visited[i]) if (j.visited[i] == j.qp) query_visited = 1'b1;
      cg_mask.sample();
    endfunction

    // At the record, with the model's prediction
    function void sample_record(aw_tb_job j, bit [127:0] record);
      if (j.merge) begin
        sample_merge(j, record);
        return;
      end
      status = record[33:32];
      urgent = j.urgent;
      fail_op = j.exp.fail_op;
      desc_check = j.exp.desc_check;
      mask_check = j.exp.mask_check;
      error_position = record[79:64] == 0 ? 0 : record[79:64] + 1 >= j.visited.size() ? 2 : 1;
      append = j.job.append && j.job.len != 0;
      append_outcome = j.exp.append_optional ? 2 : j.exp.append_written ? 1 : 0;
      slot = (j.job.len - 1) % 64;
      saturations = record[95:80];
      append_nan = j.append_nan;
      zero_scale = j.kscale_class == 0 || j.vscale_class == 0;
      parked = j.was_parked;
      query_visited = 1'b0;
      foreach (j.visited[i]) if (j.visited[i] == j.qp) query_visited = 1'b1;
      tail_tokens = j.job.len - 64 * j.qp;
      poisoned = j.poisoned;
      kscale_class = j.kscale_class;
      vscale_class = j.vscale_class;
      cg_status.sample();
      cg_append.sample();
      cg_tail.sample();
      if (variant == AW_VARIANT_F8) sample_f8(j);
      if (j.job.tree) sample_tree(j, record);
    endfunction

    // Pages visited for the block alone: bit 0 the query page, bit 1 the page before it
    static function int block_only_pages(aw_tb_job j);
      int kind = 0;
      foreach (j.exp.visited[i])
        if (i < j.exp.block_only.size() && j.exp.block_only[i])
          kind |= j.exp.visited[i] == j.qp ? 1 : 2;
      return kind;
    endfunction

    function void sample_tree(aw_tb_job j, bit [127:0] record);
      bit [15:0] first_page = '0;
      bit [15:0] low_bits;
      bit [ 5:0] kinds = '0;
      int        unseen = 0;
      bit        nan_rows = 1'b0;
      bit        clean_rows = 1'b0;
      tree_event = TREE_RECORD;
      tree_status = record[33:32];
      tree_ok = tree_status == 0;
      tree_fail = j.exp.fail_op == AW_OP_DESC_CHECK && j.exp.desc_check == 3 ? TREE_FAIL_LEN_ZERO :
          j.exp.fail_op == AW_OP_MASK_CHECK && j.exp.mask_check == 6 ? TREE_FAIL_BAD_T :
          j.exp.fail_op == AW_OP_MASK_READ && j.line1_error ? TREE_FAIL_LINE1 : 0;
      tree_t = j.exp.tree_t;
      tree_across = j.job.len < tree_t + 64 * j.qp;
      tree_block_only = block_only_pages(j);
      tree_len_eq_t = j.job.len == tree_t;
      tree_qp = j.qp;
      tree_map = j.tree_map;
      tree_append = j.job.append;
      tree_slot = (j.job.len - 1) % 64;
      tree_parked = j.was_parked;
      cg_tree.sample();
      if (!tree_ok) return;

      low_bits = 16'((32'd1 << tree_t) - 1);
      if (j.exp.visited.size() != 0)
        for (int t = 0; t < 64; t++)
          first_page |= aw_model::token_rows(j.job, j.mask, j.exp.visited[0], j.exp.block_only[0], t);
      for (int r = 0; r < 16; r++) begin
        bit nan_row = j.exp.row_nan_k[r];
        for (int d = 0; d < 128; d++) nan_row |= j.exp.row_nan_v[r][d];
        if ((j.exp.rows[r] & low_bits) == 0) kinds[TREE_ZERO_WORD] = 1'b1;
        if (j.exp.row_empty[r]) unseen++;
        if (!j.exp.row_empty[r] && !first_page[r]) kinds[TREE_LATE] = 1'b1;
        if (nan_row) nan_rows = 1'b1;
        else clean_rows = 1'b1;
      end
      kinds[TREE_UNSEEN] = unseen != 0;
      kinds[TREE_ALL_UNSEEN] = unseen == 16;
      kinds[TREE_NAN_HIDDEN] = j.hidden_nan;
      kinds[TREE_NAN_SOME] = nan_rows && clean_rows;
      tree_event = TREE_ROW;
      for (int kind = 0; kind < 6; kind++)
        if (kinds[kind]) begin
          tree_row = kind;
          cg_tree.sample();
        end
    endfunction

    // A partial that is not 4 KiB aligned has its results across a boundary
    function void sample_merge(aw_tb_job j, bit [127:0] record);
      merge_event = MERGE_RECORD;
      merge_k = j.job.len;
      merge_op = j.exp.fail_op;
      merge_ok = record[33:32] == 0;
      merge_straddle = 1'b0;
      foreach (j.entries[e]) if (j.entries[e][11:0] != 0) merge_straddle = 1'b1;
      cg_merge.sample();
      if (!merge_ok) return;
      merge_event = MERGE_ROW;
      for (int r = 0; r < 16; r++)
        for (int kind = 0; kind < ROW_KINDS; kind++)
          if (j.row_kinds[r][kind]) begin
            row_kind = kind;
            cg_merge.sample();
          end
    endfunction

    // MERGE_WAIT or MERGE_WINDOW
    function void sample_merge_event(int kind);
      merge_event = kind;
      cg_merge.sample();
    endfunction

    function void sample_f8(aw_tb_job j);
      bit [3:0] outcomes;
      f8_event = F8_RECORD;
      cg_f8.sample();
      f8_event = F8_ELEMENT;
      for (int c = 0; c < 5; c++) begin
        element_class = c;
        if (j.e4m3_classes[c]) cg_f8.sample();
      end
      if (!j.exp.append_written) return;
      outcomes = {j.exp.tally.nans != 0, j.exp.tally.saturations != 0, j.exp.tally.ties != 0,
                  j.exp.tally.subnormals != 0};
      f8_event = F8_APPEND;
      for (int c = 0; c < 4; c++) begin
        append_class = c;
        if (outcomes[c]) cg_f8.sample();
      end
    endfunction

    function void sample_occupancy(bit [31:0] status_reg);
      event_kind = EV_STATUS;
      busy = $countones(status_reg[3:0]);
      urgent_busy = $countones(status_reg[7:4]);
      parked_busy = $countones(status_reg[11:8]);
      cg_occupancy.sample();
    endfunction

    function void sample_urgent_doorbell(int unsigned streaming);
      event_kind = EV_URGENT;
      bulk_streaming = streaming > 3 ? 3 : streaming;
      cg_occupancy.sample();
    endfunction

    function void sample_read_issue(int unsigned open, int unsigned kv_open, bit kv,
                                    int unsigned delay, bit measure_mode);
      event_kind = EV_READ;
      reads_open = open;
      kv_reads_open = kv_open;
      kv_read = kv;
      latency = delay;
      measure = measure_mode;
      cg_occupancy.sample();
      cg_memory.sample();
    endfunction

    function void sample_write_issue(int unsigned open);
      event_kind = EV_WRITE;
      writes_open = open;
      cg_occupancy.sample();
    endfunction

    function void sample_stall(int channel);
      event_kind = EV_STALL;
      stall_channel = channel;
      cg_memory.sample();
    endfunction

    function void sample_read_resp(bit [1:0] resp);
      event_kind = EV_READ_RESP;
      read_resp = resp;
      cg_memory.sample();
    endfunction

    function void sample_write_resp(bit [1:0] resp);
      event_kind = EV_WRITE_RESP;
      write_resp = resp;
      cg_memory.sample();
    endfunction

    function void sample_cring(bit full);
      event_kind = EV_CRING;
      cring_full = full;
      cg_memory.sample();
    endfunction

    function void sample_csr(bit [11:0] addr, bit write, bit [3:0] strobe);
      event_kind = EV_ACCESS;
      reg_index = csr_index(addr);
      reg_write = write;
      strobe_kind = strobe == 0 ? 0 : strobe == 4'hF ? 3 : $countones(strobe) == 1 ? 1 : 2;
      cg_csr.sample();
    endfunction

    // Field 0 KV_HEADS, 1 KV_INFLIGHT, 2 a ring size, 3 a producer index
    // write, wrapped when it crosses a multiple of the ring size
    function void sample_csr_value(int field, int unsigned value, bit wrapped = 1'b0);
      event_kind = EV_VALUE;
      range_register = field;
      field_value = value;
      index_wrap = wrapped;
      cg_csr.sample();
    endfunction

    // 0 W1C meeting a set, 1 read and write in one cycle, 2 access right
    // after a reset
    function void sample_special(int kind);
      event_kind = EV_SPECIAL;
      special_access = kind;
      cg_csr.sample();
    endfunction

    static function int csr_index(bit [11:0] addr);
      bit [11:0] mapped[31] = '{
          12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h020, 12'h024,
          12'h028, 12'h02C, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h060, 12'h064,
          12'h068, 12'h06C, 12'h070, 12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h0A0,
          12'h0A4, 12'h0A8, 12'h0AC, 12'h0B0
      };
      foreach (mapped[i]) if (mapped[i] == {addr[11:2], 2'b00}) return i;
      return 31;
    endfunction

    function void report();
      $display(
          "COVERAGE mask=%0.1f status=%0.1f append=%0.1f tail=%0.1f occupancy=%0.1f memory=%0.1f csr=%0.1f",
          cg_mask.get_coverage(), cg_status.get_coverage(), cg_append.get_coverage(),
          cg_tail.get_coverage(), cg_occupancy.get_coverage(), cg_memory.get_coverage(),
          cg_csr.get_coverage());
      $display("COVERAGE merge=%0.1f tree=%0.1f", cg_merge.get_coverage(), cg_tree.get_coverage());
      if (variant == AW_VARIANT_F8) $display("COVERAGE f8=%0.1f", cg_f8.get_coverage());
    endfunction
  endclass

  aw_tb_cov tb_cov;

  // ---------------------------------------------------------------------------
  // Environment: layout, generators and scoreboard
  // ---------------------------------------------------------------------------

  class aw_tb_env;
    aw_cfg              cfg;
    aw_model            model;
    aw_tb_cov           cov;
    aw_tb_job           jobs                  [$];
    aw_tb_job           pending               [$];
    int                 errors;
    int                 records;
    int                 failed_records;
    longint             page_sum;
    longint             saturation_sum;
    real                worst_err;
    int                 undefined_skipped;
    bit          [47:0] next_addr;
    bit          [30:0] next_ppn;
    bit          [31:0] next_seq;
    bit          [31:0] next_tag;
    bit                 poison_tail;
    string              dump_dir;
    bit                 verbose;
    longint             record_write_cycle[bit     [47:0]];
    bit          [127:0] record_attempt    [bit     [47:0]];
    bit          [  1:0] record_resp       [bit     [47:0]];

    // ---- Rings ----
    bit          [47:0] uring_base                          = 48'h0000_0010_0000;
    bit          [47:0] bring_base                          = 48'h0000_0011_0000;
    bit          [47:0] cring_base                          = 48'h0000_0012_0000;
    int unsigned        uring_log2                          = 3;
    int unsigned        bring_log2                          = 4;
    int unsigned        cring_log2                          = 4;
    bit          [15:0] uring_prod;
    bit          [15:0] bring_prod;
    bit          [15:0] cring_cons;

    function new(int variant, int kv_heads);
      cfg = new();
      cfg.variant = variant;
      cfg.kv_heads = kv_heads;
      cfg.kv_base = 48'h0040_0000_0000;
      tb_kv_base = cfg.kv_base;
      model = new();
      cov = new(variant);
      next_addr = 48'h0000_0100_0000;
      next_ppn = 31'd16;
      next_seq = 32'h5000;
      next_tag = 32'hA000_0001;
    endfunction

    function void error(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    // Forget everything in flight, as after a reset of the block and memory
    function void abandon();
      foreach (pending[i]) pending[i].done = 1'b1;
      pending.delete();
      uring_prod = 0;
      bring_prod = 0;
      cring_cons = 0;
      tb_log.reads.delete();
      tb_log.read_ends.delete();
      tb_log.writes.delete();
      recent.delete();
    endfunction

    // ---- Layout ----
    function int unsigned page_bytes();
      return cfg.variant ? 16384 : 32768;
    endfunction

    function bit [47:0] alloc(int unsigned bytes, int unsigned align = 4096);
      bit [47:0] addr = align_up(next_addr, align);
      next_addr = addr + align_up(bytes, 64);
      return addr;
    endfunction

    function bit [47:0] page_addr(aw_tb_seq s, int page);
      return cfg.kv_base + (48'(s.ppn[page]) * cfg.kv_heads + s.head) * page_bytes();
    endfunction

    function aw_tb_seq new_seq(int unsigned max_pages, int head = -1);
      aw_tb_seq s = new();
      s.seq = next_seq++;
      s.head = head < 0 ? 8'($urandom_range(0, cfg.kv_heads - 1)) : 8'(head);
      s.max_pages = max_pages;
      s.btaddr = alloc(4 * max_pages);
      if (cfg.variant) s.scaddr = alloc(8 * max_pages * cfg.kv_heads);
      return s;
    endfunction

    // ---- Contents ----
    function void fill_kv(aw_tb_seq s, int page, int valid_tokens, real range = 2.0);
      bit [ 47:0] base = page_addr(s, page);
      int         half = page_bytes() / 2;
      int         row_bytes = cfg.variant ? 128 : 256;
      bit [511:0] line;
      for (int part = 0; part < 2; part++) begin
        for (int offset = 0; offset < half; offset += 64) begin
          int token = offset / row_bytes;
          bit stale = token >= valid_tokens;
          if (cfg.variant == AW_VARIANT_F8) begin
            for (int b = 0; b < 64; b++)
              line[8*b+:8] = stale && poison_tail ? (b % 2 ? 8'h7F : 8'hFF) : rand_e4m3();
          end else if (cfg.variant) begin
            for (int b = 0; b < 64; b++) line[8*b+:8] = 8'($urandom_range(0, 255));
          end else begin
            for (int e = 0; e < 32; e++) begin
              if (stale && poison_tail) begin
                case ($urandom_range(
                    0, 2
                ))
                  0: line[16*e+:16] = BF16_POS_INF;
                  1: line[16*e+:16] = BF16_NEG_INF;
                  default: line[16*e+:16] = BF16_NAN;
                endcase
              end else line[16*e+:16] = to_bf16(rand_real(range));
            end
          end
          tb_mem.write_line(base + part * half + offset, line, '1);
        end
      end
      if (cfg.variant) begin
        bit [47:0] entry = s.scaddr + 8 * (page * cfg.kv_heads + s.head);
        tb_mem.write32(entry, to_fp32(0.004 + rand_real(0.002) + 0.002));
        tb_mem.write32(entry + 4, to_fp32(0.004 + rand_real(0.002) + 0.002));
      end
      s.filled[page] = 1'b1;
    endfunction

    // Block-table entries 0 to qp, valid unless the sequence marks them
    // invalid, written a line at a time
    function void fill_table(aw_tb_seq s, int qp);
      for (int first = 0; first <= qp; first += 16) begin
        bit [511:0] line = '0;
        bit [ 63:0] strb = '0;
        for (int e = 0; e < 16 && first + e <= qp; e++) begin
          int p = first + e;
          if (!s.ppn.exists(p)) s.ppn[p] = next_ppn++;
          line[32*e+:32] = {!s.invalid.exists(p), s.ppn[p]};
          strb[4*e+:4]   = 4'hF;
        end
        tb_mem.write_line(s.btaddr + 4 * first, line, strb);
      end
    endfunction

    function void fill_q(aw_tb_job j, real range = 2.0);
      bit [511:0] line;
      for (int offset = 0; offset < 4096; offset += 64) begin
        for (int e = 0; e < 32; e++) line[16*e+:16] = to_bf16(rand_real(range));
        tb_mem.write_line(j.job.qaddr[47:0] + offset, line, '1);
      end
    endfunction

    function void fill_append_source(aw_tb_job j, real range = 2.0);
      bit [511:0] line;
      for (int offset = 0; offset < 512; offset += 64) begin
        for (int e = 0; e < 32; e++) line[16*e+:16] = to_bf16(rand_real(range));
        tb_mem.write_line(j.job.apaddr[47:0] + offset, line, '1);
      end
    endfunction

    // ---- Job construction ----
    // Allocates the job's structures, writes Q, mask, block table, append
    // source and the KV pages that it visits. The caller may change memory
    // before the doorbell. Q sits on a 4 KiB boundary unless q_offset gives
    // its distance past one, a multiple of 64 below 4,096.
    function aw_tb_job make_job(aw_tb_seq s, int unsigned len, bit append, aw_maskd mask,
                                bit urgent = 1'b0, string name = "job", int q_offset = -1,
                                bit tree = 1'b0);
      aw_tb_job j = new();
      aw_job    d = new();
      j.name = name;
      j.seq = s;
      j.mask = mask;
      j.urgent = urgent;
      d.tag = next_tag++;
      d.seq = s.seq;
      d.len = len;
      d.append = append;
      d.tree = tree;
      d.head = s.head;
      d.scale = to_fp32(1.0 / $sqrt(128.0));
      d.qaddr = q_offset < 0 ? alloc(4096) : alloc(q_offset + 4096) + 48'(q_offset);
      d.btaddr = s.btaddr;
      d.scaddr = cfg.variant ? s.scaddr : 64'h0;
      d.maskaddr = alloc(128 + 64 * 32, 128);
      d.outaddr = alloc(4160);
      d.apaddr = append ? alloc(512) : 64'h0;
      j.job = d;
      j.qp = len == 0 ? -1 : (len - 1) / 64;
      mask.store(tb_mem, d.maskaddr[47:0], tree);
      fill_q(j);
      if (append) fill_append_source(j, cfg.variant ? 0.6 : 2.0);
      if (len != 0) begin
        fill_table(s, j.qp);
        model.visited_pages(d, mask, j.visited);
        foreach (j.visited[i]) begin
          if (!s.filled.exists(j.visited[i]))
            fill_kv(s, j.visited[i], j.visited[i] == j.qp ? len - 64 * j.qp : 64);
        end
        if (append && !s.filled.exists(j.qp)) fill_kv(s, j.qp, len - 64 * j.qp);
      end
      return j;
    endfunction

    // Mask with a window of w pages behind the query page
    function aw_maskd window_mask(int w);
      aw_maskd m = new();
      m.win_en = 1'b1;
      m.w = 8'(w);
      return m;
    endfunction

    function aw_maskd global_mask(int unsigned pages[$]);
      aw_maskd m = new();
      m.g = 4'(pages.size());
      foreach (pages[i]) m.globals[i] = 16'(pages[i]);
      return m;
    endfunction

    function aw_maskd random_mask(int unsigned qp, int max_pages);
      aw_mask_shape shape = new();
      int unsigned  pages         [$];
      aw_job        probe = new();
      probe.len = 64 * qp + 1;
      for (int attempt = 0; attempt < 50; attempt++) begin
        shape.qp = qp;
        if (!shape.randomize()) error("mask shape randomize failed");
        model.visited_pages(probe, shape.mask, pages);
        if (pages.size() <= max_pages) return shape.mask;
      end
      return window_mask(0);
    endfunction

    // ---- Merge jobs ----
    // A partial holds results drawn from [-range, range) and log-sum-exps
    // from [lse_low, lse_high], offset bytes past a 4 KiB boundary
    function bit [47:0] make_partial(real range = 2.0, real lse_low = -4.0, real lse_high = 8.0,
                                     int offset = 0);
      bit [ 47:0] addr = alloc(offset + 4160) + 48'(offset);
      bit [511:0] line;
      for (int b = 0; b < 64; b++) begin
        for (int e = 0; e < 32; e++) line[16*e+:16] = to_bf16(rand_real(range));
        tb_mem.write_line(addr + 64 * b, line, '1);
      end
      line = '0;
      for (int r = 0; r < 16; r++)
        line[32*r+:32] = real_to_fp32(lse_low + (lse_high - lse_low) *
                                      real'($urandom_range(0, 1 << 20)) / real'(1 << 20));
      tb_mem.write_line(addr + 4096, line, '1);
      return addr;
    endfunction

    function void set_partial_lse(bit [47:0] partial, int row, bit [31:0] value);
      tb_mem.write32(partial + 4096 + 4 * row, value);
    endfunction

    function void set_partial_row(bit [47:0] partial, int row, bit [15:0] value);
      bit [511:0] line;
      for (int e = 0; e < 32; e++) line[16*e+:16] = value;
      for (int l = 0; l < 4; l++) tb_mem.write_line(partial + 256 * row + 64 * l, line, '1);
    endfunction

    // A pair of its own for a merge that no other job depends on
    function aw_tb_seq merge_seq();
      aw_tb_seq s = new();
      s.seq  = next_seq++;
      s.head = 8'($urandom_range(0, cfg.kv_heads - 1));
      return s;
    endfunction

    // The list sits list_offset bytes past a 4 KiB boundary. The fields that
    // a merge does not use are left 0, and the entries past K in the last
    // line too unless junk_tail asks for addresses that would fail the check.
    function aw_tb_job make_merge(bit [47:0] partials[$], string name = "merge",
                                  aw_tb_seq s = null, int list_offset = 0, bit junk_tail = 1'b0);
      aw_tb_job j = new();
      aw_job    d = new();
      j.name    = name;
      j.merge   = 1'b1;
      j.mask    = new();
      j.qp      = -1;
      j.seq     = s == null ? merge_seq() : s;
      j.entries = partials;
      d.tag     = next_tag++;
      d.seq     = j.seq.seq;
      d.head    = j.seq.head;
      d.kind    = 1'b1;
      d.len     = partials.size();
      d.qaddr   = alloc(list_offset + 512) + 48'(list_offset);
      d.outaddr = alloc(4160);
      j.job     = d;
      write_list(j, junk_tail);
      return j;
    endfunction

    function void write_list(aw_tb_job j, bit junk_tail = 1'b0);
      int lines = (j.entries.size() + 7) / 8;
      for (int e = 0; e < 8 * lines; e++) begin
        bit [63:0] entry = e < j.entries.size() ? 64'(j.entries[e]) :
            junk_tail ? {16'hDEAD, 32'($urandom), 10'($urandom), 6'h24} : 64'h0;
        tb_mem.write64(j.job.qaddr[47:0] + 8 * e, entry);
      end
      foreach (j.entries[e])
        for (int b = 0; b < 64; b++) tb_data_line[(j.entries[e] >> 6) + b] = 1'b1;
    endfunction

    function int unsigned list_bytes(aw_tb_job j);
      int unsigned count = j.job.len > 64 || j.job.len == 0 ? 0 : j.job.len;
      return 64 * ((count + 7) / 8);
    endfunction

    // The list, or all 4,160 bytes of a partial at an entry as built
    function bit is_merge_read(aw_tb_job j, bit [47:0] addr, int unsigned bytes);
      if (inside_range(addr, bytes, j.job.qaddr[47:0], list_bytes(j))) return 1;
      foreach (j.entries[e]) if (inside_range(addr, bytes, j.entries[e], 4160)) return 1;
      return 0;
    endfunction

    // y of a log-sum-exp, the FP32 product with log2(e)
    static function bit [31:0] merge_y(bit [31:0] lse);
      return real_to_fp32(fp32_to_real(lse) * fp32_to_real(32'h3FB8_AA3B));
    endfunction

    // Row kinds that the partials give, at the doorbell
    function void describe_merge(aw_tb_job j);
      bit [511:0] lse_lines[$];
      foreach (j.entries[e]) lse_lines.push_back(tb_mem.read_line(j.entries[e] + 4096));
      for (int r = 0; r < 16; r++) begin
        bit [6:0] kinds = '0;
        int       finite = 0;
        int       skipped = 0;
        foreach (j.entries[e]) begin
          bit [31:0] y = merge_y(lse_lines[e][32*r+:32]);
          bit        special = 1'b0;
          bit        nan = 1'b0;
          if (y[30:23] == 8'hFF && y[22:0] != 0) kinds[aw_tb_cov::ROW_NAN_LSE] = 1'b1;
          else if (y == 32'h7F80_0000) kinds[aw_tb_cov::ROW_INF_LSE] = 1'b1;
          else if (y == 32'hFF80_0000) skipped++;
          else finite++;
          for (int l = 0; l < 4; l++) begin
            bit [511:0] line = tb_mem.read_line(j.entries[e] + 256 * r + 64 * l);
            for (int k = 0; k < 32; k++)
              if (line[16*k+7+:8] == 8'hFF) begin
                special = 1'b1;
                if (line[16*k+:7] != 0) nan = 1'b1;
                else kinds[aw_tb_cov::ROW_INF_ELEMENT] |= y[30:23] != 8'hFF;
              end
          end
          if (nan && y[30:23] != 8'hFF) kinds[aw_tb_cov::ROW_NAN_ELEMENT] = 1'b1;
          if (special && y == 32'hFF80_0000) kinds[aw_tb_cov::ROW_HIDDEN] = 1'b1;
        end
        if (skipped != 0 && finite != 0) kinds[aw_tb_cov::ROW_SKIPPED] = 1'b1;
        if (skipped == j.entries.size()) kinds[aw_tb_cov::ROW_EMPTY] = 1'b1;
        j.row_kinds[r] = kinds;
      end
    endfunction

    // Reads of a finished merge against the bursts that the model lists.
    // Each read must be one of them, each partial's reads a leading part of
    // its bursts in their order, and partial e read before partial e + 1,
    // only after the whole list has returned. A burst the model needs must
    // be there. In an ok job no more than four partials may have reads out
    // at one time, because a buffer is freed only once all its reads are back.
    function void check_merge_reads(aw_tb_job j);
      aw_burst_t want[$] = j.exp.reads;
      int        used[$];
      int        last_partial = -1;
      longint    first_partial_read = -1;
      longint    opened[int];
      longint    closed[int];
      foreach (want[k]) used.push_back(-1);
      foreach (j.merge_bursts[i]) begin
        aw_rd_entry_t r = j.merge_bursts[i];
        int           hit = -1;
        int           p;
        foreach (want[k])
          if (hit < 0 && used[k] < 0 && want[k].addr == r.addr && want[k].beats == r.beats) hit = k;
        if (hit < 0) begin
          error($sformatf("%s: read of %0d beats at %h (cycle %0d) is none that the merge may issue",
                          j.name, r.beats, r.addr, r.cycle));
          continue;
        end
        used[hit] = i;
        p = want[hit].partial;
        if (p < 0) continue;
        if (first_partial_read < 0) first_partial_read = r.cycle;
        if (p < last_partial)
          error($sformatf("%s: read at %h of partial %0d issued after a read of partial %0d",
                          j.name, r.addr, p, last_partial));
        if (p > last_partial) last_partial = p;
        if (hit > 0 && want[hit-1].partial == p && used[hit-1] < 0)
          error($sformatf("%s: read at %h of partial %0d issued ahead of its read at %h",
                          j.name, r.addr, p, want[hit-1].addr));
        if (!opened.exists(p)) opened[p] = r.cycle;
        if (!closed.exists(p) || j.merge_ends[i] > closed[p] || j.merge_ends[i] < 0)
          closed[p] = j.merge_ends[i] < 0 ? 64'h7FFF_FFFF_FFFF_FFFF : j.merge_ends[i];
      end
      foreach (want[k])
        if (want[k].need && used[k] < 0)
          error($sformatf("%s: no read of %0d beats at %h (partial %0d)", j.name, want[k].beats,
                          want[k].addr, want[k].partial));
      if (first_partial_read >= 0 && first_partial_read <= j.list_end_cycle)
        error($sformatf("%s: first partial read at cycle %0d, the list returned at %0d", j.name,
                        first_partial_read, j.list_end_cycle));
      if (j.exp.status != 0) return;
      foreach (opened[p]) begin
        int open = 0;
        foreach (opened[q]) if (q != p && opened[q] < opened[p] && closed[q] >= opened[p]) open++;
        if (open >= 4)
          error($sformatf("%s: partial %0d read from cycle %0d while %0d other partials had reads out",
                          j.name, p, opened[p], open));
      end
    endfunction

    // Burst ends, matched to the oldest open merge read of that address and ID
    function void note_read_ends();
      while (tb_log.read_ends.size() != 0) begin
        aw_rd_entry_t r = tb_log.read_ends.pop_front();
        foreach (pending[i]) begin
          aw_tb_job j = pending[i];
          if (!j.merge) continue;
          foreach (j.merge_bursts[k])
            if (j.merge_ends[k] < 0 && j.merge_bursts[k].addr == r.addr &&
                j.merge_bursts[k].id == r.id) begin
              j.merge_ends[k] = r.cycle;
              if (inside_range(r.addr, 64 * r.beats, j.job.qaddr[47:0], list_bytes(j)) &&
                  r.cycle > j.list_end_cycle)
                j.list_end_cycle = r.cycle;
              break;
            end
        end
      end
    endfunction

    // An urgent merge that read nothing until the bulk merge ahead of it had
    // issued its last read
    aw_tb_job recent[$];

    function longint last_merge_read(aw_tb_job j);
      longint last = -1;
      foreach (j.merge_bursts[i]) if (j.merge_bursts[i].cycle > last) last = j.merge_bursts[i].cycle;
      return last;
    endfunction

    function void note_end(aw_tb_job j, bit [127:0] rec);
      if (j.accept_cycle >= 0) j.end_cycle = j.accept_cycle + longint'(rec[127:96]);
      foreach (recent[i]) begin
        aw_tb_job other = recent[i];
        if (j.merge && j.urgent && other.merge && !other.urgent && j.merge_bursts.size() != 0 &&
            other.accept_cycle < j.accept_cycle && j.accept_cycle < last_merge_read(other) &&
            j.merge_bursts[0].cycle > last_merge_read(other))
          cov.sample_merge_event(aw_tb_cov::MERGE_WAIT);
      end
      recent.push_back(j);
      if (recent.size() > 8) void'(recent.pop_front());
    endfunction

    // ---- Regions ----
    function bit inside_range(bit [47:0] addr, int unsigned bytes, bit [47:0] base,
                              longint unsigned size);
      return addr >= base && 64'(addr) + bytes <= 64'(base) + size;
    endfunction

    function bit is_kv_read(aw_tb_job j, bit [47:0] addr, int unsigned bytes);
      bit [47:0] page;
      if (!j.kv_page_built) begin
        foreach (j.visited[i]) j.kv_page[page_addr(j.seq, j.visited[i])] = 1'b1;
        j.kv_page_built = 1'b1;
      end
      if (addr < cfg.kv_base) return 0;
      page = cfg.kv_base + (addr - cfg.kv_base) / page_bytes() * page_bytes();
      return j.kv_page.exists(page) && inside_range(addr, bytes, page, page_bytes());
    endfunction

    // A NaN element in the K or V row of a token, in the variant's format
    function bit token_nan(bit [47:0] page, int token);
      int row_bytes = cfg.variant ? 128 : 256;
      for (int half = 0; half < 2; half++)
        for (int offset = 0; offset < row_bytes; offset += 64) begin
          bit [511:0] line = tb_mem.read_line(page + half * page_bytes() / 2 + row_bytes * token +
                                              offset);
          if (cfg.variant == AW_VARIANT_F8) begin
            for (int b = 0; b < 64; b++) if (line[8*b+:7] == 7'h7F) return 1;
          end else if (!cfg.variant) begin
            for (int e = 0; e < 32; e++) if (bf16_is_nan(line[16*e+:16])) return 1;
          end
        end
      return 0;
    endfunction

    // Hidden tokens lie only on the pages of the tree block
    function void describe_tree(aw_tb_job j);
      bit [47:0] mask_line = j.job.maskaddr[47:0] >> 6;
      j.line1_error = tb_mem.rd_err.exists(mask_line + 1) && !tb_mem.rd_err.exists(mask_line);
      j.hidden_nan = 1'b0;
      if (j.mask.t == 0 || j.mask.t > AW_TREE_T_MAX || j.mask.t > j.job.len) return;
      for (int p = j.qp - 1; p <= j.qp; p++) begin
        bit block_only;
        if (p < 0 || 64 * (p + 1) <= j.job.len - j.mask.t) continue;
        block_only = !model.page_selected(j.job, j.mask, p);
        for (int t = 0; t < 64 && 64 * p + t < j.job.len; t++)
          if (aw_model::token_rows(j.job, j.mask, p, block_only, t) == 0 &&
              token_nan(page_addr(j.seq, p), t))
            j.hidden_nan = 1'b1;
      end
    endfunction

    // Coverage facts of a job at its doorbell
    function void describe(aw_tb_job j);
      if (j.merge) begin
        describe_merge(j);
        return;
      end
      if (j.job.tree) describe_tree(j);
      j.poisoned = poison_tail;
      if (j.job.append)
        for (int d = 0; d < 256; d++) begin
          bit [15:0] element = tb_mem.read16(j.job.apaddr[47:0] + 2 * d);
          if (element[14:7] == 8'hFF && element[6:0] != 0) j.append_nan = 1'b1;
        end
      if (cfg.variant && j.qp >= 0) begin
        bit [47:0] entry = j.seq.scaddr + 8 * (j.qp * cfg.kv_heads + j.seq.head);
        j.kscale_class = aw_tb_cov::scale_class(tb_mem.read32(entry));
        j.vscale_class = aw_tb_cov::scale_class(tb_mem.read32(entry + 4));
      end
      if (cfg.variant == AW_VARIANT_F8)
        for (int i = 0; i < j.visited.size() && i < 2; i++) begin
          bit [47:0] page = page_addr(j.seq, j.visited[i]);
          int        valid = j.visited[i] == j.qp ? j.job.len - 64 * j.qp : 64;
          for (int half = 0; half < 2; half++)
            for (int offset = 0; offset < 128 * valid; offset += 64) begin
              bit [511:0] line = tb_mem.read_line(page + half * page_bytes() / 2 + offset);
              for (int b = 0; b < 64; b++)
                j.e4m3_classes[aw_tb_cov::e4m3_class(line[8*b+:8])] = 1'b1;
            end
        end
    endfunction

    function bit is_control_read(aw_tb_job j, bit [47:0] addr, int unsigned bytes);
      int          qp = j.qp < 0 ? 0 : j.qp;
      int unsigned bt_bytes = align_up(4 * (qp + 1), 64);
      if (inside_range(addr, bytes, j.desc_addr, 64)) return 1;
      if (inside_range(addr, bytes, j.job.qaddr[47:0], 4096)) return 1;
      if (inside_range(addr, bytes, j.job.maskaddr[47:0], j.mask_bytes())) return 1;
      if (inside_range(addr, bytes, j.job.btaddr[47:0], bt_bytes)) return 1;
      if (j.job.append && inside_range(addr, bytes, j.job.apaddr[47:0], 512)) return 1;
      if (cfg.variant) begin
        bit [47:0] sc_end = align_up(
            j.job.scaddr[47:0] + 8 * (qp * cfg.kv_heads + j.seq.head + 1), 64
        );
        if (inside_range(addr, bytes, j.job.scaddr[47:0], sc_end - j.job.scaddr[47:0])) return 1;
      end
      return 0;
    endfunction

    function bit is_append_write(aw_tb_job j, bit [47:0] addr, int unsigned bytes);
      bit [47:0] page;
      int        slot;
      int        row_bytes = cfg.variant ? 128 : 256;
      if (!j.job.append || j.qp < 0) return 0;
      page = page_addr(j.seq, j.qp);
      slot = (j.job.len - 1) % 64;
      return inside_range(
          addr, bytes, page + row_bytes * slot, row_bytes
      ) || inside_range(
          addr, bytes, page + page_bytes() / 2 + row_bytes * slot, row_bytes
      );
    endfunction

    function bit out_has_write_error(aw_tb_job j);
      for (int offset = 0; offset < 4160; offset += 64)
      if (tb_mem.wr_err.exists((j.job.outaddr[47:0] + offset) >> 6)) return 1;
      return 0;
    endfunction

    // ---- Mask lines ----
    // A mask descriptor spans at most 33 lines, or 34 with TREE set (its
    // header then takes two). A read of any of them past the job's start
    // read is an error, and so is any read of a LEN 0 job.
    function bit check_mask_read(aw_tb_job j, aw_rd_entry_t r);
      int unsigned allowed = j.mask_bytes() / AW_BEAT_BYTES;
      int unsigned span = aw_model::mask_header_lines(j.job) == 2 ?
                          AW_MASK_TREE_LINES_MAX : AW_MASK_LINES_MAX;
      bit          hit = 0;
      if (j.desc_err || j.merge) return 0;
      for (int k = 0; k < r.beats; k++) begin
        bit [47:0] line = r.addr + 48'(AW_BEAT_BYTES * k);
        int        index;
        if (line < j.job.maskaddr[47:0] ||
            line >= j.job.maskaddr[47:0] + 48'(span * AW_BEAT_BYTES))
          continue;
        hit   = 1;
        index = int'((line - j.job.maskaddr[47:0]) / AW_BEAT_BYTES);
        j.mask_line_read[index]++;
        if (index >= allowed)
          error($sformatf(
                "%s: read of mask line %0d at %h, outside lines 0 to %0d (LEN %0d)",
                j.name,
                index,
                line,
                int'(allowed) - 1,
                j.job.len
                ));
      end
      if (hit) j.mask_bursts.push_back(r);
      return hit;
    endfunction

    // The start read of a job that has finished: lines 0 to 1 + qp / 512,
    // each exactly once, in the bursts of the split rule and in their order
    function void check_start_read(aw_tb_job j);
      bit [47:0] addrs[$];
      int        beats[$];
      int        lines = aw_model::mask_read_lines(j.job);
      string     seen = "";
      string     want = "";
      string     wrong = "";
      for (int i = 0; i < lines; i++)
        if (!j.mask_line_read.exists(i) || j.mask_line_read[i] != 1)
          wrong = {wrong, $sformatf(" %0d (%0d)", i,
                                    j.mask_line_read.exists(i) ? j.mask_line_read[i] : 0)};
      if (wrong != "")
        error($sformatf("%s: of mask lines 0 to %0d, these were not read once (times read):%s",
                        j.name, lines - 1, wrong));
      aw_model::mask_read_bursts(j.job, addrs, beats);
      foreach (j.mask_bursts[i]) seen = {seen, $sformatf(" %h+%0d", j.mask_bursts[i].addr,
                                                         j.mask_bursts[i].beats)};
      foreach (addrs[i]) want = {want, $sformatf(" %h+%0d", addrs[i], beats[i])};
      if (seen != want)
        error($sformatf("%s: mask bursts%s, expected%s", j.name, seen, want));
    endfunction

    // ---- Bus log against the jobs in flight ----
    function void drain_log();
      while (tb_log.reads.size() != 0) begin
        aw_rd_entry_t r = tb_log.reads.pop_front();
        int unsigned  bytes = 64 * r.beats;
        bit           known = 0;
        foreach (pending[i]) if (check_mask_read(pending[i], r)) known = 1;
        foreach (pending[i]) begin
          aw_tb_job j = pending[i];
          if (j.merge) begin
            if (inside_range(r.addr, bytes, j.desc_addr, 64)) begin
              known = 1;
              if (j.accept_cycle < 0) j.accept_cycle = r.cycle;
            end else if (is_merge_read(j, r.addr, bytes)) begin
              known = 1;
              j.control_reads++;
              j.merge_bursts.push_back(r);
              j.merge_ends.push_back(-1);
            end
          end else if (is_kv_read(j, r.addr, bytes)) begin
            known = 1;
            j.kv_reads++;
            if (j.first_kv_cycle < 0) j.first_kv_cycle = r.cycle;
          end else if (is_control_read(j, r.addr, bytes)) begin
            known = 1;
            if (inside_range(r.addr, bytes, j.job.maskaddr[47:0], j.mask_bytes())) j.mask_reads++;
            if (inside_range(r.addr, bytes, j.desc_addr, 64) && j.accept_cycle < 0)
              j.accept_cycle = r.cycle;
            if (!inside_range(r.addr, bytes, j.desc_addr, 64)) j.control_reads++;
          end
        end
        if (!known)
          error($sformatf(
                "read of %0d beats at %h (cycle %0d) outside every job in flight",
                r.beats,
                r.addr,
                r.cycle
                ));
      end
      note_read_ends();
      while (tb_log.writes.size() != 0) begin
        aw_wr_entry_t w = tb_log.writes.pop_front();
        int unsigned  bytes = 64 * w.beats;
        bit           known = 0;
        // A ring of one to three entries is smaller than the line that
        // carries its record, so a record beat is also known by its strobes.
        bit record_beat = w.beats == 1 && w.first_byte[3:0] == 0 &&
                          w.first_strobe == 64'hFFFF << w.first_byte[5:0] &&
                          inside_range(w.first_byte, 16, cring_base, 16 << cring_log2);
        if (inside_range(w.addr, bytes, cring_base, 16 << cring_log2) || record_beat) begin
          known = 1;
          record_write_cycle[w.first_byte] = w.cycle;
          record_attempt[w.first_byte] = w.first_beat[8*w.first_byte[5:0]+:128];
          record_resp[w.first_byte] = w.resp;
          if (w.id != 0) error($sformatf("record write at %h on ID %0d", w.addr, w.id));
        end
        foreach (pending[i]) begin
          aw_tb_job j = pending[i];
          if (inside_range(w.addr, bytes, j.job.outaddr[47:0], 4160)) begin
            known = 1;
            j.result_writes++;
            j.last_result_cycle = w.cycle;
            for (int k = 0; k < w.beats; k++)
              j.result_line[int'((w.addr - j.job.outaddr[47:0]) >> 6) + k] = 1'b1;
            if (w.id != 0) error($sformatf("result write at %h on ID %0d", w.addr, w.id));
          end else if (is_append_write(j, w.addr, bytes)) begin
            known = 1;
            j.append_writes++;
            if (w.id != 1) error($sformatf("append write at %h on ID %0d", w.addr, w.id));
          end
        end
        if (!known)
          error($sformatf(
                "write of %0d beats at %h (cycle %0d) outside every job in flight",
                w.beats,
                w.addr,
                w.cycle
                ));
      end
      predict_ready();
    endfunction

    // ---- Prediction ----
    // A job with a bad descriptor fails its check before it could be parked
    function bit depends_on(aw_tb_job later, aw_tb_job earlier);
      return later.job.seq == earlier.job.seq && later.job.head == earlier.job.head &&
             (later.job.append || earlier.job.append) && !later.desc_err && !earlier.desc_err &&
             !later.bad_fields && !earlier.bad_fields;
    endfunction

    // The order of two dependent jobs is their acceptance order, which the
    // descriptor reads show. A job with a dependent partner in flight keeps a
    // snapshot from its doorbell until that order is known. Once accepted, it is
    // predicted from the snapshot if it runs first, or after the record of the
    // earlier partner from the memory that then holds its append.
    function void predict_ready();
      foreach (pending[i]) begin
        aw_tb_job j = pending[i];
        bit       blocked = 0;
        if (j.predicted) continue;
        if (j.snapshot != null) begin
          bit earlier = 0;
          if (j.accept_cycle < 0) continue;
          foreach (j.partners[k]) begin
            aw_tb_job partner = j.partners[k];
            if (partner.accept_cycle >= 0 && partner.accept_cycle < j.accept_cycle) begin
              earlier = 1;
              if (!partner.done) blocked = 1;
            end
          end
          if (blocked) continue;
          j.was_parked = earlier;
          if (earlier) j.snapshot = tb_mem.clone();
        end else begin
          j.snapshot = tb_mem.clone();
        end
        if (verbose)
          $display(
              "[%0d] predict %s (accepted at %0d, %s)",
              tb_cycle,
              j.name,
              j.accept_cycle,
              j.was_parked ? "after its partner" : "from its doorbell"
          );
        j.exp = model.predict(j.snapshot, cfg, j.job, j.desc_err, j.urgent, j.ring_index);
        j.predicted = 1'b1;
        if (dump_dir != "")
          model.dump_case({dump_dir, "/", j.name, ".json"}, j.snapshot, cfg, j.job, j.exp);
        j.snapshot = null;
      end
    endfunction

    // At the doorbell
    function void take_snapshots(aw_tb_job batch[$]);
      foreach (batch[i]) begin
        aw_tb_job j = batch[i];
        foreach (pending[k])
        if (pending[k] != j && !pending[k].done && depends_on(j, pending[k]))
          j.partners.push_back(pending[k]);
        if (j.partners.size() != 0) j.snapshot = tb_mem.clone();
      end
    endfunction

    // ---- Records ----
    function aw_tb_job find_job(bit ring, bit [15:0] index);
      foreach (pending[i])
      if (pending[i].urgent == ring && pending[i].ring_index == index) return pending[i];
      return null;
    endfunction

    // ---- Failed record writes ----
    // A record whose write failed is not in memory, so the bytes the block
    // tried to write are put there before it is read. The index of the first
    // such record since first_record_error was last cleared is kept for the
    // check of ERR_STATUS.
    int                 record_write_errors;
    int                 first_record_error = -1;

    function void restore_record(int cring_index, bit [47:0] addr);
      bit [511:0] line = '0;
      if (!record_resp.exists(addr) || record_resp[addr] == 2'b00) return;
      line[8*addr[5:0]+:128] = record_attempt[addr];
      tb_mem.write_line({addr[47:6], 6'h00}, line, 64'hFFFF << addr[5:0]);
      record_resp.delete(addr);
      record_write_errors++;
      if (first_record_error < 0) first_record_error = cring_index;
    endfunction

    function void retire(int cring_index);
      bit       [ 47:0] addr = cring_base + 16 * (cring_index % (1 << cring_log2));
      bit       [127:0] rec;
      aw_tb_job         j;
      string            msg;
      real              err;
      drain_log();
      restore_record(cring_index, addr);
      rec = {tb_mem.read64(addr + 8), tb_mem.read64(addr)};
      j   = find_job(rec[36], rec[63:48]);
      if (j == null) begin
        error($sformatf("record %h at %h matches no job in flight", rec, addr));
        return;
      end
      if (!j.predicted) begin
        string earlier = "";
        foreach (pending[i])
        if (pending[i] != j && !pending[i].done && depends_on(j, pending[i]))
          earlier = {earlier, " ", pending[i].name};
        error($sformatf(
              "%s (%s ring, index %0d): record posted before the record of%s",
              j.name,
              j.urgent ? "urgent" : "bulk",
              j.ring_index,
              earlier
              ));
        j.done = 1'b1;
        foreach (pending[i])
        if (pending[i] == j) begin
          pending.delete(i);
          break;
        end
        return;
      end
      j.record = rec;
      j.exp.record_addr = addr;
      j.record_cycle = record_write_cycle.exists(addr) ? record_write_cycle[addr] : tb_cycle;
      if (j.results_undefined || (j.exp.scale_out_of_range && !j.exp.nan_k)) skip_results(j);
      if (j.rows_undefined != 0) begin
        for (int r = 0; r < 16; r++) if (j.rows_undefined[r]) j.exp.row_out_of_range[r] = 1'b1;
        $display("[%0d] %s: rows %h not compared, undefined for elements outside the FP32 range",
                 tb_cycle, j.name, j.rows_undefined);
      end
      if (!model.check(tb_mem, cfg, j.exp, msg, err))
        error($sformatf("%s tag %h: %s", j.name, j.job.tag, msg));
      if (err > worst_err) worst_err = err;
      check_side_effects(j);
      if (j.merge) check_merge_reads(j);
      note_end(j, rec);
      records++;
      if (rec[33:32] != 0) failed_records++;
      page_sum += rec[79:64];
      saturation_sum += rec[95:80];
      cov.sample_record(j, rec);
      j.done = 1'b1;
      foreach (pending[i])
      if (pending[i] == j) begin
        pending.delete(i);
        break;
      end
      if (j.merge)
        $display("[%0d] record %s tag %h status %0d pages %0d cycles %0d (merge of %0d partials)",
                 tb_cycle, j.name, rec[31:0], rec[33:32], rec[79:64], rec[127:96], j.job.len);
      else
        $display(
            "[%0d] record %s tag %h status %0d pages %0d cycles %0d (len %0d, %0d visited, mask %0d/%0d/%0d/%0d/%0d, %0d leaves)",
            tb_cycle, j.name, rec[31:0], rec[33:32], rec[79:64], rec[127:96], j.job.len,
            j.visited.size(), j.mask.win_en, j.mask.w, j.mask.n, j.mask.d, j.mask.g,
            j.mask.leaves.size());
      predict_ready();
    endfunction

    // Only the result values of an ok job are left out. The test marks a job
    // whose inputs leave the FP32 range, and the model one whose used scales
    // leave the range of the accuracy bound. Every result line must still be
    // written, and the record after the last of them.
    function void skip_results(aw_tb_job j);
      string missing = "";
      if (j.exp.status != 0 || !j.exp.writes_results) return;
      for (int line = 0; line < AW_OUT_BEATS; line++)
        if (!j.result_line.exists(line)) missing = {missing, $sformatf(" %0d", line)};
      if (missing != "") error($sformatf("%s: result lines not written:%s", j.name, missing));
      if (j.record_cycle <= j.last_result_cycle)
        error($sformatf("%s: record response at cycle %0d, last result response at %0d",
                        j.name, j.record_cycle, j.last_result_cycle));
      j.exp.writes_results = 1'b0;
      undefined_skipped++;
      $display("[%0d] %s: results and log-sum-exps not compared, undefined for inputs outside %s",
               tb_cycle, j.name, j.results_undefined ? "the FP32 range" : "the scale range");
    endfunction

    function int unsigned tail_ordinal(aw_tb_job j);
      int unsigned below = 0;
      foreach (j.visited[i]) if (j.visited[i] < j.qp) below++;
      return below;
    endfunction

    function void check_side_effects(aw_tb_job j);
      bit [1:0] status = j.exp.status;
      if (j.bad_fields && (j.control_reads != 0 || j.kv_reads != 0))
        error($sformatf(
              "%s: bad descriptor, yet %0d control and %0d KV reads followed",
              j.name,
              j.control_reads,
              j.kv_reads
              ));
      if (status == 3 && j.kv_reads != 0)
        error($sformatf("%s: bad descriptor, yet %0d KV reads", j.name, j.kv_reads));
      if (status != 0 && j.result_writes != 0 && !(status == 2 && out_has_write_error(j)))
        error($sformatf(
              "%s: status %0d, yet %0d result bursts written", j.name, status, j.result_writes));
      // A KV read error on a page below the tail page may come after the
      // append, and a failed append write was itself issued
      if (!j.exp.append_written && j.append_writes != 0 &&
          !(status == 2 && j.exp.pages < tail_ordinal(
              j
          )) && !(status == 2 && j.exp.fail_op == AW_OP_APPEND_WRITE))
        error($sformatf("%s: append written although the job failed before it", j.name));
      if (j.exp.append_written && j.append_writes == 0)
        error($sformatf("%s: append expected but not written", j.name));
    endfunction

    // A run that checked no record fails, because every test submits at
    // least one job after its last reset.
    function void final_checks(int accepted);
      drain_log();
      foreach (pending[i])
      error($sformatf("%s tag %h: no record", pending[i].name, pending[i].job.tag));
      if (tb_log.protocol_errors != 0)
        error($sformatf("%0d memory port protocol errors", tb_log.protocol_errors));
      if (records == 0) error("no completion record checked");
      else if (records != accepted)
        error($sformatf("%0d records checked for %0d jobs accepted", records, accepted));
    endfunction
  endclass

endpackage
