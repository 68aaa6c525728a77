// ============================================================================
// aw_model_mem.svh : Sparse line memory shared with the testbench
// ============================================================================

// Line number, the byte address shifted right by 6
typedef bit [41:0] aw_line_t;

class aw_mem;
  bit [511:0] lines [aw_line_t];
  bit         rd_err[aw_line_t];
  bit         wr_err[aw_line_t];

  // ---- Lines ----
  function bit [511:0] read_line(bit [47:0] addr);
    if (lines.exists(addr[47:6])) return lines[addr[47:6]];
    return '0;
  endfunction

  function void write_line(bit [47:0] addr, bit [511:0] data, bit [63:0] strb);
    bit [511:0] line;
    line = read_line(addr);
    for (int b = 0; b < 64; b++) if (strb[b]) line[8*b+:8] = data[8*b+:8];
    lines[addr[47:6]] = line;
  endfunction

  function bit line_rd_err(bit [47:0] addr);
    return rd_err.exists(addr[47:6]) && rd_err[addr[47:6]];
  endfunction

  function bit line_wr_err(bit [47:0] addr);
    return wr_err.exists(addr[47:6]) && wr_err[addr[47:6]];
  endfunction

  // ---- Bytes and words, little-endian ----
  function bit [7:0] read8(bit [47:0] addr);
    bit [511:0] line;
    line = read_line(addr);
    return line[8*addr[5:0]+:8];
  endfunction

  function void write8(bit [47:0] addr, bit [7:0] v);
    bit [511:0] line;
    line = read_line(addr);
    line[8*addr[5:0]+:8] = v;
    lines[addr[47:6]] = line;
  endfunction

  function bit [63:0] read_bytes(bit [47:0] addr, int count);
    bit [63:0] value;
    value = '0;
    for (int b = 0; b < count; b++) value[8*b+:8] = read8(addr + 48'(b));
    return value;
  endfunction

  function void write_bytes(bit [47:0] addr, bit [63:0] v, int count);
    for (int b = 0; b < count; b++) write8(addr + 48'(b), v[8*b+:8]);
  endfunction

  function bit [15:0] read16(bit [47:0] addr);
    return 16'(read_bytes(addr, 2));
  endfunction

  function bit [31:0] read32(bit [47:0] addr);
    return 32'(read_bytes(addr, 4));
  endfunction

  function bit [63:0] read64(bit [47:0] addr);
    return read_bytes(addr, 8);
  endfunction

  function void write16(bit [47:0] addr, bit [15:0] v);
    write_bytes(addr, 64'(v), 2);
  endfunction

  function void write32(bit [47:0] addr, bit [31:0] v);
    write_bytes(addr, 64'(v), 4);
  endfunction

  function void write64(bit [47:0] addr, bit [63:0] v);
    write_bytes(addr, v, 8);
  endfunction

  // ---- Copy ----
  function aw_mem clone();
    aw_mem copy;
    copy        = new();
    copy.lines  = lines;
    copy.rd_err = rd_err;
    copy.wr_err = wr_err;
    return copy;
  endfunction
endclass
