// wk_dcache_tb_axi_check: what each AXI transaction must look like (bus interface section,
// requesters and IDs, transactions, attributes). Every requester of the testbench records the
// transaction it expects when it presents a request (per ID, in order); the AXI slave checks
// each AR and AW against the oldest expectation of its ID, and each W beat against the data of
// its burst. Error responses on write-back IDs are queued here and must come back, in order,
// as the bus interface's bus-error record.
class wk_dcache_tb_axi_check;
  typedef struct {
    logic [1:0] resp;
    logic [3:0] id;
    longint unsigned addr;
  } buserr_t;

  tb_axi_expect_t rd_q[16][$];
  tb_axi_expect_t wr_q[16][$];
  buserr_t buserr_q[$];
  int unsigned errors = 0;
  longint unsigned ars[16];
  longint unsigned aws[16];
  longint unsigned r_beats = 0;
  longint unsigned r_err_beats = 0;
  longint unsigned b_resps = 0;
  longint unsigned b_errs = 0;
  longint unsigned reordered = 0;
  longint unsigned interleaved = 0;
  longint unsigned w_before_aw = 0;
  longint unsigned buserr_records = 0;

  function void fail(string msg);
    errors++;
    $display("[dcache tb] ERROR %0t AXI: %s", $realtime, msg);
  endfunction

  function void reset();
    for (int i = 0; i < 16; i++) begin
      rd_q[i].delete();
      wr_q[i].delete();
    end
    buserr_q.delete();
  endfunction

  function void expect_read(int unsigned id, tb_axi_expect_t e);
    rd_q[id].push_back(e);
  endfunction

  function void expect_write(int unsigned id, tb_axi_expect_t e);
    wr_q[id].push_back(e);
  endfunction

  local function void compare(string ch, int unsigned id, tb_axi_expect_t e, longint unsigned addr,
                              int unsigned len, int unsigned size, logic [1:0] burst, logic lock,
                              logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    if (addr != e.addr || len != e.len || size != e.size || burst != e.burst) begin
      fail($sformatf(
           "%s ID %0d: addr %h len %0d size %0d burst %0d, expected %h %0d %0d %0d",
           ch,
           id,
           addr,
           len,
           size,
           burst,
           e.addr,
           e.len,
           e.size,
           e.burst
           ));
    end
    if (cache != e.cache)
      fail($sformatf("%s ID %0d: AxCACHE %b, expected %b", ch, id, cache, e.cache));
    if (prot[2:1] != e.prot[2:1] || (e.check_priv && prot[0] != e.prot[0])) begin
      fail($sformatf("%s ID %0d: AxPROT %b, expected %b", ch, id, prot, e.prot));
    end
    if (lock != 0 || qos != 0) fail($sformatf("%s ID %0d: AxLOCK or AxQOS not zero", ch, id));
  endfunction

  function void ar(int unsigned id, longint unsigned addr, int unsigned len, int unsigned size,
                   logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot,
                   logic [3:0] qos);
    tb_axi_expect_t e;
    ars[id]++;
    if (rd_q[id].size() == 0) begin
      fail($sformatf("AR ID %0d addr %h that no requester asked for", id, addr));
      return;
    end
    e = rd_q[id].pop_front();
    compare("AR", id, e, addr, len, size, burst, lock, cache, prot, qos);
  endfunction

  function tb_axi_expect_t aw(int unsigned id, longint unsigned addr, int unsigned len,
                              int unsigned size, logic [1:0] burst, logic lock, logic [3:0] cache,
                              logic [2:0] prot, logic [3:0] qos);
    tb_axi_expect_t e;
    aws[id]++;
    if (wr_q[id].size() == 0) begin
      fail($sformatf("AW ID %0d addr %h that no requester asked for", id, addr));
      e.len = len;
      e.line_write = 0;
      e.strb = '0;
      return e;
    end
    e = wr_q[id].pop_front();
    compare("AW", id, e, addr, len, size, burst, lock, cache, prot, qos);
    return e;
  endfunction

  function void w(int unsigned id, tb_axi_expect_t e, int unsigned beat, logic [127:0] data,
                  logic [15:0] strb);
    if (e.line_write) begin
      if (strb != 16'hFFFF) fail($sformatf("write-back ID %0d beat %0d WSTRB %h", id, beat, strb));
      if (data !== e.data[128*beat+:128]) begin
        fail($sformatf(
             "write-back ID %0d addr %h beat %0d data %h, expected %h",
             id,
             e.addr,
             beat,
             data,
             e.data[128*beat+:128]
             ));
      end
    end else if (e.strb != 0) begin
      if (strb != e.strb)
        fail($sformatf("device write %h WSTRB %h, expected %h", e.addr, strb, e.strb));
      for (int i = 0; i < 16; i++) begin
        if (e.strb[i] && data[8*i+:8] !== e.data[8*i+:8]) begin
          fail($sformatf(
               "device write %h lane %0d data %h, expected %h",
               e.addr,
               i,
               data[8*i+:8],
               e.data[8*i+:8]
               ));
        end
      end
    end
  endfunction

  // The slave sent a write response; an error on a write-back ID must come back as a record.
  function void b_sent(int unsigned id, logic [1:0] resp, longint unsigned addr);
    buserr_t r;
    b_resps++;
    if (resp != 0) b_errs++;
    if (resp != 0 && id < WBB) begin
      r.resp = resp;
      r.id   = 4'(id);
      r.addr = addr;
      buserr_q.push_back(r);
    end
  endfunction

  function void buserr(logic [1:0] resp, logic [3:0] id, longint unsigned addr);
    buserr_t r;
    buserr_records++;
    if (buserr_q.size() == 0) begin
      fail($sformatf(
           "bus-error record resp %0d ID %0d addr %h without an error response", resp, id, addr));
      return;
    end
    r = buserr_q.pop_front();
    if (r.resp != resp || r.id != id || r.addr != addr) begin
      fail($sformatf(
           "bus-error record resp %0d ID %0d addr %h, expected %0d %0d %h",
           resp,
           id,
           addr,
           r.resp,
           r.id,
           r.addr
           ));
    end
  endfunction

  function int unsigned pending();
    int unsigned n = buserr_q.size();
    for (int i = 0; i < 16; i++) n += rd_q[i].size() + wr_q[i].size();
    return n;
  endfunction
endclass
