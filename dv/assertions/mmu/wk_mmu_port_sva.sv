// wk_mmu_port_sva: checker of wk_mmu's PTE read ports (mmu_biu_walk_*, one per walker) on the
// free-running clock, bound into wk_mmu. A read request holds its address until accepted and
// is 8-byte aligned; each port has at most one read outstanding and a response only for an
// outstanding read; the walkers' clock enable (mmu_pmu_busy_o) is high while any read is
// requested or outstanding, so that a gated walker clock never loses a PTE response.
module wk_mmu_port_sva
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned N_WALK = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic      [N_WALK-1:0] mmu_biu_walk_valid_o,
    input logic      [N_WALK-1:0] biu_mmu_walk_ready_i,
    input wk_paddr_t [N_WALK-1:0] mmu_biu_walk_paddr_o,
    input logic      [N_WALK-1:0] biu_mmu_walk_valid_i,
    input logic                   mmu_pmu_busy_o
);

  for (genvar w = 0; w < N_WALK; w++) begin : g_walk
    logic out_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) out_q <= 1'b0;
      else if (mmu_biu_walk_valid_o[w] && biu_mmu_walk_ready_i[w]) out_q <= 1'b1;
      else if (biu_mmu_walk_valid_i[w]) out_q <= 1'b0;
    end

    a_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mmu_biu_walk_valid_o[w] && !biu_mmu_walk_ready_i[w] |=> mmu_biu_walk_valid_o[w] &&
        $stable(
        mmu_biu_walk_paddr_o[w]
    ));
    a_align :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mmu_biu_walk_valid_o[w] |-> (mmu_biu_walk_paddr_o[w][2:0] == 3'd0));
    a_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mmu_biu_walk_valid_o[w] |-> !out_q);
    a_rsp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) biu_mmu_walk_valid_i[w] |-> out_q);
    a_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mmu_biu_walk_valid_o[w] || out_q |-> mmu_pmu_busy_o);
  end

endmodule
