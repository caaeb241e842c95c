// wk_ftq_sva: checker for wk_ftq, bound to every instance by wk_ftq_bind.sv.
// Pointer invariants (commit <= fetch <= probe <= tail, at most FTQ_ENTRIES allocated), the
// enqueue, fetch, probe and training handshakes, the override squash output, and the indices
// that the other units send (commit, mispredict, resteer, override): live entries only.
module wk_ftq_sva
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned FTQ_ENTRIES = 16,
    localparam int unsigned PtrW = FTQ_IDX_W + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    // Internal state
    input logic             [PtrW-1:0] head_q,
    input logic             [PtrW-1:0] cmt_q,
    input logic             [PtrW-1:0] fch_q,
    input logic             [PtrW-1:0] pf_q,
    input logic             [PtrW-1:0] tail_q,
    input logic             [PtrW-1:0] cmt_c,
    input logic                        flush_v,
    input logic                        misp_v,
    input logic                        rst_v,
    input logic                        red_v,
    input logic                        ovr_v,
    input logic                        ovr_sq,
    input logic                        enq_we,
    input logic                        corr_v,
    input wk_ftq_idx_t                 corr_idx,
    // Ports
    input logic                        bpu_ftq_enq_valid_i,
    input logic                        ftq_bpu_enq_ready_o,
    input wk_bpu_ovr_t                 bpu_ftq_ovr_i,
    input logic                        ftq_bpu_train_valid_o,
    input wk_bpu_train_t               ftq_bpu_train_o,
    input logic                        bpu_ftq_train_ready_i,
    input logic                        ftq_ifu_fetch_valid_o,
    input wk_fetch_req_t               ftq_ifu_fetch_o,
    input logic                        ifu_ftq_fetch_ready_i,
    input logic                        ftq_ifu_squash_o,
    input wk_ftq_idx_t                 ftq_ifu_squash_idx_o,
    input logic                        ftq_ifu_pf_valid_o,
    input wk_prefetch_req_t            ftq_ifu_pf_o,
    input logic                        ifu_ftq_pf_ready_i,
    input wk_resteer_t                 ifu_ftq_resteer_i,
    input wk_br_update_t               exu_br_update_i,
    input wk_ftq_commit_t              rob_ftq_commit_i
);

  typedef logic [PtrW-1:0] ptr_t;

  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off);

  function automatic ptr_t d(ptr_t p);
    return p - head_q;
  endfunction

  function automatic ptr_t posn(wk_ftq_idx_t idx);
    return head_q + ptr_t'(wk_ftq_idx_t'(idx - head_q[FTQ_IDX_W-1:0]));
  endfunction

  // An index names a live entry: between cmt and tail.
  function automatic logic live(wk_ftq_idx_t idx);
    return (d(posn(idx)) >= d(cmt_q)) && (d(posn(idx)) < d(tail_q));
  endfunction

  // ... that has been sent to the fetch unit.
  function automatic logic sent(wk_ftq_idx_t idx);
    return (d(posn(idx)) >= d(cmt_q)) && (d(posn(idx)) < d(fch_q));
  endfunction

  // ---- Pointer invariants
  a_ptr_order :
  assert property (d(
      cmt_q
  ) <= d(
      fch_q
  ) && d(
      fch_q
  ) <= d(
      pf_q
  ) && d(
      pf_q
  ) <= d(
      tail_q
  ) && 32'(d(
      tail_q
  )) <= FTQ_ENTRIES);

  a_ready_not_full :
  assert property (ftq_bpu_enq_ready_o == (32'(d(tail_q)) < FTQ_ENTRIES));

  a_enq_free_entry :
  assert property (enq_we && corr_v |-> corr_idx != tail_q[FTQ_IDX_W-1:0]);

  a_one_redirect :
  assert property ($onehot0({flush_v, misp_v, rst_v}) && (red_v == (flush_v || misp_v || rst_v)));

  a_ovr_not_in_redirect :
  assert property (ovr_v |-> !red_v);

  // ---- Handshakes
  // A fetch request is withdrawn or changed only by a redirect, an override (P4, or P3 with
  // its branch) or a squash.
  a_fetch_hold :
  assert property (ftq_ifu_fetch_valid_o && !ifu_ftq_fetch_ready_i && !red_v &&
                   !bpu_ftq_ovr_i.valid && !bpu_ftq_ovr_i.p3.ovr |=>
                   ftq_ifu_fetch_valid_o && $stable(
      ftq_ifu_fetch_o
  ));

  // A probe is also withdrawn when the fetch pointer reaches its block.
  a_probe_hold :
  assert property (ftq_ifu_pf_valid_o && !ifu_ftq_pf_ready_i && !red_v && !ovr_sq &&
                   !bpu_ftq_ovr_i.p3.ovr &&
                   !(ftq_ifu_fetch_valid_o && ifu_ftq_fetch_ready_i) |=>
                   ftq_ifu_pf_valid_o && $stable(
      ftq_ifu_pf_o
  ));

  // Committed entries never change: the training message holds until taken.
  a_train_hold :
  assert property (ftq_bpu_train_valid_o && !bpu_ftq_train_ready_i |=>
                   ftq_bpu_train_valid_o && $stable(
      ftq_bpu_train_o
  ));

  a_squash_no_fetch :
  assert property (ftq_ifu_squash_o |-> !ftq_ifu_fetch_valid_o);

  a_squash_refetch :
  assert property (ftq_ifu_squash_o |-> fch_q[FTQ_IDX_W-1:0] == ftq_ifu_squash_idx_o);

  a_squash_one_cycle :
  assert property (ftq_ifu_squash_o |=> !ftq_ifu_squash_o);

  // ---- Indices from the other units
  a_commit_forward :
  assert property (rob_ftq_commit_i.valid |-> d(cmt_c) >= d(cmt_q) && d(cmt_c) <= d(fch_q));

  a_mispredict_live :
  assert property (exu_br_update_i.valid && !flush_v |-> sent(exu_br_update_i.ftq_idx));

  a_resteer_live :
  assert property (ifu_ftq_resteer_i.valid && !flush_v && !misp_v |-> sent(
      ifu_ftq_resteer_i.ftq_idx
  ));

  a_override_live :
  assert property (bpu_ftq_ovr_i.valid && !red_v |-> live(bpu_ftq_ovr_i.ftq_idx));

  a_p3_write_live :
  assert property (bpu_ftq_ovr_i.p3.valid && !red_v |-> live(bpu_ftq_ovr_i.p3.ftq_idx));

  a_no_unknown :
  assert property (!$isunknown(
      {
        ftq_bpu_enq_ready_o,
        ftq_ifu_fetch_valid_o,
        ftq_ifu_pf_valid_o,
        ftq_bpu_train_valid_o,
        ftq_ifu_squash_o
      }
  ));

  logic unused;
  assign unused = ^{bpu_ftq_enq_valid_i};

endmodule
