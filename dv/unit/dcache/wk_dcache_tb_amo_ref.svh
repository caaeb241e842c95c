// wk_dcache_tb_amo_ref: reference of the D-cache's AMO ALU (data cache section, AMO ALU): on the
// 32-bit lane selected by address bit 2 (size 2) or the whole word (size 3), swap, add, xor,
// and, or, signed and unsigned min and max of the old value and the operand, merged into the
// word.
class wk_dcache_tb_amo_ref;
  static function logic [63:0] apply(wk_op_e op, logic [1:0] size, longint unsigned addr,
                                     logic [63:0] old_word, logic [63:0] operand);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    logic [63:0] w;
    bit lane_hi;
    lane_hi = addr[2];
    if (size == 2'd2) begin
      a = lane_hi ? {{32{old_word[63]}}, old_word[63:32]} : {{32{old_word[31]}}, old_word[31:0]};
      b = {{32{operand[31]}}, operand[31:0]};
    end else begin
      a = old_word;
      b = operand;
    end
    case (op)
      OP_AMOSWAP: r = b;
      OP_AMOADD: r = a + b;
      OP_AMOXOR: r = a ^ b;
      OP_AMOAND: r = a & b;
      OP_AMOOR: r = a | b;
      OP_AMOMIN: r = ($signed(a) < $signed(b)) ? a : b;
      OP_AMOMAX: r = ($signed(a) > $signed(b)) ? a : b;
      OP_AMOMINU: r = (size == 2'd2) ? ((a[31:0] < b[31:0]) ? a : b) : ((a < b) ? a : b);
      OP_AMOMAXU: r = (size == 2'd2) ? ((a[31:0] > b[31:0]) ? a : b) : ((a > b) ? a : b);
      default: r = 'x;
    endcase
    w = old_word;
    if (size == 2'd2) begin
      if (lane_hi) w[63:32] = r[31:0];
      else w[31:0] = r[31:0];
    end else begin
      w = r;
    end
    return w;
  endfunction
endclass
