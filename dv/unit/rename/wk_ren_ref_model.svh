// wk_ren_ref_model: reference model of renaming, from the specification.
// State: the speculative and committed maps of both files, the free sets, the held checkpoints
// and the renamed, uncommitted ops in program order. The model takes the design's choice of
// each new register and checkpoint (any free one is legal) and checks everything else.
class wk_ren_ref_model;
  wk_preg_t spec_int[32];
  wk_preg_t spec_fp[32];
  wk_preg_t cmt_int[32];
  wk_preg_t cmt_fp[32];
  bit int_free[INT_PREGS];
  bit fp_free[FP_PREGS];
  bit held[BR_CHECKPOINTS];
  wk_ren_op live[$];  // renamed, not committed, in program order
  int unsigned errors;
  int unsigned next_seq;
  // Scenario counts
  int unsigned n_renamed;
  int unsigned n_group_deps;  // sources or old_pdst taken from an older slot of the group
  int unsigned n_multi_branch_groups;
  int unsigned n_x0_forced;

  function new();
    errors = 0;
    reset();
  endfunction

  function void reset();
    for (int unsigned i = 0; i < 32; i++) begin
      spec_int[i] = wk_preg_t'(i);
      spec_fp[i]  = wk_preg_t'(i);
      cmt_int[i]  = wk_preg_t'(i);
      cmt_fp[i]   = wk_preg_t'(i);
    end
    foreach (int_free[r]) int_free[r] = (r >= 32);
    foreach (fp_free[r]) fp_free[r] = (r >= 32);
    foreach (held[t]) held[t] = 1'b0;
    foreach (live[i]) live[i].killed = 1'b1;
    live.delete();
    next_seq = 0;
  endfunction

  function int unsigned int_free_count();
    int unsigned n = 0;
    foreach (int_free[r]) n += int_free[r];
    return n;
  endfunction

  function int unsigned fp_free_count();
    int unsigned n = 0;
    foreach (fp_free[r]) n += fp_free[r];
    return n;
  endfunction

  function int unsigned ckpt_free_count();
    int unsigned n = 0;
    foreach (held[t]) n += !held[t];
    return n;
  endfunction

  function wk_br_mask_t held_mask();
    wk_br_mask_t m = '0;
    foreach (held[t]) m[t] = held[t];
    return m;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR rename model: %s", msg);
  endfunction

  // Registers and checkpoints a group needs (only the valid slots)
  static function void needs(wk_uop_t g[DECODE_W], int unsigned n, output int unsigned n_int,
                             output int unsigned n_fp, output int unsigned n_br);
    n_int = 0;
    n_fp  = 0;
    n_br  = 0;
    for (int unsigned k = 0; k < n; k++) begin
      if (g[k].rd_we && g[k].rd_fp) n_fp++;
      if (g[k].rd_we && !g[k].rd_fp && g[k].ldst != 5'd0) n_int++;
      if (g[k].br_alloc) n_br++;
    end
  endfunction

  function wk_preg_t map_of(logic [4:0] lreg, logic is_fp);
    if (is_fp) return spec_fp[lreg];
    if (lreg == 5'd0) return '0;
    return spec_int[lreg];
  endfunction

  // Rename one group (the design's output register contents in got), in slot order.
  function void rename_group(wk_uop_t dec[DECODE_W], int unsigned n, wk_uop_t got[DECODE_W],
                             ref wk_ren_op ops[$]);
    int unsigned n_br = 0;
    bit [1:0][31:0] written = '0;  // [file][reg] written by an older slot of this group
    ops.delete();
    for (int unsigned k = 0; k < n; k++) begin
      wk_ren_op op = new();
      wk_uop_t  exp = dec[k];
      bit       wr = dec[k].rd_we && (dec[k].rd_fp || dec[k].ldst != 5'd0);
      if (dec[k].rd_we && !wr) n_x0_forced++;
      if ((dec[k].rs1_used && written[dec[k].rs1_fp][dec[k].lrs1]) ||
          (dec[k].rs2_used && written[dec[k].rs2_fp][dec[k].lrs2]) ||
          (wr && written[dec[k].rd_fp][dec[k].ldst])) begin
        n_group_deps++;
      end
      exp.rd_we   = wr;
      exp.prs1    = map_of(dec[k].lrs1, dec[k].rs1_fp);
      exp.prs2    = map_of(dec[k].lrs2, dec[k].rs2_fp);
      exp.prs3    = map_of(dec[k].lrs3, dec[k].rs3_fp);
      exp.br_mask = held_mask();
      exp.pdst    = '0;
      exp.old_pdst = '0;
      exp.br_tag  = '0;
      if (wr) begin
        wk_preg_t p = got[k].pdst;
        exp.old_pdst = map_of(dec[k].ldst, dec[k].rd_fp);
        exp.pdst = p;
        if (dec[k].rd_fp) begin
          if (int'(p) >= FP_PREGS || !fp_free[p]) begin
            error($sformatf("slot %0d: FP register %0d allocated but not free", k, p));
          end else begin
            fp_free[p] = 1'b0;
          end
          spec_fp[dec[k].ldst] = p;
        end else begin
          if (p == '0 || int'(p) >= INT_PREGS || !int_free[p]) begin
            error($sformatf("slot %0d: integer register %0d allocated but not free", k, p));
          end else begin
            int_free[p] = 1'b0;
          end
          spec_int[dec[k].ldst] = p;
        end
        written[dec[k].rd_fp][dec[k].ldst] = 1'b1;
      end
      if (dec[k].br_alloc) begin
        wk_br_tag_t t = got[k].br_tag;
        n_br++;
        exp.br_tag = t;
        if (held[t]) error($sformatf("slot %0d: checkpoint %0d taken but held", k, t));
        held[t] = 1'b1;
        op.snap_int = spec_int;
        op.snap_fp = spec_fp;
      end
      if (got[k] != exp) begin
        error($sformatf(
              {
                "slot %0d renamed wrong (op %0d): prs %0d %0d %0d / %0d %0d %0d, ",
                "pdst %0d / %0d, old %0d / %0d, we %0d / %0d, tag %0d / %0d, ",
                "mask %b / %b"
              },
              k,
              int'(dec[k].op),
              got[k].prs1,
              got[k].prs2,
              got[k].prs3,
              exp.prs1,
              exp.prs2,
              exp.prs3,
              got[k].pdst,
              exp.pdst,
              got[k].old_pdst,
              exp.old_pdst,
              got[k].rd_we,
              exp.rd_we,
              got[k].br_tag,
              exp.br_tag,
              got[k].br_mask,
              exp.br_mask
              ));
      end
      op.uop      = exp;
      op.seq      = next_seq++;
      op.takes_lq = spec_takes_lq(exp.op);
      op.takes_sq = spec_takes_sq(exp.op);
      live.push_back(op);
      ops.push_back(op);
      n_renamed++;
    end
    if (n_br > 1) n_multi_branch_groups++;
  endfunction

  // Commit of the oldest live op
  function void commit(wk_ren_op op);
    if (live.size() == 0 || live[0] != op) begin
      error("commit out of order");
      return;
    end
    void'(live.pop_front());
    if (op.uop.rd_we) begin
      if (op.uop.rd_fp) begin
        cmt_fp[op.uop.ldst] = op.uop.pdst;
        if (fp_free[op.uop.old_pdst]) error("FP old_pdst freed twice");
        fp_free[op.uop.old_pdst] = 1'b1;
      end else begin
        cmt_int[op.uop.ldst] = op.uop.pdst;
        if (int_free[op.uop.old_pdst]) error("integer old_pdst freed twice");
        int_free[op.uop.old_pdst] = 1'b1;
      end
    end
  endfunction

  // Correct resolution: the checkpoint is free, its bit leaves every mask
  function void resolve(wk_br_tag_t t);
    if (!held[t]) error($sformatf("resolution of checkpoint %0d, which is not held", t));
    held[t] = 1'b0;
    foreach (live[i]) live[i].uop.br_mask[t] = 1'b0;
  endfunction

  // Release the resources of a killed op
  function void unwind(wk_ren_op op);
    op.killed = 1'b1;
    if (op.uop.rd_we) begin
      if (op.uop.rd_fp) fp_free[op.uop.pdst] = 1'b1;
      else int_free[op.uop.pdst] = 1'b1;
    end
    if (op.uop.br_alloc) held[op.uop.br_tag] = 1'b0;
  endfunction

  // Mispredict of br: every younger op is killed; the maps return to the state after br.
  function void mispredict(wk_ren_op br);
    while (live.size() > 0 && live[$] != br) unwind(live.pop_back());
    if (live.size() == 0) begin
      error("mispredict of an op that is not live");
      return;
    end
    held[br.uop.br_tag] = 1'b0;
    foreach (live[i]) live[i].uop.br_mask[br.uop.br_tag] = 1'b0;
    spec_int = br.snap_int;
    spec_fp  = br.snap_fp;
  endfunction

  // Flush: every live op is killed; the free sets are every register outside the committed map.
  function void flush();
    while (live.size() > 0) unwind(live.pop_back());
    spec_int = cmt_int;
    spec_fp  = cmt_fp;
    foreach (int_free[r]) int_free[r] = (r != 0);
    foreach (fp_free[r]) fp_free[r] = 1'b1;
    for (int unsigned i = 1; i < 32; i++) int_free[cmt_int[i]] = 1'b0;
    for (int unsigned i = 0; i < 32; i++) fp_free[cmt_fp[i]] = 1'b0;
    foreach (held[t]) held[t] = 1'b0;
  endfunction
endclass
