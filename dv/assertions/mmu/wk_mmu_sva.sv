// wk_mmu_sva: checker bound into wk_mmu. The arbiter grants one requester, only one that
// requests, and only when the L2 TLB's compare stage can take it; an L2 miss that leaves the
// compare stage goes to exactly one walker (a merge or one allocation), only to a free one;
// each TLB receives at most one answer per cycle; no lookup or walk starts and no answer is
// delivered in a generation-advance cycle, and a walk that saw any number of advances since
// its allocation neither answers nor takes a merge (the generation rule, followed here on the
// MMU's own clock, not the walkers' gated one); the walkers' clock enable is low only with
// every walker idle, no TLB miss outstanding and no lookup in flight.
module wk_mmu_sva
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned N_WALK = 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic         [ N_REQ-1:0] tlb_req_valid,
    input logic         [ N_REQ-1:0] arb_gnt,
    input logic                      s1_valid_q,
    input logic                      s1_miss,
    input logic                      s1_move,
    input logic                      l2_hit_ans,
    input logic         [ N_REQ-1:0] s1_dest_q,
    input logic         [N_WALK-1:0] alloc,
    input logic         [N_WALK-1:0] gnt_merge,
    input logic         [N_WALK-1:0] ptw_ready,
    input logic         [N_WALK-1:0] ptw_ans_valid,
    input wk_walk_ans_t [N_WALK-1:0] ptw_ans,
    input logic         [ N_REQ-1:0] tlb_ans_valid,
    input logic         [N_WALK-1:0] ptw_busy,
    input logic         [ N_REQ-1:0] tlb_busy,
    input logic                      gen_adv,
    input logic                      mmu_pmu_busy_o
);

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_gnt));
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (arb_gnt & ~tlb_req_valid) == '0);
  a_gnt_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (arb_gnt != '0) |-> s1_move);
  a_miss_one_walker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_miss && s1_move |-> $onehot(
      alloc | gnt_merge
  ) && ((alloc & gnt_merge) == '0));
  a_alloc_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc != '0) |-> s1_miss);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc & ~ptw_ready) == '0);
  a_no_start_on_adv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gen_adv |-> (arb_gnt == '0) && (alloc == '0));
  a_no_ans_on_adv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_adv |-> (tlb_ans_valid == '0));

  // Per walker: a generation advance came since the walk was allocated (an advance in the
  // allocation cycle counts)
  logic [N_WALK-1:0] adv_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) adv_seen_q <= '0;
    else adv_seen_q <= (adv_seen_q & ~alloc) | {N_WALK{gen_adv}};
  end

  for (genvar w = 0; w < N_WALK; w++) begin : g_walk
    a_stale_no_ans :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ptw_ans_valid[w] |-> !adv_seen_q[w] && !gen_adv);
    a_stale_no_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gnt_merge[w] && s1_miss |-> !adv_seen_q[w]);
  end

  for (genvar t = 0; t < N_REQ; t++) begin : g_tlb
    logic [N_WALK:0] to_t;
    for (genvar w = 0; w < N_WALK; w++) begin : g_w
      assign to_t[w] = ptw_ans_valid[w] && ptw_ans[w].dest[t];
    end
    assign to_t[N_WALK] = l2_hit_ans && s1_dest_q[t];
    a_one_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(to_t));
  end

  a_busy_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mmu_pmu_busy_o |-> (ptw_busy == '0) && (tlb_busy == '0) && !s1_valid_q);

endmodule
