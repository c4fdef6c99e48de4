// Sparse host memory, stored as 64-byte lines

class cbg_host_mem;
  cbg_pkg::line_t lines[longint unsigned];
  longint unsigned next_page;
  cbg_rng rng;

  function new(cbg_rng rng);
    this.rng  = rng;
    next_page = 64'h0000_0123_4000_0000;
  endfunction

  function cbg_pkg::line_t read_line(longint unsigned addr);
    longint unsigned index = addr >> 6;
    if (lines.exists(index)) return lines[index];
    return '0;
  endfunction

  function void write_line(longint unsigned addr, cbg_pkg::line_t data, logic [63:0] strobe);
    longint unsigned index = addr >> 6;
    cbg_pkg::line_t  old = read_line(addr);
    for (int i = 0; i < 64; i++) begin
      if (strobe[i]) old[i*8+:8] = data[i*8+:8];
    end
    lines[index] = old;
  endfunction

  function logic [7:0] read_byte(longint unsigned addr);
    cbg_pkg::line_t line = read_line(addr);
    return line[(addr%64)*8+:8];
  endfunction

  function void write_byte(longint unsigned addr, logic [7:0] value);
    cbg_pkg::line_t data = '0;
    data[(addr%64)*8+:8] = value;
    write_line(addr, data, 64'(1) << (addr % 64));
  endfunction

  function logic [31:0] read_dword(longint unsigned addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[i*8+:8] = read_byte(addr + i);
    return value;
  endfunction

  function void write_dword(longint unsigned addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[i*8+:8]);
  endfunction

  function logic [63:0] read_qword(longint unsigned addr);
    return {read_dword(addr + 4), read_dword(addr)};
  endfunction

  function void write_qword(longint unsigned addr, logic [63:0] value);
    write_dword(addr, value[31:0]);
    write_dword(addr + 4, value[63:32]);
  endfunction

  // Up to 64 bytes at any byte address, byte 0 of the value first
  function cbg_pkg::line_t read_window(longint unsigned addr, int unsigned count = 64);
    cbg_pkg::line_t value = '0;
    cbg_pkg::line_t low = read_line(addr);
    cbg_pkg::line_t high = read_line(addr + 64);
    int unsigned shift = int'(addr % 64);
    for (int unsigned i = 0; i < count; i++) begin
      value[i*8+:8] = (i + shift < 64) ? low[(i+shift)*8+:8] : high[(i+shift-64)*8+:8];
    end
    return value;
  endfunction

  function void write_window(longint unsigned addr, cbg_pkg::line_t value, int unsigned count = 64);
    int unsigned shift = int'(addr % 64);
    cbg_pkg::line_t low = '0;
    cbg_pkg::line_t high = '0;
    logic [63:0] low_strobe = '0;
    logic [63:0] high_strobe = '0;
    for (int unsigned i = 0; i < count; i++) begin
      if (i + shift < 64) begin
        low[(i+shift)*8+:8] = value[i*8+:8];
        low_strobe[i+shift] = 1;
      end else begin
        high[(i+shift-64)*8+:8] = value[i*8+:8];
        high_strobe[i+shift-64] = 1;
      end
    end
    if (low_strobe != 0) write_line(addr, low, low_strobe);
    if (high_strobe != 0) write_line(addr + 64, high, high_strobe);
  endfunction

  function void fill_page(longint unsigned page, logic [63:0] pattern);
    for (int i = 0; i < 64; i++) lines[(page>>6)+i] = {8{pattern ^ 64'(i)}};
  endfunction

  // Pages are handed out with random gaps so no two neighbours are adjacent
  // by accident
  function longint unsigned alloc_page();
    longint unsigned page = next_page;
    next_page += 4096 * (1 + rng.range(0, 3));
    return page;
  endfunction

  // Contiguous pages for buffers that must cross page boundaries
  function longint unsigned alloc_span(longint unsigned bytes);
    longint unsigned base = next_page;
    next_page += ((bytes + 4095) / 4096) * 4096 + 4096 * (1 + rng.range(0, 3));
    return base;
  endfunction

  function void fill_bytes(longint unsigned addr, longint unsigned count, logic [63:0] pattern);
    for (longint unsigned i = 0; i < count; i += 64) begin
      int unsigned piece = count - i < 64 ? int'(count - i) : 64;
      write_window(addr + i, {8{mix64(pattern ^ i)}}, piece);
    end
  endfunction

  // Offset of the first byte that differs from fill_bytes' pattern, or -1
  function longint check_bytes(longint unsigned addr, longint unsigned count, logic [63:0] pattern);
    for (longint unsigned i = 0; i < count; i += 64) begin
      int unsigned piece = count - i < 64 ? int'(count - i) : 64;
      cbg_pkg::line_t seen = read_window(addr + i, piece);
      cbg_pkg::line_t expected = {8{mix64(pattern ^ i)}};
      for (int unsigned b = 0; b < piece; b++) begin
        if (seen[b*8+:8] != expected[b*8+:8]) return longint'(i + b);
      end
    end
    return -1;
  endfunction

  function void free_page(longint unsigned page);
    for (int i = 0; i < 64; i++) lines.delete((page >> 6) + i);
  endfunction
endclass
