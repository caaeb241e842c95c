// wk_btbpf_pkg: constants and the compressed-tag function of the L1-BTB prefetcher
// (doc/btbpf.rst, "Definitions"). No logic: constants and a constant-size function.
package wk_btbpf_pkg;

  import wk_pkg::*;

  // Compressed tag of a block start PC, kept by the shadow arrays and the prefetch queue.
  localparam int unsigned CTAG_W = 10;

  typedef logic [CTAG_W-1:0] wk_btbpf_ctag_t;

  // XOR of the 10-bit fields of PC[63:1], from bit 1 upward (the last one zero-extended).
  function automatic wk_btbpf_ctag_t btbpf_ctag(wk_vaddr_t pc);
    wk_btbpf_ctag_t c;
    c = '0;
    for (int unsigned i = 1; i < VADDR_W; i++) c[(i-1)%CTAG_W] = c[(i-1)%CTAG_W] ^ pc[i];
    return c;
  endfunction

endpackage
