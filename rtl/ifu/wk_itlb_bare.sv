// wk_itlb_bare: instruction translation port in Bare mode, with the timing of a TLB lookup.
// A lookup presented with lookup_valid_i in cycle t (F1) gives its result in t+1 (F2) and
// holds it until the next lookup. Bare: the physical address is vaddr[55:0]; a fault is
// reported when vaddr[63:56] is not zero or the line is outside the cacheable regions of the
// PMA table (fetch from device memory is an access fault). It never misses. A Sv39 ITLB
// replaces this module with the same ports (miss_o then stalls F2 and starts a walk).
module wk_itlb_bare
  import wk_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // Lookup (F1)
    input  logic          lookup_valid_i,  // translate lookup_vaddr_i at this edge
    input  wk_vaddr_t     lookup_vaddr_i,
    input  wk_csr_state_t csr_state_i,     // privilege and satp (used once Sv39 is built)
    // Result (F2)
    output wk_paddr_t     paddr_o,         // physical address
    output logic          fault_o,         // instruction access fault
    output wk_exc_cause_e fault_cause_o,
    output logic          miss_o           // no translation yet (never in Bare mode)
);

  localparam int unsigned HighW = VADDR_W - PADDR_W;

  wk_paddr_t paddr_q;
  logic fault_q;
  logic fault_f1;

  assign fault_f1 = (lookup_vaddr_i[VADDR_W-1:PADDR_W] != {HighW{1'b0}}) || !pma_cacheable(
      lookup_vaddr_i[PADDR_W-1:0]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else if (lookup_valid_i) begin
      fault_q <= fault_f1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) paddr_q <= lookup_vaddr_i[PADDR_W-1:0];
  end

  assign paddr_o = paddr_q;
  assign fault_o = fault_q;
  assign fault_cause_o = EXC_INSN_ACCESS;
  assign miss_o = 1'b0;

  logic unused_csr;
  assign unused_csr = ^csr_state_i;

endmodule
