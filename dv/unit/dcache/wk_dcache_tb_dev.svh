// wk_dcache_tb_dev: device accesses of the load-store unit through wk_biu (bus interface
// section, transactions: device access; load-store unit section, device accesses): one access
// at a time, held on dc_biu_dev_valid until ready, then one response. Reads expect the bytes of
// the reference memory in the low bytes; writes update it; the error flag follows the error
// map. The AR or AW expected on the bus is recorded for the AXI slave's check.
class wk_dcache_tb_dev;
  wk_rng rng;
  wk_dcache_tb_memory ref_mem;
  wk_dcache_tb_errmap map;
  wk_dcache_tb_axi_check axi;
  int unsigned rate_pct = 3;
  bit enable = 0;
  logic valid;
  wk_dev_req_t req;
  bit waiting;
  int unsigned errors = 0;
  longint unsigned n_reads = 0;
  longint unsigned n_writes = 0;
  longint unsigned n_errs = 0;
  longint unsigned started_cycle = 0;
  longint unsigned cycle = 0;

  function new(longint unsigned seed, wk_dcache_tb_memory ref_h, wk_dcache_tb_errmap map_h,
               wk_dcache_tb_axi_check axi_h);
    rng = new(seed, 3);
    ref_mem = ref_h;
    map = map_h;
    axi = axi_h;
    reset();
  endfunction

  function void fail(string msg);
    errors++;
    $display("[dcache tb] ERROR %0t device access: %s", $realtime, msg);
  endfunction

  function void reset();
    valid = 0;
    req = '0;
    waiting = 0;
  endfunction

  function bit idle();
    return !valid && !waiting;
  endfunction

  function void cycle_end(logic ready, logic rsp_valid, wk_dev_rsp_t rsp);
    longint unsigned a;
    int unsigned bytes;
    logic [63:0] exp;
    logic [63:0] mask;
    bit err;
    tb_axi_expect_t e;
    cycle++;
    a = 64'(req.paddr);
    bytes = 1 << req.size;
    mask = (bytes == 8) ? '1 : ((64'd1 << (8 * bytes)) - 1);
    if (rsp_valid) begin
      if (!waiting) begin
        fail("device response without an access");
      end else begin
        waiting = 0;
        err = req.we ? map.write_resp(a) != RESP_OKAY : map.read_resp(a) != RESP_OKAY;
        if (rsp.err != err)
          fail($sformatf("%h we %0d err %0d, expected %0d", a, req.we, rsp.err, err));
        if (rsp.err) n_errs++;
        if (req.we) begin
          // The memory takes write data even when it answers an error.
          ref_mem.write_dw(a, req.wdata << (8 * a[2:0]), 8'(((1 << bytes) - 1) << a[2:0]));
        end else if (!rsp.err) begin
          exp = (ref_mem.read_dw(a) >> (8 * a[2:0])) & mask;
          if ((rsp.rdata & mask) !== exp) begin
            fail($sformatf(
                 "read %h size %0d returned %h, reference %h", a, req.size, rsp.rdata & mask, exp));
          end
        end
      end
    end
    if (valid && ready) begin
      valid   = 0;
      waiting = 1;
    end
    if (!valid && !waiting && enable && rng.chance(rate_pct)) begin
      req.we = rng.chance(50);
      req.size = 2'(rng.range(0, 3));
      req.paddr = wk_paddr_t'(DevBase + (rng.next() % DevBytes & ~((64'd1 << req.size) - 1)));
      req.wdata = rng.next();
      req.priv = rng.chance(50);
      valid = 1;
      started_cycle = cycle;
      a = 64'(req.paddr);
      bytes = 1 << req.size;
      e.addr = a;
      e.len = 0;
      e.size = req.size;
      e.burst = AXI_BURST_INCR;
      e.cache = AXI_CACHE_DEVICE;
      e.prot = {1'b0, 1'b0, req.priv};
      e.check_priv = 1;
      e.line_write = 0;
      e.strb = '0;
      if (req.we) begin
        n_writes++;
        e.strb = 16'(((1 << bytes) - 1) << a[3:0]);
        e.data = '0;
        e.data[127:0] = 128'(req.wdata) << (8 * a[3:0]);
        axi.expect_write(AXI_WID_DEV, e);
      end else begin
        n_reads++;
        axi.expect_read(AXI_RID_DEV, e);
      end
    end
    if ((valid || waiting) && cycle - started_cycle > 20000) begin
      $fatal(1, "[dcache tb] watchdog: device access %h outstanding for 20000 cycles", a);
    end
  endfunction
endclass
