// wk_alu: integer ALU for the RV64I register and immediate operations and their W forms.
// Combinational, in EX1: result_o is registered onto the result bus by wk_exu (latency 1).
// Second operand: rs2 when uop.rs2_used, else the sign-extended immediate. OP_LUI passes the
// immediate. With uop.word the operation works on 32 bits, shifts take shamt[4:0] and the
// result is sign-extended from bit 31. One 64-bit adder serves ADD, SUB, SLT and SLTU.
module wk_alu
  import wk_pkg::*;
(
    input  wk_exec_uop_t uop_i,    // operation
    input  wk_xlen_t     rs1_i,    // first operand, after the bypass
    input  wk_xlen_t     rs2_i,    // second register operand, after the bypass
    output wk_xlen_t     result_o  // result
);

  localparam int unsigned SHAMT_W = 6;

  wk_xlen_t               imm;
  wk_xlen_t               b;
  logic                   sub;
  logic     [     XLEN:0] sum;  // with carry out for the unsigned compare
  logic                   lt_signed;
  logic                   lt_unsigned;
  logic     [SHAMT_W-1:0] shamt;
  wk_xlen_t               shl;
  wk_xlen_t               shr;
  wk_xlen_t               shr_src;
  wk_xlen_t               result;

  assign imm = {{(XLEN - 32) {uop_i.imm[31]}}, uop_i.imm};
  assign b = uop_i.rs2_used ? rs2_i : imm;
  assign sub = (uop_i.op == OP_SUB) || (uop_i.op == OP_SLT) || (uop_i.op == OP_SLTU);

  // a - b = a + ~b + 1; the carry out is set when a >= b unsigned.
  assign sum = {1'b0, rs1_i} + {1'b0, sub ? ~b : b} + {{XLEN{1'b0}}, sub};
  assign lt_unsigned = !sum[XLEN];
  assign lt_signed = (rs1_i[XLEN-1] != b[XLEN-1]) ? rs1_i[XLEN-1] : sum[XLEN-1];

  // Shifts: W forms shift the low word; SRAW/SRLW first extend it by sign or zero.
  assign shamt = uop_i.word ? {1'b0, b[4:0]} : b[SHAMT_W-1:0];
  always_comb begin
    shr_src = rs1_i;
    if (uop_i.word) begin
      shr_src = (uop_i.op == OP_SRA) ? {{(XLEN - 32) {rs1_i[31]}}, rs1_i[31:0]} :
          {{(XLEN - 32) {1'b0}}, rs1_i[31:0]};
    end
  end
  assign shl = rs1_i << shamt;
  assign shr = (uop_i.op == OP_SRA) ? wk_xlen_t'($signed(shr_src) >>> shamt) : (shr_src >> shamt);

  always_comb begin
    case (uop_i.op)
      OP_ADD, OP_SUB: result = sum[XLEN-1:0];
      OP_SLL: result = shl;
      OP_SLT: result = {{(XLEN - 1) {1'b0}}, lt_signed};
      OP_SLTU: result = {{(XLEN - 1) {1'b0}}, lt_unsigned};
      OP_XOR: result = rs1_i ^ b;
      OP_SRL, OP_SRA: result = shr;
      OP_OR: result = rs1_i | b;
      OP_AND: result = rs1_i & b;
      OP_LUI: result = imm;
      default: result = '0;
    endcase
    if (uop_i.word) result = {{(XLEN - 32) {result[31]}}, result[31:0]};
  end

  assign result_o = result;

  // The ALU reads the operation fields; the rest of the payload passes by it.
  logic unused_uop;
  assign unused_uop = ^uop_i;

endmodule
