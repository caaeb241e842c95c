// wk_mmu_ptw_sva: checker bound into wk_mmu_ptw. The PTE read holds its address until accepted
// and has at most one read outstanding; a response arrives only for an outstanding read; an
// idle walker has no read outstanding and offers nothing; an answer is valid for one cycle and
// never from a stale walk; a walk-cache fill is never from a stale walk.
module wk_mmu_ptw_sva
  import wk_pkg::*;
  import wk_mmu_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      rd_valid_o,
    input wk_paddr_t rd_paddr_o,
    input logic      rd_ready_i,
    input logic      rsp_valid_i,
    input logic      ans_valid_o,
    input logic      wc_fill_o,
    input logic      stale,
    input logic      busy_o
);

  logic out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_q <= 1'b0;
    else if (rd_valid_o && rd_ready_i) out_q <= 1'b1;
    else if (rsp_valid_i) out_q <= 1'b0;
  end

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_paddr_o
  ));
  a_rd_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> !out_q);
  a_rsp_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> out_q);
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> !out_q && !rd_valid_o);
  a_ans_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid_o |=> !ans_valid_o);
  a_ans_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid_o |-> !stale);
  a_wc_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wc_fill_o |-> !stale);

endmodule
