// lsu_tb_cov: functional coverage of the LSU unit test (Verilator --coverage-user). Sampled by
// the core model: the source of every committed cacheable load (cache, forwarded from an
// uncommitted or a committed store, covered by a store written while it waited, stalled by a
// partial overlap) by size, kind and address map; the kind of every replay request (ordering
// with a completed victim, with an executed one, with one killed in the request cycle, DTLB
// miss); committed stores by size and map, dropped ones; fences by strength and SQ state.
module lsu_tb_cov;

  int unsigned src;
  int unsigned size_log;
  int unsigned ld_kind;  // 0 signed, 1 unsigned, 2 FP
  bit          win;
  int unsigned rp_kind;
  int unsigned st_map;  // 0 identity, 1 window, 2 device
  bit          st_drop;
  int unsigned fence_kind;

  covergroup cg_load;
    cp_src: coverpoint src {
      bins cache = {0};
      bins fwd = {1};
      bins fwd_committed = {2};
      bins cover_waited = {3};
      bins stall = {4};
    }
    cp_size: coverpoint size_log {bins b = {0}; bins h = {1}; bins w = {2}; bins d = {3};}
    cp_kind: coverpoint ld_kind {bins signed_ld = {0}; bins unsigned_ld = {1}; bins fp = {2};}
    cp_win: coverpoint win {bins identity = {0}; bins window = {1};}
    // a partial overlap needs a load of two bytes or more
    cp_fwd_size: coverpoint size_log iff (src == 1 || src == 2) {
      bins b = {0}; bins h = {1}; bins w = {2}; bins d = {3};
    }
    cp_stall_size: coverpoint size_log iff (src == 4) {bins h = {1}; bins w = {2}; bins d = {3};}
    x_src_win: cross cp_src, cp_win;
  endgroup

  covergroup cg_replay;
    cp_kind: coverpoint rp_kind {
      bins order_done = {0}; bins order_exec = {1}; bins order_late_kill = {2}; bins dtlb = {3};
    }
  endgroup

  covergroup cg_store;
    cp_size: coverpoint size_log {bins b = {0}; bins h = {1}; bins w = {2}; bins d = {3};}
    cp_map: coverpoint st_map {bins identity = {0}; bins window = {1}; bins device = {2};}
    cp_drop: coverpoint st_drop {bins written = {0}; bins dropped = {1};}
    x_size_map: cross cp_size, cp_map;
  endgroup

  covergroup cg_fence;
    cp_kind: coverpoint fence_kind {
      bins strong_at_once = {0};
      bins strong_waited = {1};
      bins weak_sq_empty = {2};
      bins weak_stores_left = {3};
    }
  endgroup

  cg_load   u_cg_load = new;
  cg_replay u_cg_replay = new;
  cg_store  u_cg_store = new;
  cg_fence  u_cg_fence = new;

  function automatic int unsigned log2_size(int unsigned n);
    return (n == 8) ? 3 : (n == 4) ? 2 : (n == 2) ? 1 : 0;
  endfunction

  function automatic void sample_load(int unsigned s, int unsigned n, bit zext, bit fp, bit w);
    src = s;
    size_log = log2_size(n);
    ld_kind = fp ? 2 : zext ? 1 : 0;
    win = w;
    u_cg_load.sample();
  endfunction

  function automatic void sample_replay(int unsigned k);
    rp_kind = k;
    u_cg_replay.sample();
  endfunction

  function automatic void sample_store(int unsigned n, bit dev, bit w, bit drop);
    size_log = log2_size(n);
    st_map   = dev ? 2 : w ? 1 : 0;
    st_drop  = drop;
    u_cg_store.sample();
  endfunction

  function automatic void sample_fence(int unsigned k);
    fence_kind = k;
    u_cg_fence.sample();
  endfunction

endmodule
