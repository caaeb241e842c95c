// lsu_tb_pkg: address map, translation windows, initial memory image and the byte memories of
// the LSU unit test: the physical memory the line model serves, the program-order reference
// memory (committed stores, SCs and AMOs) and the drained image (the cache writes seen at the
// LSU's done pulses, in their order), for main memory and for the device.
package lsu_tb_pkg;

  // Cacheable main memory used by the test (inside the PMA region 0x8000_0000..0xFFFF_FFFF)
  localparam longint unsigned MemBase = 64'h0000_0000_8000_0000;
  // Small pool: a few double words in few sets, many tags (overlap, forwarding, evictions)
  localparam int unsigned PoolTags = 6;
  localparam int unsigned PoolSetStride = 32'h2000;
  // Lines whose fill returns an error on every beat, and one line with an error on beat 2 only
  localparam longint unsigned ErrBase = 64'h0000_0000_8010_0000;
  localparam longint unsigned ErrSize = 64'h400;
  localparam longint unsigned PartErrLine = 64'h0000_0000_8010_1000;
  localparam int unsigned PartErrBeat = 2;
  // Directed region: the line of the drain refill error and the lines that evict it (one set)
  localparam longint unsigned DirBase = 64'h0000_0000_8020_0000;
  // Device region (outside the PMA region) and its error part
  localparam longint unsigned DevBase = 64'h0000_0000_1000_0000;
  localparam longint unsigned DevSize = 64'h100;
  localparam longint unsigned DevErrBase = 64'h0000_0000_1000_0080;
  // Translated windows (the DTLB model): eight 4 KiB virtual pages at WinBase
  localparam longint unsigned WinBase = 64'h0000_0000_4000_0000;
  localparam int unsigned WinPages = 8;

  // Kinds of window page
  typedef enum int {
    PG_MAP,   // mapped to a page of the small pool (odd pages: other synonym index)
    PG_ERR,   // mapped to the page of the fill-error lines
    PG_RO,    // readable only: a store page fault
    PG_NONE,  // no access: load and store page faults
    PG_PMP,   // PMP denies: load and store access faults
    PG_MISS   // DTLB miss half of the time (the walk has not answered), else mapped
  } pg_kind_e;

  function automatic pg_kind_e win_kind(int unsigned page);
    case (page)
      4: return PG_ERR;
      5: return PG_RO;
      6: return PG_NONE;
      7: return PG_PMP;
      3: return PG_MISS;
      default: return PG_MAP;
    endcase
  endfunction

  function automatic bit in_win(longint unsigned va);
    return (va >= WinBase) && (va < WinBase + 64'(WinPages) * 64'h1000);
  endfunction

  // Physical page of a window page: pool pages are the 8 KiB tag strides of the small pool, so
  // the window and the identity map alias the same lines (PA bit 12 is zero, VA bit 12 is the
  // page's bit 0)
  function automatic longint unsigned win_ppage(int unsigned page);
    if (win_kind(page) == PG_ERR) return ErrBase & ~64'hFFF;
    return MemBase + 64'((page % PoolTags) * PoolSetStride);
  endfunction

  // The physical address of an access: identity (Bare) outside the windows
  function automatic longint unsigned to_pa(longint unsigned va);
    int unsigned page;
    if (!in_win(va)) return va;
    page = int'((va - WinBase) >> 12);
    return win_ppage(page) | (va & 64'hFFF);
  endfunction

  // Initial content of memory: a fixed pattern of the address
  function automatic byte unsigned mem_init(longint unsigned a);
    longint unsigned h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return h[47:40] ^ a[7:0];
  endfunction

  byte unsigned phys_mem[longint unsigned];
  byte unsigned ref_mem[longint unsigned];
  byte unsigned drn_mem[longint unsigned];
  byte unsigned dev_mem[longint unsigned];
  byte unsigned ref_dev_mem[longint unsigned];
  // Line that fails once at its next read (armed by the drain refill error sequence)
  longint unsigned once_err_line;
  bit once_err_armed;
  int unsigned once_err_reads;

  function automatic byte unsigned phys_rd(longint unsigned a);
    if (phys_mem.exists(a)) return phys_mem[a];
    return mem_init(a);
  endfunction

  function automatic byte unsigned ref_rd(longint unsigned a);
    if (ref_mem.exists(a)) return ref_mem[a];
    return mem_init(a);
  endfunction

  function automatic byte unsigned drn_rd(longint unsigned a);
    if (drn_mem.exists(a)) return drn_mem[a];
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

  // Byte mask of an access in its double word
  function automatic logic [7:0] dw_mask(longint unsigned pa, int unsigned n);
    logic [7:0] m;
    m = '0;
    for (int unsigned b = 0; b < n; b++) m[(pa[2:0]+b)&7] = 1'b1;
    return m;
  endfunction

  // Load-wait predictor index of a load PC (doc/lsu.rst: pc_low[5:0] xor pc_low[11:6])
  function automatic int unsigned lwp_idx_of(int unsigned pc_low);
    return (pc_low & 63) ^ ((pc_low >> 6) & 63);
  endfunction

endpackage
