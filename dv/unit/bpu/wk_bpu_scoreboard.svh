// wk_bpu_scoreboard: every block whose last instruction committed (or that a younger commit
// completed) must be trained exactly once, in commit order, with its start PC, its corrected
// flag and, when corrected, the branch of its last resteer or mispredict. Blocks dropped by a
// flush before completing are never trained. Independent of the cycle model.
class wk_bpu_scoreboard;
  wk_bpu_tb_block exp         [$];
  int unsigned    n_trained;
  int unsigned    n_corrected;

  function void reset();
    exp.delete();
  endfunction

  function void completed(wk_bpu_tb_block b);
    exp.push_back(b);
  endfunction

  function void trained(wk_bpu_train_t t);
    wk_bpu_tb_block b;
    if (exp.size() == 0) begin
      tb_error($sformatf(
               "training of block %h that was never completed (duplicate or lost)", t.start_pc));
      return;
    end
    b = exp.pop_front();
    n_trained++;
    if (t.start_pc !== b.req.start_pc) begin
      tb_error($sformatf(
               "training order: block %h trained, %h committed next", t.start_pc, b.req.start_pc));
      return;
    end
    if (t.corrected !== b.corrected) begin
      tb_error($sformatf(
               "training of %h: corrected %0d, expected %0d", t.start_pc, t.corrected, b.corrected
               ));
      return;
    end
    if (b.corrected) begin
      n_corrected++;
      if (t.br.br_valid !== b.corr_valid || t.br.taken !== b.corr_taken ||
          (b.corr_valid && (t.br.br_type !== b.corr_type || t.br.br_off !== b.corr_off ||
                            t.br.br_rvc !== b.corr_rvc)) ||
          (b.corr_taken && t.br.target !== b.corr_target))
        tb_error($sformatf(
                 "training of %h: branch %s, last correction {v%0d %s off%0d rvc%0d t%0d %h}",
                 t.start_pc,
                 tb_br_str(
                     t.br
                 ),
                 b.corr_valid,
                 b.corr_type.name(),
                 b.corr_off,
                 b.corr_rvc,
                 b.corr_taken,
                 b.corr_target
                 ));
    end
  endfunction
endclass
