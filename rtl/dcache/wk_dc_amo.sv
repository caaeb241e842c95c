// wk_dc_amo: AMO ALU of the L1 data cache (stage M4). Combinational: from the old 64-bit word,
// the operand (low bytes) and the operation, the new word to write. A word AMO (size 2) works
// on the 32-bit lane selected by hi_i (address bit 2) and leaves the other lane unchanged.
// One 64-bit add and one 64-bit compare in parallel, then a select: one stage at 2.5 ns.
module wk_dc_amo
  import wk_pkg::*;
(
    input  wk_op_e   op_i,
    input  logic     word_i,     // 32-bit AMO (size 2)
    input  logic     hi_i,       // upper lane of the word (address bit 2)
    input  wk_xlen_t old_i,      // the word read at M3
    input  wk_xlen_t operand_i,  // rs2 value
    output wk_xlen_t new_o
);

  wk_xlen_t        a;  // old value, the lane sign- or zero-extended as the compare needs
  wk_xlen_t        b;
  wk_xlen_t        sum;
  wk_xlen_t        res;
  logic            lt_signed;
  logic            lt_unsigned;
  logic     [31:0] lane;
  logic            unsigned_cmp;

  assign lane = hi_i ? old_i[63:32] : old_i[31:0];
  assign unsigned_cmp = (op_i == OP_AMOMINU) || (op_i == OP_AMOMAXU);

  always_comb begin
    if (word_i) begin
      a = {{32{lane[31] & ~unsigned_cmp}}, lane};
      b = {{32{operand_i[31] & ~unsigned_cmp}}, operand_i[31:0]};
    end else begin
      a = old_i;
      b = operand_i;
    end
  end

  assign sum = a + b;
  assign lt_unsigned = a < b;
  assign lt_signed = $signed(a) < $signed(b);

  always_comb begin
    case (op_i)
      OP_AMOSWAP: res = b;
      OP_AMOADD:  res = sum;
      OP_AMOXOR:  res = a ^ b;
      OP_AMOAND:  res = a & b;
      OP_AMOOR:   res = a | b;
      OP_AMOMIN:  res = lt_signed ? a : b;
      OP_AMOMAX:  res = lt_signed ? b : a;
      OP_AMOMINU: res = lt_unsigned ? a : b;
      OP_AMOMAXU: res = lt_unsigned ? b : a;
      default:    res = b;
    endcase
  end

  always_comb begin
    if (!word_i) new_o = res;
    else if (hi_i) new_o = {res[31:0], old_i[31:0]};
    else new_o = {old_i[63:32], res[31:0]};
  end

endmodule
