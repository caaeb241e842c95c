// wk_bpu_tb_block: a fetch block as the fetch unit received it (the FTQ request), the
// instructions decode found in it, its decode-time resteer, the corrections applied to it (the
// training message must carry the last one) and its commit progress.
class wk_bpu_tb_block;
  longint unsigned        seq;
  wk_fetch_req_t          req;
  longint unsigned        recv_cycle;
  longint unsigned        decode_at;
  wk_bpu_tb_op            ops                                                       [$];
  bit                     true_path;
  bit                     has_resteer;
  wk_resteer_t            rs;
  bit                     rs_rvc;  // with the resteer: the decoded branch is 16-bit
  // Last correction (resteer or mispredict) and the branch it leaves in the FTQ entry
  bit                     corrected;
  bit                     corr_valid;
  wk_br_type_e            corr_type;
  wk_fetch_off_t          corr_off;
  bit                     corr_rvc;
  bit                     corr_taken;
  logic            [63:0] corr_target;
  int unsigned            n_committed;

  function new(wk_fetch_req_t r, longint unsigned s, longint unsigned cyc);
    req = r;
    seq = s;
    recv_cycle = cyc;
    true_path = 0;
    has_resteer = 0;
    rs = '0;
    rs_rvc = 0;
    corrected = 0;
    n_committed = 0;
  endfunction

  function void correct(bit v, wk_br_type_e t, wk_fetch_off_t off, bit rvc, bit tk,
                        logic [63:0] tgt);
    corrected = 1;
    corr_valid = v;
    corr_type = t;
    corr_off = off;
    corr_rvc = rvc;
    corr_taken = tk;
    corr_target = tgt;
  endfunction
endclass
