// wk_dcache_tb_stim: random access stream of the load-store unit's side. Addresses come from a
// small footprint that maps many lines onto a few sets (conflicts, evictions, write-backs and
// refills from the write-back buffer), recently used lines (secondary misses, hit under miss)
// and their neighbouring lines, the same double word as the previous store (merges in the
// write buffer), scattered lines, and the lines whose fills or write-backs fail. Where the
// cache has synonym bits, some accesses use the other virtual index of their physical line.
// Every store byte differs from the byte it overwrites in program order, so that a write-back
// of a line carries new data. Stream mode (the streaming-read measurements) gives 8-byte loads
// at consecutive addresses of a fixed stride from stream_pa, at the physical index.
class wk_dcache_tb_stim;
  wk_rng rng;
  int unsigned hot_sets[HotSets];
  int unsigned hot_tags;
  // Mix in percent (the rest are loads)
  int unsigned store_pct = 32;
  int unsigned probe_pct = 10;
  int unsigned amo_pct = 5;
  int unsigned alias_pct = 8;
  longint unsigned recent[$];
  longint unsigned last_store_pa = HotBase;
  int unsigned next_sq_idx = 0;
  // Stream mode
  bit stream_mode = 0;
  longint unsigned stream_pa = StreamBase;
  longint unsigned stream_stride = 64;

  function new(longint unsigned seed);
    rng = new(seed, 1);
    for (int i = 0; i < HotSets; i++) hot_sets[i] = rng.range(0, 63);
    hot_tags = 4 * WAYS;
  endfunction

  function longint unsigned fill_err_line(int unsigned k);
    return FillErrBase + 64'(k) * PageBytes + 64'(hot_sets[0]) * 64;
  endfunction

  function longint unsigned wb_err_line(int unsigned k);
    return WbErrBase + 64'(k) * PageBytes + 64'(hot_sets[1%HotSets]) * 64;
  endfunction

  // Error ranges of the test: fills of three lines fail (SLVERR on all beats, DECERR on all
  // beats, SLVERR on beats 1 and 2 only), write-backs of two lines fail, device ranges fail.
  function void build_errmap(wk_dcache_tb_errmap map);
    map.add(fill_err_line(0), 64, RESP_SLVERR, 1, 0);
    map.add(fill_err_line(1), 64, RESP_DECERR, 1, 0);
    map.add(fill_err_line(2) + 16, 32, RESP_SLVERR, 1, 0);
    map.add(wb_err_line(0), 64, RESP_SLVERR, 0, 1);
    map.add(wb_err_line(1), 64, RESP_DECERR, 0, 1);
    map.add(CodeBase + CodeBytes - 64, 64, RESP_DECERR, 1, 0);
    map.add(DevBase + 64'h100, 64'h80, RESP_DECERR, 1, 1);
    map.add(DevBase + 64'h180, 64'h80, RESP_SLVERR, 1, 1);
  endfunction

  function longint unsigned pick_line();
    int unsigned r = rng.range(0, 99);
    if (r < 10 && recent.size() > 0) return recent[rng.range(0, recent.size()-1)];
    // The neighbour of a recent line: two lines in flight that differ in one address bit
    if (r < 15 && recent.size() > 0) return recent[rng.range(0, recent.size()-1)] ^ 64'h40;
    if (r < 22) return ColdBase + (rng.next() % ColdBytes & ~64'h3F);
    if (r < 24) return fill_err_line(rng.range(0, FillErrLines - 1));
    if (r < 27) return wb_err_line(rng.range(0, WbErrLines - 1));
    return HotBase + 64'(rng.range(
        0, hot_tags - 1
    )) * PageBytes + 64'(hot_sets[rng.range(
        0, HotSets-1
    )]) * 64;
  endfunction

  function void remember(longint unsigned line);
    recent.push_back(line);
    if (recent.size() > 6) void'(recent.pop_front());
  endfunction

  function logic [VIDX_W-1:0] vidx_of(longint unsigned pa);
    logic [VIDX_W-1:0] v;
    v = pa[VIDX_W-1:0];
    if (SYN_BITS > 0 && rng.chance(alias_pct)) begin
      for (int b = PAGE_OFF_W; b < VIDX_W; b++) v[b] = ~v[b];
    end
    return v;
  endfunction

  // Next op in program order. ref_prog is the program-order image: stores are applied to it
  // here (except on lines whose fills fail: those stores fault and write nothing).
  function wk_dcache_tb_op next(int unsigned seq, bit allow_writes, wk_dcache_tb_memory ref_prog,
                                wk_dcache_tb_errmap map);
    wk_dcache_tb_op op = new();
    int unsigned r;
    int unsigned off;
    logic [63:0] old;
    op.seq = seq;
    if (stream_mode) begin
      op.kind = wk_dcache_tb_op::K_LOAD;
      op.pa = stream_pa;
      op.vidx = op.pa[VIDX_W-1:0];
      op.size = 2'd3;
      op.be = 8'hFF;
      op.priv = 1'b1;
      op.amo_op = OP_AMOSWAP;
      op.wdata = '0;
      op.atomic = 1'b0;
      op.sq_idx = 0;
      op.expect_fault = map.beat_err(op.pa);
      stream_pa += stream_stride;
      return op;
    end
    r = rng.range(0, 99);
    if (allow_writes && r < store_pct) op.kind = wk_dcache_tb_op::K_STORE;
    else if (r < store_pct + probe_pct) op.kind = wk_dcache_tb_op::K_PROBE;
    else if (allow_writes && r < store_pct + probe_pct + amo_pct) op.kind = wk_dcache_tb_op::K_AMO;
    else op.kind = wk_dcache_tb_op::K_LOAD;
    op.priv = rng.chance(50);
    op.size = 2'(rng.range(0, 3));
    if (op.kind == wk_dcache_tb_op::K_AMO) op.size = rng.chance(50) ? 2'd2 : 2'd3;
    if (op.kind == wk_dcache_tb_op::K_STORE && rng.chance(25)) begin
      op.pa = dw_of(last_store_pa);  // merge into the previous store's word
    end else begin
      op.pa = pick_line() + 64'(rng.range(0, 7) * 8);
    end
    off = rng.range(0, 7) & ~((1 << op.size) - 1);
    op.pa = dw_of(op.pa) + 64'(off);
    op.vidx = vidx_of(op.pa);
    remember(line_of(op.pa));
    op.be = 8'(((1 << (1 << op.size)) - 1) << off);
    op.amo_op = OP_AMOSWAP;
    op.atomic = 0;
    op.wdata = rng.next();
    op.sq_idx = 0;
    case (op.kind)
      wk_dcache_tb_op::K_LOAD: op.expect_fault = map.beat_err(op.pa);
      default: op.expect_fault = map.line_fill_err(op.pa);
    endcase
    if (op.kind == wk_dcache_tb_op::K_STORE) begin
      last_store_pa = op.pa;
      op.atomic = rng.chance(10);
      op.sq_idx = next_sq_idx;
      next_sq_idx = (next_sq_idx + 1) % SQ_SIZE;
      old = ref_prog.read_dw(op.pa);
      for (int i = 0; i < 8; i++) begin
        op.wdata[8*i+:8] = op.be[i] ? old[8*i+:8] + 8'(rng.range(1, 255)) : 8'(rng.next());
      end
      if (!op.expect_fault) ref_prog.write_dw(op.pa, op.wdata, op.be);
    end
    if (op.kind == wk_dcache_tb_op::K_AMO) begin
      case (rng.range(
          0, 8
      ))
        0: op.amo_op = OP_AMOSWAP;
        1: op.amo_op = OP_AMOADD;
        2: op.amo_op = OP_AMOXOR;
        3: op.amo_op = OP_AMOAND;
        4: op.amo_op = OP_AMOOR;
        5: op.amo_op = OP_AMOMIN;
        6: op.amo_op = OP_AMOMAX;
        7: op.amo_op = OP_AMOMINU;
        default: op.amo_op = OP_AMOMAXU;
      endcase
      if (rng.chance(50)) op.wdata = 64'($signed(rng.range(0, 31)) - 16);
      op.sq_idx   = next_sq_idx;
      next_sq_idx = (next_sq_idx + 1) % SQ_SIZE;
      if (!op.expect_fault) begin
        old = ref_prog.read_dw(op.pa);
        ref_prog.write_dw(op.pa, wk_dcache_tb_amo_ref::apply(
                          op.amo_op, op.size, op.pa, old, op.wdata), 8'hFF);
      end
    end
    return op;
  endfunction
endclass
