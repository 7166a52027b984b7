// Sparse host memory

class abx_host_mem;
  localparam int unsigned PAGE_BYTES = 4096;
  typedef bit [7:0] page_t[PAGE_BYTES];

  page_t pages[longint unsigned];
  bit [PAGE_BYTES-1:0] dirty[longint unsigned];
  bit [7:0] fill = 8'h00;
  longint unsigned heap_next;
  longint unsigned heap_limit;

  function new(longint unsigned heap_base = 64'h0000_0001_0000_0000,
               longint unsigned heap_size = 64'h0000_0001_0000_0000);
    heap_next  = heap_base;
    heap_limit = heap_base + heap_size;
  endfunction

  function bit [7:0] read8(longint unsigned addr);
    longint unsigned page = addr >> 12;
    if (!pages.exists(page)) return fill;
    return pages[page][addr[11:0]];
  endfunction

  // Store a byte without marking it, as the bus does
  function void poke(longint unsigned addr, bit [7:0] value);
    longint unsigned page = addr >> 12;
    if (!pages.exists(page)) begin
      page_t fresh;
      foreach (fresh[i]) fresh[i] = fill;
      pages[page] = fresh;
    end
    pages[page][addr[11:0]] = value;
  endfunction

  // Store a byte from the testbench, marked for the reference model's copy
  function void write8(longint unsigned addr, bit [7:0] value);
    longint unsigned page = addr >> 12;
    poke(addr, value);
    if (!dirty.exists(page)) dirty[page] = '0;
    dirty[page][addr[11:0]] = 1'b1;
  endfunction

  function bit [63:0] read_le(longint unsigned addr, int unsigned bytes);
    bit [63:0] value = '0;
    for (int unsigned i = 0; i < bytes; i++) value[i*8+:8] = read8(addr + i);
    return value;
  endfunction

  function void write_le(longint unsigned addr, bit [63:0] value, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) write8(addr + i, value[i*8+:8]);
  endfunction

  function bit [15:0] read16(longint unsigned addr);
    return 16'(read_le(addr, 2));
  endfunction

  function bit [31:0] read32(longint unsigned addr);
    return 32'(read_le(addr, 4));
  endfunction

  function bit [63:0] read64(longint unsigned addr);
    return read_le(addr, 8);
  endfunction

  function void write16(longint unsigned addr, bit [15:0] value);
    write_le(addr, 64'(value), 2);
  endfunction

  function void write32(longint unsigned addr, bit [31:0] value);
    write_le(addr, 64'(value), 4);
  endfunction

  function void write64(longint unsigned addr, bit [63:0] value);
    write_le(addr, value, 8);
  endfunction

  function void write_bytes(longint unsigned addr, const ref bit [7:0] data[$]);
    foreach (data[i]) write8(addr + i, data[i]);
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned count, ref bit [7:0] data[$]);
    data.delete();
    for (int unsigned i = 0; i < count; i++) data.push_back(read8(addr + i));
  endfunction

  // Read one bus beat starting at an aligned address
  function bit [ABX_MAX_DATA_W-1:0] read_beat(longint unsigned addr, int unsigned beat_bytes);
    bit [ABX_MAX_DATA_W-1:0] data = '0;
    longint unsigned page = addr >> 12;
    if (int'(addr[11:0]) + beat_bytes > PAGE_BYTES) begin
      for (int unsigned i = 0; i < beat_bytes; i++) data[i*8+:8] = read8(addr + i);
    end else if (!pages.exists(page)) begin
      for (int unsigned i = 0; i < beat_bytes; i++) data[i*8+:8] = fill;
    end else begin
      for (int unsigned i = 0; i < beat_bytes; i++) data[i*8+:8] = pages[page][addr[11:0]+i];
    end
    return data;
  endfunction

  function void write_beat(longint unsigned addr, int unsigned beat_bytes,
                           bit [ABX_MAX_DATA_W-1:0] data, bit [ABX_MAX_STRB_W-1:0] strb);
    for (int unsigned i = 0; i < beat_bytes; i++) if (strb[i]) poke(addr + i, data[i*8+:8]);
  endfunction

  function void fill_random(longint unsigned addr, int unsigned count);
    for (int unsigned i = 0; i < count; i++) write8(addr + i, 8'($urandom));
  endfunction

  function void fill_value(longint unsigned addr, int unsigned count, bit [7:0] value);
    for (int unsigned i = 0; i < count; i++) write8(addr + i, value);
  endfunction

  // Allocate a buffer from the bump heap
  function longint unsigned alloc(longint unsigned bytes, longint unsigned align = 64);
    longint unsigned base = (heap_next + align - 1) & ~(align - 1);
    if (base + bytes > heap_limit) begin
      abx_tb_report::error($sformatf("host heap exhausted allocating %0d bytes", bytes));
      return base;
    end
    heap_next = base + bytes;
    return base;
  endfunction

  function void clear();
    pages.delete();
    dirty.delete();
  endfunction
endclass
