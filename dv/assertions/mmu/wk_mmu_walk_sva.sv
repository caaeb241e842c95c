// wk_mmu_walk_sva: checker of one walker's request, merge, walk-cache and answer handshakes,
// bound into wk_mmu_ptw on its ports. A request is offered only to a ready (idle) walker, with
// a requester and a start level of 2 (satp.PPN) or 0 (walk-cache pointer); a merge adds a
// requester only to a walk in flight that offers merging, and only while the walker is busy;
// a PTE read is 8-byte aligned, known, and only within a walk; a walk-cache fill never comes
// with a PTE response that carries a bus error; an answer names a requester, comes only while
// busy and at most once per walk (one request, at most one answer).
module wk_mmu_walk_sva
  import wk_pkg::*;
  import wk_mmu_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid_i,
    input logic         [N_REQ-1:0] req_dest_i,
    input logic         [      1:0] req_level_i,
    input logic                     req_ready_o,
    input logic         [N_REQ-1:0] merge_i,
    input logic                     mergeable_o,
    input logic                     rd_valid_o,
    input wk_paddr_t                rd_paddr_o,
    input logic                     rsp_valid_i,
    input wk_dev_rsp_t              rsp_i,
    input logic                     wc_fill_o,
    input logic                     ans_valid_o,
    input wk_walk_ans_t             ans_o,
    input logic                     busy_o
);

  // A walk taken and not yet answered (a stale walk stays here until the next request)
  logic walk_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) walk_q <= 1'b0;
    else if (req_valid_i && req_ready_o) walk_q <= 1'b1;
    else if (ans_valid_o) walk_q <= 1'b0;
  end

  a_req_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_ready_o);
  a_req_dest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> (req_dest_i != '0));
  a_req_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> (req_level_i == 2'd2) || (req_level_i == 2'd0));
  a_merge_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (merge_i != '0) |-> busy_o && mergeable_o && !req_valid_i);
  a_mergeable_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mergeable_o |-> busy_o);
  a_rd_align :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> (rd_paddr_o[2:0] == 3'd0));
  a_rd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> !$isunknown(rd_paddr_o));
  a_rd_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> walk_q && busy_o);
  // A fill in the cycle of a PTE response is never from one with a bus error (a fill from
  // another source of the PTE, such as a D-cache walker port, is not checked here)
  a_wc_fill_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wc_fill_o && rsp_valid_i |-> !rsp_i.err);
  a_ans_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid_o |-> walk_q && busy_o);
  a_ans_dest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid_o |-> (ans_o.dest != '0));

endmodule
