// wk_dcache_tb_wb_check: checks the write-backs at the D-cache's port to the bus interface
// (data cache section, eviction, write-back buffer and clean engine). A line is written back
// only if a store or AMO was accepted into it since the start or the last reset, and only with
// new data: the data of a write-back is one of the images of the line since the previous
// write-back of the line was presented, and differs from that previous write-back (the stimulus
// makes every store change its bytes; an AMO that leaves its word unchanged allows one
// write-back with unchanged data). Entries: an index below WBB, no entry presented again before
// its response, no two pending entries with the same line, a response only for a sent entry,
// with the error that the error map gives for the line. Dirty lines: a line is dirty from a
// store or AMO accepted into it until a write-back presents its newest image with no write
// to it accepted and not yet done; a clean must leave no dirty line.
class wk_dcache_tb_wb_check;
  logic [511:0] hist[longint unsigned][$];  // images since the previous presentation
  logic [511:0] last_wb[longint unsigned];  // data of the previous write-back (or start image)
  int unsigned accepted[longint unsigned];  // stores and AMOs accepted since start or reset
  bit unchanged_ok[longint unsigned];
  bit dirty[longint unsigned];
  int unsigned open_writes[longint unsigned];  // accepted, done pulse not yet seen
  bit pending[WBB];
  bit sent[WBB];
  longint unsigned line[WBB];
  longint unsigned presented = 0;
  longint unsigned responses = 0;
  longint unsigned error_responses = 0;

  function void reset();
    hist.delete();
    last_wb.delete();
    accepted.delete();
    unchanged_ok.delete();
    dirty.delete();
    open_writes.delete();
    for (int e = 0; e < WBB; e++) begin
      pending[e] = 0;
      sent[e] = 0;
    end
  endfunction

  // A store or AMO to the line was accepted; ref is the reference before its done pulse.
  function void note_accept(longint unsigned l, wk_dcache_tb_memory ref_mem);
    if (!last_wb.exists(l)) begin
      last_wb[l] = ref_mem.read_line(l);
      hist[l].delete();
      hist[l].push_back(last_wb[l]);
    end
    if (!accepted.exists(l)) accepted[l] = 0;
    accepted[l]++;
    if (!open_writes.exists(l)) open_writes[l] = 0;
    open_writes[l]++;
    dirty[l] = 1;
  endfunction

  // A store or AMO reached its bank: the line has a new image.
  function void note_done(longint unsigned l, logic [511:0] img, bit unchanged);
    hist[l].push_back(img);
    if (unchanged) unchanged_ok[l] = 1;
    if (open_writes.exists(l) && open_writes[l] > 0) open_writes[l]--;
  endfunction

  function string present(int unsigned e, longint unsigned addr, logic [511:0] data,
                          wk_dcache_tb_memory ref_mem);
    bit found = 0;
    longint unsigned l = line_of(addr);
    if (e >= WBB) return $sformatf("write-back entry %0d out of range", e);
    if (addr != l) return $sformatf("write-back address %h not line aligned", addr);
    if (pending[e]) return $sformatf("write-back entry %0d presented again before its response", e);
    for (int i = 0; i < WBB; i++) begin
      if (pending[i] && line[i] == l) return $sformatf("line %h in two write-back entries", l);
    end
    if (!accepted.exists(l) || accepted[l] == 0) begin
      return $sformatf("write-back of line %h, which no store wrote (a clean line)", l);
    end
    foreach (hist[l][i]) if (hist[l][i] === data) found = 1;
    if (!found) begin
      return $sformatf("write-back of line %h with data %h, not an image of the line", l, data);
    end
    if (data === last_wb[l] && !(unchanged_ok.exists(l) && unchanged_ok[l])) begin
      return $sformatf("write-back of line %h repeats the previous write-back (a clean line)", l);
    end
    if (data === ref_mem.read_line(l) && open_writes[l] == 0) dirty.delete(l);
    last_wb[l] = data;
    hist[l].delete();
    hist[l].push_back(ref_mem.read_line(l));
    unchanged_ok[l] = 0;
    pending[e] = 1;
    sent[e] = 0;
    line[e] = l;
    presented++;
    return "";
  endfunction

  function void handshake(int unsigned e);
    if (e < WBB) sent[e] = 1;
  endfunction

  function string response(int unsigned e, logic err, logic [1:0] resp, wk_dcache_tb_errmap map);
    tb_resp_e exp;
    if (e >= WBB || !pending[e] || !sent[e]) begin
      return $sformatf("write-back response for entry %0d, which is not outstanding", e);
    end
    exp = map.write_resp(line[e]);
    pending[e] = 0;
    responses++;
    if (err) error_responses++;
    if (err !== (exp != RESP_OKAY) || (err && resp != 2'(exp))) begin
      return $sformatf(
          "write-back response of line %h: err %0d resp %0d, expected resp %0d",
          line[e],
          err,
          resp,
          int'(exp)
      );
    end
    return "";
  endfunction

  // Lines still dirty (empty when none), for the check at the end of a clean.
  function string dirty_left();
    string s = "";
    int unsigned n = 0;
    foreach (dirty[l]) begin
      if (n < 4) s = {s, $sformatf(" %h", l)};
      n++;
    end
    if (n == 0) return "";
    return $sformatf("%0d dirty lines:%s", n, s);
  endfunction

  function bit idle();
    for (int e = 0; e < WBB; e++) if (pending[e]) return 0;
    return 1;
  endfunction
endclass
