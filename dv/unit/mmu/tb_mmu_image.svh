// tb_mmu_image: the physical memory that the walkers read, as 8-byte words with the history of
// every value each word has held (the cycle from which it held it), and the address ranges
// whose reads are answered with a bus error. A word never written holds zero (an invalid
// PTE). The reference model asks which values a word held at some time in a window of cycles:
// a TLB may hold a translation built from any of them. It also keeps, for the A/D checks, the
// last value software wrote to each word and which words hardware (an A/D update) wrote since.
class tb_mmu_image;

  typedef struct {
    u64_t val;
    u64_t start;  // first cycle with this value
  } ver_t;

  ver_t hist[u64_t][$];
  u64_t err_base[$];
  u64_t err_mask[$];
  int unsigned writes;
  u64_t sw_val[u64_t];  // last value written by software
  bit hw_set[u64_t];  // written by an A/D update since

  function u64_t read(u64_t pa);
    int unsigned n;
    if (!hist.exists(pa)) return 64'd0;
    n = hist[pa].size();
    return hist[pa][n-1].val;
  endfunction

  // Write at cycle now (hw: by an A/D update); a second write in the same cycle replaces the
  // first.
  function void write(u64_t pa, u64_t val, u64_t now, bit hw = 1'b0);
    ver_t v;
    int unsigned n;
    writes++;
    if (hw) hw_set[pa] = 1'b1;
    else begin
      sw_val[pa] = val;
      if (hw_set.exists(pa)) hw_set.delete(pa);
    end
    if (hist.exists(pa)) begin
      n = hist[pa].size();
      if (n > 0 && hist[pa][n-1].start == now) begin
        v.val = val;
        v.start = now;
        hist[pa][n-1] = v;
        return;
      end
    end
    v.val   = val;
    v.start = now;
    hist[pa].push_back(v);
  endfunction

  // Values held at some cycle of [from, now], each with its interval [start, stop)
  function void versions(u64_t pa, u64_t from, u64_t now, ref u64_t vals[$], ref u64_t starts[$],
                         ref u64_t stops[$]);
    int unsigned n;
    u64_t stop;
    vals.delete();
    starts.delete();
    stops.delete();
    if (!hist.exists(pa) || hist[pa].size() == 0) begin
      vals.push_back(64'd0);
      starts.push_back(64'd0);
      stops.push_back(~64'd0);
      return;
    end
    n = hist[pa].size();
    if (hist[pa][0].start > from) begin
      vals.push_back(64'd0);
      starts.push_back(64'd0);
      stops.push_back(hist[pa][0].start);
    end
    for (int i = int'(n) - 1; i >= 0; i--) begin
      stop = (i == int'(n) - 1) ? ~64'd0 : hist[pa][i+1].start;
      if (hist[pa][i].start > now) continue;
      if (stop <= from) break;
      vals.push_back(hist[pa][i].val);
      starts.push_back(hist[pa][i].start);
      stops.push_back(stop);
    end
  endfunction

  // Drop history that no window can reach any more (before cycle keep_from)
  function void prune(u64_t keep_from);
    foreach (hist[pa]) begin
      while (hist[pa].size() > 1 && hist[pa][1].start <= keep_from) void'(hist[pa].pop_front());
    end
  endfunction

  function bit bus_err(u64_t pa);
    foreach (err_base[i]) if ((pa & err_mask[i]) == err_base[i]) return 1'b1;
    return 1'b0;
  endfunction

  function void clear_err();
    err_base.delete();
    err_mask.delete();
  endfunction

  function void add_err(u64_t base, u64_t bytes);
    err_base.push_back(base & ~(bytes - 1));
    err_mask.push_back(~(bytes - 1));
  endfunction

endclass
