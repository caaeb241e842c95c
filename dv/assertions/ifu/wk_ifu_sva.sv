// wk_ifu_sva: checker of the fetch unit's interfaces (doc/ifu.rst, handshakes and redirects).
// Bound into every wk_ifu by wk_ifu_bind.sv. The properties on inputs check the FTQ and bus
// interface side of the valid/ready rules; the others check the fetch unit.
module wk_ifu_sva
  import wk_pkg::*;
#(
    parameter int unsigned DECODE_W = wk_cfg_pkg::DECODE_W
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            ftq_ifu_req_valid_i,
    input wk_fetch_req_t                   ftq_ifu_req_i,
    input logic                            ifu_ftq_req_ready_o,
    input logic                            ftq_ifu_pf_valid_i,
    input wk_prefetch_req_t                ftq_ifu_pf_i,
    input logic                            ifu_ftq_pf_ready_o,
    input logic                            ftq_ifu_squash_valid_i,
    input wk_resteer_t                     ifu_ftq_resteer_o,
    input wk_flush_t                       rob_flush_i,
    input wk_br_update_t                   exu_br_update_i,
    input logic             [DECODE_W-1:0] ifu_dec_valid_o,
    input wk_fetch_insn_t   [DECODE_W-1:0] ifu_dec_insn_o,
    input logic                            dec_ifu_ready_i,
    input logic                            ic_biu_rd_valid_o,
    input logic                            biu_ic_rd_ready_i,
    input wk_line_rd_req_t                 ic_biu_rd_req_o
);

  logic kill;
  assign kill = rob_flush_i.valid || (exu_br_update_i.valid && exu_br_update_i.mispredict)
                || ftq_ifu_squash_valid_i || ifu_ftq_resteer_o.valid;

  // The FTQ keeps a request (the same block; an override may still correct its predicted
  // branch until it is taken) until taken, unless a redirect removes it: a
  // flush, mispredict or resteer in the same cycle, or the squash that follows an override of
  // a block fetch holds (the FTQ drops its requests in the squash cycle, or in the resteer
  // cycle that withholds that squash). A prefetch probe is a hint: the FTQ moves or withdraws
  // it whenever demand fetch or an override passes it, so it has no such rule.
  logic removed;
  assign removed = ftq_ifu_squash_valid_i || ifu_ftq_resteer_o.valid;
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ftq_ifu_req_valid_i && !ifu_ftq_req_ready_o && !kill
                   |=> removed || (ftq_ifu_req_valid_i && $stable(
      {ftq_ifu_req_i.ftq_idx, ftq_ifu_req_i.start_pc}
  )));
  // No block is taken in a redirect cycle.
  a_no_take_on_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |-> !ifu_ftq_req_ready_o);
  a_br_off_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ftq_ifu_req_valid_i && ftq_ifu_req_i.br_valid
                   |-> ftq_ifu_req_i.br_off >= ftq_ifu_req_i.start_pc[4:1]);

  // Line reads: held with a stable payload until taken.
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ic_biu_rd_valid_o && !biu_ic_rd_ready_i
                   |=> ic_biu_rd_valid_o && $stable(
      ic_biu_rd_req_o
  ));
  a_rd_instr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ic_biu_rd_valid_o |-> ic_biu_rd_req_o.instr);

  // Decode group: contiguous, and a valid slot stays with its instruction until taken.
  for (genvar k = 1; k < DECODE_W; k++) begin : g_contig
    a_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ifu_dec_valid_o[k] |-> ifu_dec_valid_o[k-1]);
  end
  for (genvar k = 0; k < DECODE_W; k++) begin : g_stable
    a_group_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ifu_dec_valid_o[k] && !dec_ifu_ready_i && !kill
                     |=> (ifu_dec_valid_o[k] && $stable(
        ifu_dec_insn_o[k]
    )) || rob_flush_i.valid || ftq_ifu_squash_valid_i ||
        (exu_br_update_i.valid && exu_br_update_i.mispredict));
  end
  a_no_group_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rob_flush_i.valid || (exu_br_update_i.valid && exu_br_update_i.mispredict)
                   |-> ifu_dec_valid_o == '0);

  // Resteer: a one-cycle pulse with exactly one BTB action.
  a_resteer_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ifu_ftq_resteer_o.valid |=> !ifu_ftq_resteer_o.valid);
  a_resteer_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ifu_ftq_resteer_o.valid
                   |-> ifu_ftq_resteer_o.btb_write != ifu_ftq_resteer_o.btb_inval);
  a_resteer_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ifu_ftq_resteer_o.valid |-> !ifu_ftq_resteer_o.pc[0]);

endmodule
