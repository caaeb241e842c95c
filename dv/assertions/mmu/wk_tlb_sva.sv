// wk_tlb_sva: checker bound into wk_tlb. At most one entry matches a lookup; the pseudo-LRU
// victim is one-hot; the walk request holds its payload until accepted (a generation advance
// withdraws it); an answer comes only while a walk is outstanding; the busy output is high
// exactly while a miss is outstanding.
module wk_tlb_sva
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned PORTS   = 1,
    parameter int unsigned REQ_BIT = 0
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input wk_tlb_req_t  [  PORTS-1:0]              req_i,
    input logic         [  PORTS-1:0][ENTRIES-1:0] hit,
    input logic         [ENTRIES-1:0]              victim,
    input logic                                    walk_valid_o,
    input wk_walk_req_t                            walk_req_o,
    input logic                                    walk_ready_i,
    input logic                                    ans_valid_i,
    input wk_walk_ans_t                            ans_i,
    input logic                                    gen_adv_i,
    input logic         [        1:0]              ms_q,
    input logic                                    busy_o
);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_hit_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[p].valid |-> $onehot0(hit[p]));
  end

  a_victim_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(victim));

  a_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid_o && !walk_ready_i && !gen_adv_i |=> walk_valid_o && $stable(
      walk_req_o
  ));

  // MS_WAIT = 2: an answer for this TLB only while its walk is in flight
  a_ans_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ans_valid_i && ans_i.dest[REQ_BIT] |-> (ms_q == 2'd2));

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == (ms_q != 2'd0));

endmodule
