// Memory testbench map and shared memory image
package tb_mem_pkg;

  localparam int unsigned SLOT_CYCLES = 800;
  localparam int unsigned TB_QUIET = 1024;
  localparam logic [15:0] FIRST_SLOT_NUM = 16'hFFF8;

  // Address map
  localparam int unsigned LUMA_BASE = 32'h1000_0000;
  localparam int unsigned CHROMA_BASE = 32'h1100_0000;
  localparam int unsigned SRC_BASE = 32'h1200_0000;
  localparam int unsigned MAP_BASE = 32'h1300_0000;
  localparam int unsigned REGION_SIZE = 32'h0010_0000;
  localparam int unsigned REC_BASE = 32'h2000_0000;
  localparam int unsigned BS_BASE = 32'h3000_0000;
  localparam int unsigned SLOW_BASE = 32'h5000_0000;
  localparam int unsigned SLOW_SIZE = 32'h0001_0000;
  localparam int unsigned SLVERR_BASE = 32'h6000_0000;
  localparam int unsigned DECERR_BASE = 32'h7000_0000;
  localparam int unsigned ERR_SIZE = 32'h0000_4000;
  localparam int unsigned SLOW_SLVERR_BASE = 32'h6000_2000;
  localparam int unsigned SLOW_SLVERR_SIZE = 32'h0000_1000;
  localparam int unsigned MIXED_BASE = 32'h6800_0000;
  localparam int unsigned MIXED_SPLIT = 32'h6800_0080;
  localparam int unsigned MIXED_END = 32'h6800_0100;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Memory image, unwritten bytes read as a fixed pattern
  byte unsigned mem_bytes[int unsigned];

  function automatic byte unsigned pattern_byte(int unsigned addr);
    int unsigned h;
    h = addr * 32'h9E37_79B1;
    return byte'(h[31:24] ^ h[7:0] ^ addr[15:8]);
  endfunction

  function automatic byte unsigned mem_peek(int unsigned addr);
    if (mem_bytes.exists(addr)) return mem_bytes[addr];
    return pattern_byte(addr);
  endfunction

  function automatic logic [127:0] mem_beat(int unsigned addr);
    logic [127:0] data;
    for (int i = 0; i < 16; i++) data[8*i+:8] = mem_peek(addr + i);
    return data;
  endfunction

  // Response of one beat, decided by its address
  function automatic logic [1:0] resp_of(int unsigned addr);
    if (addr >= SLVERR_BASE && addr < SLVERR_BASE + ERR_SIZE) return RESP_SLVERR;
    if (addr >= DECERR_BASE && addr < DECERR_BASE + ERR_SIZE) return RESP_DECERR;
    if (addr >= MIXED_BASE && addr < MIXED_SPLIT) return RESP_SLVERR;
    if (addr >= MIXED_SPLIT && addr < MIXED_END) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  function automatic bit is_slow(int unsigned addr);
    return (addr >= SLOW_BASE && addr < SLOW_BASE + SLOW_SIZE) ||
        (addr >= SLOW_SLVERR_BASE && addr < SLOW_SLVERR_BASE + SLOW_SLVERR_SIZE);
  endfunction

  function automatic bit crosses_4k(int unsigned addr, int unsigned beats);
    return ((addr & 32'hFFF) + beats * 16) > 4096;
  endfunction

endpackage
