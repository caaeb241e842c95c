// wk_isu_pipe: the RR and EX1 stages of one issue port.
// An op issued in cycle t (I1) is in the RR register in t+1: its tags address the register
// file (rr_tag_o to rr_data_i, combinational) and each operand takes a result bus of t+1 that
// carries its register (the write of that cycle is not yet in the file). In t+2 the op is in
// the EX1 register and req_o presents it with each operand bypassed once more from the buses
// of t+2. An RR op issued in a load's shadow (rr_spec_o) does not enter EX1 when the load
// resolution of t+1 cancels. Both stages drop ops killed by mask or flush and clear resolved
// mask bits; req_o excludes an op killed in its own cycle and carries the cleared mask.
module wk_isu_pipe
  import wk_pkg::*;
  import wk_isu_pkg::*;
#(
    parameter int unsigned OPERANDS = 2
) (
    input  logic                         clk_i,        // clock
    input  logic                         rst_ni,       // reset, active low
    // Issue (I1)
    input  logic                         iss_valid_i,  // op issues
    input  wk_exec_uop_t                 iss_uop_i,    // its payload
    input  wk_isu_tag_t   [OPERANDS-1:0] iss_tag_i,    // its source tags
    input  logic                         iss_spec_i,   // issued in a load shadow
    // Recovery and load resolution (this cycle)
    input  wk_br_update_t                br_update_i,  // mask clear, kill
    input  logic                         flush_i,      // kill everything
    input  logic                         ld_cancel_i,  // load resolution cancels
    // Register read (RR)
    output logic                         rr_valid_o,   // RR register holds an op
    output wk_exec_uop_t                 rr_uop_o,     // its payload
    output wk_isu_tag_t   [OPERANDS-1:0] rr_tag_o,     // read addresses
    output logic                         rr_spec_o,    // issued in a load shadow
    input  wk_xlen_t      [OPERANDS-1:0] rr_data_i,    // register-file values
    // Result buses (RR and EX1 bypass)
    input  wk_wb_t        [   BUS_N-1:0] wb_i,
    // EX1
    output logic                         x1_valid_o,   // EX1 register holds an op
    output wk_exec_uop_t                 x1_uop_o,     // its payload (mask as held)
    output wk_exec_req_t                 req_o         // the op at the unit input
);

  if (OPERANDS < 1 || OPERANDS > OPS_MAX) begin : g_bad_param
    $error("wk_isu_pipe: OPERANDS must be 1 to OPS_MAX");
  end

  // ---------------------------------------------------------------------------------------
  // RR register
  // ---------------------------------------------------------------------------------------
  logic                        rr_valid_q;
  logic                        rr_spec_q;
  wk_exec_uop_t                rr_uop_q;
  wk_isu_tag_t  [OPERANDS-1:0] rr_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_valid_q <= 1'b0;
      rr_spec_q  <= 1'b0;
    end else begin
      rr_valid_q <= iss_valid_i;
      rr_spec_q  <= iss_valid_i && iss_spec_i;
    end
  end

  wk_exec_uop_t rr_uop_d;
  always_comb begin
    rr_uop_d = iss_uop_i;
    rr_uop_d.br_mask = br_mask_clear(iss_uop_i.br_mask, br_update_i);
  end

  always_ff @(posedge clk_i) begin
    if (iss_valid_i) begin
      rr_uop_q <= rr_uop_d;
      rr_tag_q <= iss_tag_i;
    end
  end

  assign rr_valid_o = rr_valid_q;
  assign rr_uop_o   = rr_uop_q;
  assign rr_tag_o   = rr_tag_q;
  assign rr_spec_o  = rr_spec_q;

  // ---------------------------------------------------------------------------------------
  // RR stage: kill, load cancel, bypass from the buses of this cycle
  // ---------------------------------------------------------------------------------------
  logic                    rr_live;
  wk_xlen_t [OPERANDS-1:0] rr_value;

  assign rr_live = rr_valid_q && !op_kill(
      rr_uop_q.br_mask, br_update_i, flush_i
  ) && !(rr_spec_q && ld_cancel_i);

  always_comb begin
    for (int unsigned o = 0; o < OPERANDS; o++) begin
      rr_value[o] = bypass(rr_data_i[o], rr_tag_q[o], wb_i);
    end
  end

  // ---------------------------------------------------------------------------------------
  // EX1 register
  // ---------------------------------------------------------------------------------------
  logic                        x1_valid_q;
  wk_exec_uop_t                x1_uop_q;
  wk_isu_tag_t  [OPERANDS-1:0] x1_tag_q;
  wk_xlen_t     [OPERANDS-1:0] x1_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x1_valid_q <= 1'b0;
    else x1_valid_q <= rr_live;
  end

  wk_exec_uop_t x1_uop_d;
  always_comb begin
    x1_uop_d = rr_uop_q;
    x1_uop_d.br_mask = br_mask_clear(rr_uop_q.br_mask, br_update_i);
  end

  // The payload is loaded for every RR op: a killed or cancelled op leaves x1_valid_q low, so
  // the late load resolution drives the valid flop only, not the enables of the operand flops.
  always_ff @(posedge clk_i) begin
    if (rr_valid_q) begin
      x1_uop_q   <= x1_uop_d;
      x1_tag_q   <= rr_tag_q;
      x1_value_q <= rr_value;
    end
  end

  assign x1_valid_o = x1_valid_q;
  assign x1_uop_o   = x1_uop_q;

  // ---------------------------------------------------------------------------------------
  // EX1 stage: bypass from the buses of this cycle, kill of this cycle
  // ---------------------------------------------------------------------------------------
  always_comb begin
    wk_xlen_t [OPS_MAX-1:0] value;
    value = '0;
    for (int unsigned o = 0; o < OPERANDS; o++) begin
      value[o] = bypass(x1_value_q[o], x1_tag_q[o], wb_i);
    end
    req_o.valid = x1_valid_q && !op_kill(x1_uop_q.br_mask, br_update_i, flush_i);
    req_o.uop = x1_uop_q;
    req_o.uop.br_mask = br_mask_clear(x1_uop_q.br_mask, br_update_i);
    req_o.rs1 = value[0];
    req_o.rs2 = value[1];
    req_o.rs3 = value[2];
  end

endmodule
