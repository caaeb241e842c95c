// wk_core_pmu_sva: checker of the clock gating at the top level (doc/pmu.rst), bound into
// wk_core and sampled on the free-running core clock: work never reaches a unit on an edge
// its gate blocks; no gated unit has work inside its domain in light idle or in the stopped
// state, and no gated requester holds a request toward the bus interface then. The one
// exception is a prefetch trigger that the prediction unit raised at the edge that closed the
// gates: the frozen prediction unit holds it, unchanged, at the prefetcher's input, and in
// the first cycle with the gates open again it is still there with the prefetcher's enable
// high, so the edge that ends that cycle takes it. +pmu_held_trig_min=N fails a run with
// fewer than N gated stretches that began with such a trigger.
module wk_core_pmu_sva
  import wk_bpu_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            gated_q,       // light idle or stopped, gates closed this cycle
    input logic            lsq_en,        // LQ/SQ gate enable
    input logic            lsq_write,     // dispatch writes the LQ or SQ at the end of this cycle
    input logic            fpu_busy,
    input logic            pf_en,         // prefetcher gate enable
    input logic            pf_trig,       // an enabled trigger at the prefetcher's input
    input wk_bpu_pf_trig_t pf_trig_data,
    input logic            pf_work,       // the prefetcher's own stages, queue or engine hold work
    input logic            mmu_busy,
    input logic            lsq_busy,
    input logic            bus_req        // a gated requester's request toward the bus interface
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_lsq_write_clocked :
  assert property (lsq_write |-> lsq_en)
  else $error("wk_core: dispatch writes the LQ/SQ on an edge its gate blocks");
  a_idle_no_work :
  assert property (gated_q |-> !fpu_busy && !pf_work && !mmu_busy && !lsq_busy)
  else $error("wk_core: a gated unit has work in light idle or the stopped state");
  a_idle_no_bus_req :
  assert property (gated_q |-> !bus_req)
  else $error("wk_core: a gated requester holds a bus request in light idle or the stopped state");
  // The prediction unit is frozen while the gates are closed: the trigger at the prefetcher's
  // input neither appears nor changes after the first gated cycle.
  a_idle_trig_held :
  assert property ((gated_q && $past(
      gated_q
  )) |-> (pf_trig == $past(
      pf_trig
  )) && (!pf_trig || $stable(
      pf_trig_data
  )))
  else $error("wk_core: the prefetch trigger changed while the gates are closed");
  // ... and the prefetcher takes it at the first edge with the gates open.
  a_wake_takes_trig :
  assert property (($fell(gated_q) && $past(pf_trig)) |-> pf_trig && $stable(pf_trig_data) && pf_en)
  else $error("wk_core: a prefetch trigger held through idle was not taken at the wake");

  // Gated stretches that began with a trigger held at the prefetcher's input.
  int unsigned held_trig_entries = 0;
  int unsigned held_trig_min;
  logic        gated_prev = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && gated_q && !gated_prev && pf_trig) held_trig_entries++;
    gated_prev <= rst_ni && gated_q;
  end

  initial begin
    if (!$value$plusargs("pmu_held_trig_min=%d", held_trig_min)) held_trig_min = 0;
  end

  final begin
    if (held_trig_min != 0) begin
      $display("[pmu] %0d gated stretches began with a prefetch trigger held (at least %0d)",
               held_trig_entries, held_trig_min);
      if (held_trig_entries < held_trig_min) begin
        $error("wk_core: fewer gated stretches with a held prefetch trigger than asked for");
      end
    end
  end

endmodule
