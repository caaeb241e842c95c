// wk_core_pmu_sva: checker of the clock gating at the top level (doc/pmu.rst), bound into
// wk_core and sampled on the free-running core clock: work never reaches a unit on an edge
// its gate blocks, and no gated unit has work in light idle or in the stopped state.
module wk_core_pmu_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic gated_q,    // light idle or stopped, gates closed this cycle
    input logic lsq_en,     // LQ/SQ gate enable
    input logic lsq_write,  // dispatch writes the LQ or SQ at the end of this cycle
    input logic fpu_busy,
    input logic pf_busy,
    input logic mmu_busy,
    input logic lsq_busy
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_lsq_write_clocked :
  assert property (lsq_write |-> lsq_en)
  else $error("wk_core: dispatch writes the LQ/SQ on an edge its gate blocks");
  a_idle_no_work :
  assert property (gated_q |-> !fpu_busy && !pf_busy && !mmu_busy && !lsq_busy)
  else $error("wk_core: a gated unit has work in light idle or the stopped state");

endmodule
