// wk_csr_sva: checker for the CSR file. Privilege and MPP never hold the reserved value 2; a
// trap never coincides with a CSR write, mret or sret; xepc bit 0 and xtvec bit 1 stay zero;
// mie, mideleg and medeleg hold only their writable bits; the bus-error interrupt is the pending
// bit or a deferred error; the bus-error record holds still between the read of a write of
// wkbuserr and its write; a held write exists only between the CSR op's execution and its
// commit or a flush. Bound into wk_csr.
module wk_csr_sva
  import wk_pkg::*;
  import wk_rob_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input wk_priv_e                    priv_q,
    input logic     [             1:0] mpp_q,
    input logic                        mepc_bit0_q,
    input logic                        sepc_bit0_q,
    input logic                        mtvec_bit1_q,
    input logic                        stvec_bit1_q,
    input logic     [            11:0] mie_q,
    input logic     [            11:0] mideleg_q,
    input wk_xlen_t                    medeleg_q,
    input logic                        trap_valid_i,
    input logic     [RETIRE_CNT_W-1:0] retired_i,
    input logic                        csr_commit_i,
    input logic                        mret_i,
    input logic                        sret_i,
    input logic                        flush_i,
    input logic                        hw_valid_q,
    input logic                        hw_capture,
    input logic                        buserr_pending_q,
    input logic                        buserr_def_valid_q,
    input logic                        buserr_defer,
    input logic     [            63:0] buserr_status,
    input logic     [            63:0] buserr_addr,
    input logic                        bus_error_irq_o
);

  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off); a_priv_legal :
  assert property ((2'(priv_q) != 2'd2) && (mpp_q != 2'd2));

  a_trap_exclusive :
  assert property (trap_valid_i |-> !csr_commit_i && !mret_i && !sret_i && (retired_i == '0));

  a_xret_exclusive :
  assert property (!(mret_i && sret_i));

  a_epc_aligned :
  assert property (!mepc_bit0_q && !sepc_bit0_q);

  a_tvec_mode :
  assert property (!mtvec_bit1_q && !stvec_bit1_q);

  a_writable_bits :
  assert property (((mie_q & ~12'hAAA) == '0) && ((mideleg_q & ~12'h222) == '0)
                   && ((medeleg_q & ~64'h000C_B3FF) == '0));

  a_bus_error_irq :
  assert property (bus_error_irq_o == (buserr_pending_q || buserr_def_valid_q));

  a_bus_error_held :
  assert property (buserr_defer |=> $stable(buserr_status) && $stable(buserr_addr));

  // CSR ops are serializing: a new write is never captured while one is held.
  a_one_held_write :
  assert property (hw_capture |-> !hw_valid_q || flush_i);

  a_held_write_dropped_on_flush :
  assert property (flush_i |=> !hw_valid_q);

endmodule
