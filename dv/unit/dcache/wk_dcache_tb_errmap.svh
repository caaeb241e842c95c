// wk_dcache_tb_errmap: address ranges where the AXI slave answers SLVERR or DECERR. Read errors
// are per 16-byte beat (a range may cover part of a line), write errors by the burst address.
// The memory still takes the data of a write that it answers with an error, so the reference
// memory stays exact; the test checks the error report instead.
class wk_dcache_tb_errmap;
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;  // exclusive
    tb_resp_e resp;
    bit on_read;
    bit on_write;
  } range_t;

  range_t ranges[$];

  function void add(longint unsigned lo, longint unsigned bytes, tb_resp_e resp, bit on_read,
                    bit on_write);
    range_t r;
    r.lo = lo;
    r.hi = lo + bytes;
    r.resp = resp;
    r.on_read = on_read;
    r.on_write = on_write;
    ranges.push_back(r);
  endfunction

  function tb_resp_e read_resp(longint unsigned addr);
    foreach (ranges[i]) begin
      if (ranges[i].on_read && addr >= ranges[i].lo && addr < ranges[i].hi) return ranges[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function tb_resp_e write_resp(longint unsigned addr);
    foreach (ranges[i]) begin
      if (ranges[i].on_write && addr >= ranges[i].lo && addr < ranges[i].hi) return ranges[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function bit beat_err(longint unsigned addr);
    return read_resp(addr & ~64'hF) != RESP_OKAY;
  endfunction

  // A fill of this line has at least one error beat: the line is never installed.
  function bit line_fill_err(longint unsigned addr);
    longint unsigned l = addr & ~64'h3F;
    for (int b = 0; b < 4; b++) if (beat_err(l + 64'(16 * b))) return 1;
    return 0;
  endfunction
endclass
