// wk_dcache_tb_buserr: checks the bus-error status CSR and the bus-error interrupt that a
// write-back error reaches through wk_biu's record (registers section, wkbuserr and
// wkbuserraddr). It plays the ALU0 port and the commit unit of wk_csr: in random cycles it reads
// wkbuserr or wkbuserraddr, and now and then writes wkbuserr (one bits clear PENDING or
// OVERFLOW) and commits the write one to three cycles later. Model: an error while PENDING is
// clear sets PENDING and records RESP, ID and the line address; while PENDING is set it only
// sets OVERFLOW; errors from the cycle of a write's read up to its commit are held aside and
// recorded after the write's clear (the first of them as the record, any further one as
// OVERFLOW), as is an error in the cycle of the commit. Checks in every core cycle:
// bus_error_irq_o is PENDING or an error held aside, and every read returns the model's value.
class wk_dcache_tb_buserr;
  wk_rng rng;
  // Model of the status
  bit pending;
  bit overflow;
  logic [1:0] resp;
  logic [3:0] id;
  longint unsigned line;
  // Errors held aside between a write's read and its commit
  bit def_valid;
  bit def_overflow;
  logic [1:0] def_resp;
  logic [3:0] def_id;
  longint unsigned def_line;
  // Port of ALU0 and the commit unit, driven for the next cycle
  wk_csr_req_t req;
  logic commit;
  // The access of the cycle that ends
  bit held;  // a write was captured and is not yet committed
  logic [63:0] held_value;
  int unsigned commit_in;
  int unsigned clear_pct_x10 = 4;  // per mille of the cycles with PENDING set: write a clear
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned n_records = 0;
  longint unsigned n_overflows = 0;
  longint unsigned n_clears = 0;
  longint unsigned n_reads = 0;

  function new(longint unsigned seed);
    rng = new(seed, 6);
    reset();
  endfunction

  function void fail(string msg);
    errors++;
    $display("[dcache tb] ERROR %0t bus-error status: %s", $realtime, msg);
  endfunction

  function void reset();
    pending = 0;
    overflow = 0;
    resp = '0;
    id = '0;
    line = 0;
    def_valid = 0;
    def_overflow = 0;
    def_resp = '0;
    def_id = '0;
    def_line = 0;
    req = '0;
    commit = 0;
    held = 0;
    commit_in = 0;
  endfunction

  // One core cycle: what the bus interface reported and what wk_csr showed in it.
  function void cycle_end(logic rec_valid, logic [1:0] rec_resp, logic [3:0] rec_id,
                          longint unsigned rec_addr, logic irq, wk_csr_rsp_t rsp);
    logic [63:0] exp;
    bit clear_p;
    bit clear_o;
    bit pending_kept;
    bit overflow_kept;
    bit window;
    bit src_any;
    cycle++;
    // The interrupt output and a read show the state at the start of the cycle.
    if (irq !== (pending || def_valid)) begin
      fail($sformatf("bus_error_irq_o %b, PENDING %0d, held aside %0d", irq, pending, def_valid));
    end
    if (req.valid && !req.write) begin
      n_reads++;
      if (req.addr == 12'(CSR_WKBUSERR)) begin
        exp = '0;
        exp[WKBUSERR_PENDING_BIT] = pending;
        exp[WKBUSERR_OVERFLOW_BIT] = overflow;
        exp[WKBUSERR_RESP_LSB+:2] = resp;
        exp[WKBUSERR_ID_LSB+:4] = id;
      end else begin
        exp = line;
      end
      if (rsp.illegal || rsp.rdata !== exp) begin
        fail($sformatf(
             "read of CSR %h: %h (illegal %0d), expected %h", req.addr, rsp.rdata, rsp.illegal, exp
             ));
      end
    end
    // End of the cycle: a committed write clears first, then the errors held aside and the
    // error of the cycle record; from a write's read up to its commit errors are held aside.
    window = (held && !commit) || (req.valid && req.write);
    clear_p = commit && held && held_value[WKBUSERR_PENDING_BIT];
    clear_o = commit && held && (held_value[WKBUSERR_PENDING_BIT] ||
                                 held_value[WKBUSERR_OVERFLOW_BIT]);
    if (commit && held) held = 0;
    if (clear_p && pending) n_clears++;
    pending_kept  = pending && !clear_p;
    overflow_kept = overflow && !clear_o;
    if (req.valid && req.write) begin
      held = 1;
      held_value = req.operand;
      commit_in = rng.range(1, 3);
    end
    if (window) begin
      if (rec_valid && def_valid) def_overflow = 1;
      if (rec_valid && !def_valid) begin
        def_valid = 1;
        def_resp  = rec_resp;
        def_id    = rec_id;
        def_line  = rec_addr & ~64'h3F;
      end
    end else begin
      src_any = def_valid || rec_valid;
      pending = pending_kept || src_any;
      overflow = overflow_kept || (pending_kept && src_any) || def_overflow ||
          (def_valid && rec_valid);
      if (src_any && (pending_kept || def_overflow || (def_valid && rec_valid))) n_overflows++;
      if (src_any && !pending_kept) begin
        n_records++;
        resp = def_valid ? def_resp : rec_resp;
        id   = def_valid ? def_id : rec_id;
        line = def_valid ? def_line : (rec_addr & ~64'h3F);
      end
      def_valid = 0;
      def_overflow = 0;
    end
    // The next cycle's access.
    req = '0;
    commit = 0;
    if (held) begin
      commit_in--;
      if (commit_in == 0) commit = 1;
    end else if (pending && rng.range(0, 999) < clear_pct_x10) begin
      req.valid = 1;
      req.op = OP_CSRRW;
      req.addr = 12'(CSR_WKBUSERR);
      req.operand = 64'(rng.range(1, 3)) | (rng.next() & ~64'h3);
      req.read = rng.chance(50);
      req.write = 1;
    end else if (rng.chance(30)) begin
      req.valid = 1;
      req.op = OP_CSRRS;
      req.addr = rng.chance(50) ? 12'(CSR_WKBUSERR) : 12'(CSR_WKBUSERRADDR);
      req.operand = '0;
      req.read = 1;
      req.write = 0;
    end
  endfunction
endclass
