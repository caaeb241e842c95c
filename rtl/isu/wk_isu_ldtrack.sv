// wk_isu_ldtrack: the loads of the memory port in M2 and M3, for speculative load wakeup.
// A load (OP_LOAD, OP_LOADU) with rd_we leaving M1 in cycle c is in M2 in c+1, where it wakes
// its dependents (wakeup bus 3, shadow bit 1: its resolution is next cycle), and in M3 in c+2,
// where it resolves: confirmed by lsu_isu_load_spec_i valid with hit, cancelled otherwise.
// A cancel makes every holder of shadow bit 0 drop or replay its op and sets the load's
// destination busy again. Both stages are killed by mask and flush; the resolution itself
// comes from the registered M3 copy and the LSU report only (a kill in the same cycle does not
// change it: everything that depends on a killed load is killed too).
module wk_isu_ldtrack
  import wk_pkg::*;
  import wk_isu_pkg::*;
(
    input  logic           clk_i,            // clock
    input  logic           rst_ni,           // reset, active low
    // Memory port at M1
    input  wk_exec_req_t   m1_req_i,         // the op sent to the LSU (kills applied)
    // Recovery
    input  wk_br_update_t  br_update_i,      // mask clear, kill
    input  logic           flush_i,          // kill everything
    // LSU report at M3
    input  wk_load_spec_t  load_spec_i,      // hit or miss of the load in M3
    // Outputs
    output wk_isu_wakeup_t wakeup_o,         // speculative wakeup (M2)
    output logic           ld_cancel_o,      // the load resolving in this cycle cancels
    output wk_isu_tag_t    ld_cancel_tag_o,  // its destination
    output logic           m2_valid_o,       // a load is in M2
    output logic           m3_valid_o,       // a load is in M3 (resolves in this cycle)
    output wk_isu_tag_t    m3_tag_o          // its destination
);

  logic        m2_valid_q;
  logic        m3_valid_q;
  wk_isu_tag_t m2_tag_q;
  wk_isu_tag_t m3_tag_q;
  wk_br_mask_t m2_mask_q;

  logic        m2_load;
  logic        m3_load;

  assign m2_load = m1_req_i.valid && is_spec_load(m1_req_i.uop.op) && m1_req_i.uop.rd_we;
  assign m3_load = m2_valid_q && !op_kill(m2_mask_q, br_update_i, flush_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m2_load;
      m3_valid_q <= m3_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2_load) begin
      m2_tag_q.fp <= m1_req_i.uop.rd_fp;
      m2_tag_q.preg <= m1_req_i.uop.pdst;
      m2_mask_q <= m1_req_i.uop.br_mask;
    end
    if (m3_load) m3_tag_q <= m2_tag_q;
  end

  always_comb begin
    wakeup_o.valid = m2_valid_q;
    wakeup_o.fp = m2_tag_q.fp;
    wakeup_o.pdst = m2_tag_q.preg;
    wakeup_o.shadow = 2'b10;
  end

  assign ld_cancel_o = m3_valid_q && !(load_spec_i.valid && load_spec_i.hit);
  assign ld_cancel_tag_o = m3_tag_q;
  assign m2_valid_o = m2_valid_q;
  assign m3_valid_o = m3_valid_q;
  assign m3_tag_o = m3_tag_q;

  // The operands of the memory op are the LSU's; the report's tag is checked by the checker.
  logic unused_fields;
  assign unused_fields = ^{m1_req_i, load_spec_i};

endmodule
