// wk_dcache_tb_op: one access of the load-store unit's side, in program order (seq), with its
// progress through the D-cache interface and what the reference expects of it.
class wk_dcache_tb_op;
  typedef enum int unsigned {
    K_LOAD,
    K_STORE,  // committed store: DC_STWRITE
    K_PROBE,  // store address probe: DC_STPROBE
    K_AMO
  } kind_e;

  typedef enum int unsigned {
    S_READY,       // may be offered
    S_WAIT_AVAIL,  // DC_FULL: offered again once an MSHR is free
    S_WAIT_FILL,   // load: waits for the fill event of (mshr, beat)
    S_WAIT_FREE,   // store, probe, AMO: waits for the free pulse of mshr
    S_IN_M2,       // granted: in M2 this cycle
    S_IN_M3,       // in M3 this cycle
    S_ACCEPTED,    // store or AMO accepted (DC_HIT), waits for its done pulse
    S_COMPLETE
  } state_e;

  int unsigned seq;
  kind_e kind;
  longint unsigned pa;
  logic [VIDX_W-1:0] vidx;
  logic [1:0] size;
  logic [7:0] be;
  logic [63:0] wdata;  // store: bytes in their lanes; AMO: operand in the low bytes
  wk_op_e amo_op;
  logic priv;
  logic atomic;
  int unsigned sq_idx;
  bit expect_fault;  // load: its beat fails; others: the line's fill fails

  state_e state = S_READY;
  int unsigned wait_mshr;
  int unsigned wait_beat;
  logic [63:0] snap;  // load and AMO: the word the reference holds at the op's M2 cycle
  logic [63:0] amo_new;  // AMO: the expected new word
  bit faulted;
  int unsigned offers;
  int unsigned retries;

  function string describe();
    return $sformatf(
        "#%0d %s pa %h vidx %h size %0d state %s mshr %0d beat %0d",
        seq,
        kind.name(),
        pa,
        vidx,
        size,
        state.name(),
        wait_mshr,
        wait_beat
    );
  endfunction

  function bit is_write();
    return kind == K_STORE || kind == K_AMO;
  endfunction

  function bit done();
    return state == S_COMPLETE;
  endfunction

  function longint unsigned line();
    return line_of(pa);
  endfunction

  function longint unsigned dw();
    return dw_of(pa);
  endfunction

  function int unsigned syn();
    return syn_of(vidx);
  endfunction
endclass
