// wk_iq_tb_op: one micro-op of the issue-queue test, from dispatch to its last issue.
// imm carries the op's number, so an issue is identified by its payload alone.
class wk_iq_tb_op;
  int unsigned id;
  int unsigned q;  // Q_INT, Q_MEM or Q_FP
  wk_uop_t uop;
  wk_isu_tag_t tag[OPS_MAX];  // source tags: integer 0 for an unused or x0 source
  bit dis_ready[OPS_MAX];  // readiness at dispatch (busy table and wakeups)
  wk_shadow_t dis_shadow[OPS_MAX];
  wk_br_mask_t mask;  // br_mask with every later resolution cleared
  bit alive;  // not killed
  bit done;  // every half issued outside a load shadow, or resolved
  int unsigned dis_cycle;
  int first_issue;  // cycle of the first issue of the main half, -1 before
  int unsigned issues;  // main-half issues (replays included)
  int unsigned replays;
  int unsigned fig_group;  // burst number of a consumer in the burst program, 0 otherwise

  function new(int unsigned id_i, int unsigned q_i);
    id = id_i;
    q = q_i;
    uop = '0;
    mask = '0;
    alive = 1'b1;
    done = 1'b0;
    first_issue = -1;
    issues = 0;
    replays = 0;
    fig_group = 0;
    for (int unsigned o = 0; o < OPS_MAX; o++) begin
      tag[o] = '0;
      dis_ready[o] = 1'b1;
      dis_shadow[o] = '0;
    end
  endfunction

  // The source tags of the spec: a used source names its file and register, except x0.
  function void make_tags();
    logic     used[OPS_MAX];
    logic     fp  [OPS_MAX];
    wk_preg_t preg[OPS_MAX];
    used = '{uop.rs1_used, uop.rs2_used, uop.rs3_used};
    fp   = '{uop.rs1_fp, uop.rs2_fp, uop.rs3_fp};
    preg = '{uop.prs1, uop.prs2, uop.prs3};
    for (int unsigned o = 0; o < OPS_MAX; o++) begin
      tag[o] = '0;
      if (used[o] && (fp[o] || (preg[o] != '0))) begin
        tag[o].fp   = fp[o];
        tag[o].preg = preg[o];
      end
    end
  endfunction

  // Killed by this cycle's resolution or flush
  function bit killed_by(wk_iq_tb_cycle_t cyc);
    return cyc.flush || (cyc.br.valid && cyc.br.mispredict && mask[cyc.br.br_tag]);
  endfunction

  function string str();
    return $sformatf(
        "op %0d (%s %s pdst %0d%s mask %b)",
        id,
        uop.op.name(),
        uop.fu.name(),
        uop.pdst,
        uop.rd_fp ? "f" : "",
        mask
    );
  endfunction
endclass
