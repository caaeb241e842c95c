// lsu_smoke_pkg: address map, initial memory image and the two byte memories of the LSU
// bring-up test: the physical memory the line model serves, and the reference memory the core
// model updates at commit (program order).
package lsu_smoke_pkg;

  // Cacheable main memory used by the test (inside the PMA region 0x8000_0000..0xFFFF_FFFF)
  localparam longint unsigned MemBase = 64'h0000_0000_8000_0000;
  // Lines whose fill returns an error on every beat, and one line with an error on beat 2 only
  localparam longint unsigned ErrBase = 64'h0000_0000_8010_0000;
  localparam longint unsigned ErrSize = 64'h400;
  localparam longint unsigned PartErrLine = 64'h0000_0000_8010_1000;
  localparam int unsigned PartErrBeat = 2;
  // Device region (outside the PMA region) and its error part
  localparam longint unsigned DevBase = 64'h0000_0000_1000_0000;
  localparam longint unsigned DevSize = 64'h100;
  localparam longint unsigned DevErrBase = 64'h0000_0000_1000_0080;

  // Initial content of memory: a fixed pattern of the address
  function automatic byte unsigned mem_init(longint unsigned a);
    longint unsigned h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return h[47:40] ^ a[7:0];
  endfunction

  byte unsigned phys_mem[longint unsigned];
  byte unsigned ref_mem[longint unsigned];
  byte unsigned dev_mem[longint unsigned];
  byte unsigned ref_dev_mem[longint unsigned];

  function automatic byte unsigned phys_rd(longint unsigned a);
    if (phys_mem.exists(a)) return phys_mem[a];
    return mem_init(a);
  endfunction

  function automatic byte unsigned ref_rd(longint unsigned a);
    if (ref_mem.exists(a)) return ref_mem[a];
    return mem_init(a);
  endfunction

  function automatic byte unsigned dev_rd(longint unsigned a);
    if (dev_mem.exists(a)) return dev_mem[a];
    return mem_init(a ^ 64'h55);
  endfunction

  function automatic byte unsigned ref_dev_rd(longint unsigned a);
    if (ref_dev_mem.exists(a)) return ref_dev_mem[a];
    return mem_init(a ^ 64'h55);
  endfunction

  function automatic bit in_err(longint unsigned a);
    return (a >= ErrBase) && (a < ErrBase + ErrSize);
  endfunction

  function automatic bit in_part_err_beat(longint unsigned a);
    return ((a & ~64'h3F) == PartErrLine) && (((a >> 4) & 64'h3) == PartErrBeat);
  endfunction

  function automatic bit is_dev(longint unsigned a);
    return (a >= DevBase) && (a < DevBase + DevSize);
  endfunction

  function automatic bit in_dev_err(longint unsigned a);
    return is_dev(a) && (a >= DevErrBase);
  endfunction

endpackage
