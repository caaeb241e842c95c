// wk_ftq_model: cycle model of wk_ftq from the FTQ section. eval() gives the outputs of a cycle
// from the pointers, the entries and the inputs (redirect with its repair, BTB fix, training,
// fetch request, squash, probe, read ports); clock() applies the cycle's steps in the order of
// the specification: commit, redirect, override, enqueue, fetch and probe transfers, training.
// Pointers are kept as integers modulo 2 * FTQ_ENTRIES (index and wrap bit).
class wk_ftq_model;
  tb_ftq_entry_t           ent                                                   [FtqEntries];
  int unsigned             head;
  int unsigned             cmt;
  int unsigned             fch;
  int unsigned             pf;
  int unsigned             tail;
  bit                      squash_q;
  wk_ftq_idx_t             squash_idx_q;

  // ---- Outputs of the cycle (eval)
  bit                      squash_out;  // ftq_ifu_squash_o
  bit                      enq_ready;
  wk_ftq_idx_t             enq_idx;
  int unsigned             red_kind;
  wk_bpu_redirect_t        redirect;
  wk_bpu_fix_t             fix;
  bit                      train_valid;
  wk_bpu_train_t           train;
  bit                      fetch_valid;
  wk_fetch_req_t           fetch;
  bit                      pf_valid;
  int unsigned             pf_q;
  logic             [63:0] pf_pc;
  int unsigned             cmt_after;  // cmt after the commit step of this cycle

  // ---- Event counts
  int unsigned             n_full_cycles;
  int unsigned             n_empty_cycles;
  int unsigned             n_redirect_full;
  int unsigned             n_redirect_empty;
  int unsigned             n_redirect_enq;
  int unsigned             n_flush_no_ckpt;
  int unsigned             n_p3_writes;
  int unsigned             n_squash_out;
  int unsigned             n_squash_withheld;
  int unsigned             n_ovr_no_squash;
  int unsigned             n_ovr_unsent;
  int unsigned             n_multi_commit;
  int unsigned             n_res_valid;
  int unsigned             n_alt_kept;

  function new();
    reset();
  endfunction

  function void reset();
    head = 0;
    cmt = 0;
    fch = 0;
    pf = 0;
    tail = 0;
    squash_q = 0;
    squash_idx_q = '0;
    foreach (ent[i]) ent[i] = '0;
  endfunction

  function int unsigned inc(int unsigned p, int unsigned n = 1);
    return (p + n) % PtrMod;
  endfunction

  // Distance from head.
  function int unsigned d(int unsigned p);
    return (p + PtrMod - head) % PtrMod;
  endfunction

  // Ring position of an index.
  function int unsigned posn(wk_ftq_idx_t k);
    return (head + ((int'(k) + FtqEntries - (head % FtqEntries)) % FtqEntries)) % PtrMod;
  endfunction

  function wk_ftq_idx_t idx(int unsigned p);
    return wk_ftq_idx_t'(p % FtqEntries);
  endfunction

  function bit live(wk_ftq_idx_t k);
    int unsigned p;
    p = posn(k);
    return d(p) >= d(cmt) && d(p) < d(tail);
  endfunction

  function int unsigned live_count();
    return d(tail) - d(cmt);
  endfunction

  // Old branch is a conditional at offset off and the new one a conditional: alt is kept.
  function logic alt_keep(wk_bpu_br_t old, wk_fetch_off_t off, wk_br_type_e t);
    if (old.br_valid && old.br_type == BR_COND && old.br_off == off && t == BR_COND) return old.alt;
    return 1'b0;
  endfunction

  function void eval(wk_bpu_tb_drv in);
    wk_ftq_idx_t k;
    enq_ready = d(tail) < FtqEntries;
    enq_idx   = idx(tail);
    // Step 1: commit
    cmt_after = cmt;
    if (in.commit.valid) cmt_after = inc(posn(in.commit.ftq_idx), in.commit.block_end);
    // Step 2: the winning redirect and what it passes to the prediction unit
    red_kind = in.winner();
    redirect = '0;
    fix = '0;
    case (red_kind)
      RedFlush: begin
        redirect.valid = 1'b1;
        redirect.pc = in.flush.pc;
        redirect.ckpt_valid = d(cmt_after) < d(tail);
        redirect.ckpt = ent[idx(cmt_after)].ckpt;
      end
      RedMispredict: begin
        k = in.br_update.ftq_idx;
        redirect.valid = 1'b1;
        redirect.pc = in.br_update.target;
        redirect.ckpt_valid = 1'b1;
        redirect.ckpt = ent[k].ckpt;
        redirect.apply = 1'b1;
        redirect.br_type = in.br_update.br_type;
        redirect.taken = in.br_update.taken;
        redirect.br_pc = {ent[k].start_pc[63:5], in.br_update.pc_off, 1'b0};
        redirect.br_rvc = in.br_update.br_rvc;
      end
      RedResteer: begin
        k = in.resteer.ftq_idx;
        redirect.valid = 1'b1;
        redirect.pc = in.resteer.pc;
        redirect.ckpt_valid = 1'b1;
        redirect.ckpt = ent[k].ckpt;
        redirect.apply = in.resteer.btb_write && !in.resteer.btb_inval;
        redirect.br_type = in.resteer.br_type;
        redirect.taken = in.resteer.taken;
        redirect.br_pc = {ent[k].start_pc[63:5], in.resteer.br_off, 1'b0};
        redirect.br_rvc = in.resteer_rvc;
        if (in.resteer.btb_write || in.resteer.btb_inval) begin
          fix.valid = 1'b1;
          fix.start_pc = ent[k].start_pc;
          fix.write = in.resteer.btb_write;
          fix.inval = in.resteer.btb_inval;
          fix.br_type = in.resteer.br_type;
          fix.br_off = in.resteer.br_off;
          fix.br_rvc = in.resteer_rvc;
          fix.target = in.resteer.target;
        end
      end
      default: ;
    endcase
    // Step 7: training message of the entry at head
    train_valid = head != cmt;
    train = '0;
    train.start_pc = ent[idx(head)].start_pc;
    train.br = ent[idx(head)].br;
    train.dir_valid = ent[idx(head)].res_valid && ent[idx(head)].br.br_valid &&
        ent[idx(head)].br.br_type == BR_COND;
    train.corrected = ent[idx(head)].corrected;
    train.ctr = ent[idx(head)].ctr;
`ifdef WK_BPU_TB_TAGE
    train.meta  = ent[idx(head)].meta;
    train.ghist = ent[idx(head)].ckpt.ghist;
    train.phist = ent[idx(head)].ckpt.phist;
`endif
    // Fetch request and probe
    // The squash of an override is withheld in a cycle with a resteer input (the resteer drops
    // that block anyway); the fetch request stays off in that cycle
    squash_out = squash_q && in.resteer.valid !== 1'b1;
    fetch_valid = d(fch) < d(tail) && !squash_q;
    fetch = '0;
    fetch.ftq_idx = idx(fch);
    fetch.start_pc = ent[idx(fch)].start_pc;
    fetch.br_valid = ent[idx(fch)].br.br_valid;
    fetch.br_off = ent[idx(fch)].br.br_off;
    fetch.br_type = ent[idx(fch)].br.br_type;
    fetch.pred_taken = ent[idx(fch)].br.taken;
    fetch.pred_target = ent[idx(fch)].br.target;
    pf_q = (pf == fch) ? inc(fch) : pf;
    pf_valid = d(pf_q) < d(tail);
    pf_pc = ent[idx(pf_q)].start_pc;
  endfunction

  function void clock(wk_bpu_tb_drv in, bit enq_valid, wk_bpu_pred_t enq, wk_bpu_ovr_t ovr,
                      bit train_ready);
    int unsigned fch_n;
    int unsigned pf_n;
    int unsigned tail_n;
    bit enq_acc;
    bit squash_n;
    wk_ftq_idx_t k;
    wk_bpu_br_t nb;
    wk_ftq_idx_t sq_idx;
    bit p3_squash;

    if (d(tail) == FtqEntries) n_full_cycles++;
    if (d(tail) == 0) n_empty_cycles++;
    if (red_kind != RedNone) begin
      if (d(tail) == FtqEntries) n_redirect_full++;
      if (d(tail) == d(cmt)) n_redirect_empty++;
      if (enq_valid && enq_ready) n_redirect_enq++;
      if (red_kind == RedFlush && !redirect.ckpt_valid) n_flush_no_ckpt++;
    end
    if (in.commit.valid && d(cmt_after) > d(cmt) + 1) n_multi_commit++;

    fch_n = (fetch_valid && in.fetch_ready) ? inc(fch) : fch;
    pf_n = (pf_valid && in.pf_ready) ? inc(pf_q) : pf;
    tail_n = tail;
    squash_n = 0;
    enq_acc = enq_valid && enq_ready;
    if (enq_acc) begin
      ent[idx(tail)].start_pc = enq.start_pc;
      ent[idx(tail)].br = enq.br;
      ent[idx(tail)].ctr = enq.ctr;
      ent[idx(tail)].ckpt = enq.ckpt;
      ent[idx(tail)].corrected = 1'b0;
      ent[idx(tail)].res_valid = 1'b0;
`ifdef WK_BPU_TB_TAGE
      ent[idx(tail)].meta = '0;
`endif
    end
    // A resolution without mispredict marks the direction resolved (before any correction)
    if (in.br_update.valid && !in.br_update.mispredict && !in.flush.valid) begin
      k = in.br_update.ftq_idx;
      if (ent[k].br.br_valid && ent[k].br.br_type == BR_COND &&
          ent[k].br.br_off == in.br_update.pc_off && in.br_update.br_type == BR_COND) begin
        ent[k].res_valid = 1'b1;
        n_res_valid++;
      end
    end
    case (red_kind)
      RedFlush: begin
        tail_n = cmt_after;
        fch_n  = cmt_after;
        pf_n   = cmt_after;
      end
      RedMispredict: begin
        k = in.br_update.ftq_idx;
        nb.br_valid = 1'b1;
        nb.br_type = in.br_update.br_type;
        nb.br_off = in.br_update.pc_off;
        nb.br_rvc = in.br_update.br_rvc;
        nb.alt = alt_keep(ent[k].br, in.br_update.pc_off, in.br_update.br_type);
        nb.taken = in.br_update.taken;
        nb.target = in.br_update.target;
        if (nb.alt) n_alt_kept++;
        ent[k].br = nb;
        ent[k].corrected = 1'b1;
        ent[k].res_valid = (in.br_update.br_type == BR_COND);
        tail_n = inc(posn(k));
      end
      RedResteer: begin
        k = in.resteer.ftq_idx;
        nb.br_valid = in.resteer.btb_write && !in.resteer.btb_inval;
        nb.br_type = nb.br_valid ? in.resteer.br_type : BR_NONE;
        nb.br_off = in.resteer.br_off;
        nb.br_rvc = in.resteer_rvc;
        nb.alt = alt_keep(ent[k].br, in.resteer.br_off, in.resteer.br_type);
        nb.taken = in.resteer.taken && nb.br_valid;
        nb.target = in.resteer.pc;
        ent[k].br = nb;
        ent[k].corrected = 1'b1;
        ent[k].res_valid = 1'b0;
        tail_n = inc(posn(k));
      end
      default: begin
        sq_idx = ovr.ftq_idx;
        p3_squash = 0;
        if (ovr.valid) begin
          k = ovr.ftq_idx;
          ent[k].br = ovr.br;
          if (ovr.squash) begin
            tail_n = inc(posn(k));
            if (d(fch_n) > d(posn(k))) begin
              fch_n = posn(k);
              squash_n = 1;
            end else begin
              n_ovr_unsent++;
            end
          end else begin
            n_ovr_no_squash++;
          end
        end
`ifdef WK_BPU_TB_TAGE
        // The P3 write (metadata, and with ovr the branch and a squash), unless a P4 correction
        // squashes: the P4 block is older, and with a P4 correction without squash both apply
        if (ovr.p3.valid && !(ovr.valid && ovr.squash)) begin
          k = ovr.p3.ftq_idx;
          ent[k].meta = ovr.p3.meta;
          n_p3_writes++;
          if (ovr.p3.ovr) begin
            ent[k].br = ovr.p3.br;
            p3_squash = 1;
            sq_idx = k;
            tail_n = inc(posn(k));
            if (d(fch_n) > d(posn(k))) begin
              fch_n = posn(k);
              squash_n = 1;
            end else begin
              n_ovr_unsent++;
            end
          end
        end
`endif
        if (enq_acc && !(ovr.valid && ovr.squash) && !p3_squash) tail_n = inc(tail);
      end
    endcase
    // fch and pf limited to tail; pf raised to fch
    if (d(fch_n) > d(tail_n)) fch_n = tail_n;
    if (d(pf_n) < d(fch_n)) pf_n = fch_n;
    if (d(pf_n) > d(tail_n)) pf_n = tail_n;
    if (squash_out) n_squash_out++;
    if (squash_q && !squash_out) n_squash_withheld++;
    squash_idx_q = (red_kind == RedNone) ? sq_idx : ovr.ftq_idx;
    squash_q = squash_n;
    cmt = cmt_after;
    fch = fch_n;
    pf = pf_n;
    tail = tail_n;
    if (train_valid && train_ready) head = inc(head);
  endfunction
endclass
