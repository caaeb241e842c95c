// wk_ren_stim: random decode groups. Every field starts random (rename and dispatch must pass
// through what they do not own and overwrite what they do), then the operation, registers and
// routing are set for the op kind drawn by the phase's weights.
class wk_ren_stim;
  typedef enum int unsigned {
    K_ALU,
    K_FP,
    K_CROSS,
    K_LOAD,
    K_STORE,
    K_ATOMIC,
    K_BRANCH,
    K_JALR,
    K_JAL,
    K_SERIALIZE,
    K_NONE
  } kind_e;

  wk_ren_phase_t ph;

  function kind_e pick_kind();
    int unsigned w[11] = '{
        ph.w_alu,
        ph.w_fp,
        ph.w_cross,
        ph.w_load,
        ph.w_store,
        ph.w_atomic,
        ph.w_branch,
        ph.w_jalr,
        ph.w_jal,
        ph.w_serialize,
        ph.w_none
    };
    int unsigned total = 0;
    int unsigned r;
    foreach (w[i]) total += w[i];
    r = $urandom_range(total - 1);
    foreach (w[i]) begin
      if (r < w[i]) return kind_e'(i);
      r -= w[i];
    end
    return K_ALU;
  endfunction

  function logic [4:0] reg_pick();
    return 5'($urandom_range(ph.reg_pool - 1));
  endfunction

  function wk_uop_t random_uop();
    bit [$bits(wk_uop_t)+31:0] bits;
    for (int unsigned i = 0; i < $bits(wk_uop_t); i += 32) bits[i+:32] = $urandom();
    return wk_uop_t'(bits[$bits(wk_uop_t)-1:0]);
  endfunction

  function wk_uop_t make_op();
    wk_uop_t u = random_uop();
    kind_e   kind = pick_kind();
    u.serialize = 1'b0;
    u.br_alloc = 1'b0;
    u.exc_valid = 1'b0;
    u.rs1_used = 1'b1;
    u.rs2_used = 1'b0;
    u.rs3_used = 1'b0;
    u.rs1_fp = 1'b0;
    u.rs2_fp = 1'b0;
    u.rs3_fp = 1'b0;
    u.rd_fp = 1'b0;
    u.rd_we = 1'b1;
    u.lrs1 = reg_pick();
    u.lrs2 = reg_pick();
    u.lrs3 = reg_pick();
    u.ldst = reg_pick();
    u.iq = IQ_INT;
    case (kind)
      K_ALU: begin
        u.op = OP_ADD;
        u.fu = FU_ALU;
        u.rs2_used = pct(70);
      end
      K_FP: begin
        u.op = OP_FMADD;
        u.fu = FU_FPU;
        u.iq = IQ_FP;
        u.rs1_fp = 1'b1;
        u.rs2_fp = 1'b1;
        u.rs3_fp = 1'b1;
        u.rs2_used = 1'b1;
        u.rs3_used = pct(50);
        u.rd_fp = 1'b1;
      end
      K_CROSS: begin
        u.fu = FU_FPU;
        u.iq = IQ_FP;
        if (pct(50)) begin
          u.op = OP_FMV_F2X;
          u.rs1_fp = 1'b1;
        end else begin
          u.op = OP_FMV_X2F;
          u.rd_fp = 1'b1;
        end
      end
      K_LOAD: begin
        u.op = pct(80) ? OP_LOAD : OP_LOADU;
        u.fu = FU_LSU;
        u.iq = IQ_MEM;
        u.rd_fp = pct(30);
      end
      K_STORE: begin
        u.op = OP_STORE;
        u.fu = FU_LSU;
        u.iq = IQ_MEM;
        u.rd_we = 1'b0;
        u.rs2_used = 1'b1;
        u.rs2_fp = pct(30);
      end
      K_ATOMIC: begin
        u.fu = FU_LSU;
        u.iq = IQ_MEM;
        case ($urandom_range(
            3
        ))
          0: u.op = OP_LR;
          1: u.op = OP_SC;
          2: u.op = OP_AMOADD;
          default: begin
            u.op = OP_SFENCE;
            u.rd_we = 1'b0;
            u.serialize = 1'b1;
          end
        endcase
        u.rs2_used = (u.op != OP_LR);
      end
      K_BRANCH: begin
        u.op = OP_BNE;
        u.fu = FU_BRU;
        u.rd_we = 1'b0;
        u.rs2_used = 1'b1;
        u.br_alloc = 1'b1;
      end
      K_JALR: begin
        u.op = OP_JALR;
        u.fu = FU_BRU;
        u.br_alloc = 1'b1;
        if (pct(60)) u.ldst = 5'd1;
      end
      K_JAL: begin
        u.op = OP_JAL;
        u.fu = FU_BRU;
        u.rs1_used = 1'b0;
        u.ldst = 5'd1;
      end
      K_SERIALIZE: begin
        u.serialize = 1'b1;
        if (pct(60)) begin
          u.op = OP_CSRRW;
          u.fu = FU_CSR;
        end else begin
          u.op = OP_FENCE;
          u.fu = FU_NONE;
          u.iq = IQ_NONE;
          u.rd_we = 1'b0;
        end
      end
      default: begin
        u.op = OP_NOP;
        u.fu = FU_NONE;
        u.iq = IQ_NONE;
        u.rd_we = 1'b0;
        u.exc_valid = pct(20);
      end
    endcase
    if (ph.avoid_x0 && u.ldst == 5'd0) u.ldst = 5'd1;
    // The decoder never sets rd_we for integer x0; now and then it is set anyway, to see that
    // rename never allocates for it.
    if (u.rd_we && !u.rd_fp && u.ldst == 5'd0 && !pct(10)) u.rd_we = 1'b0;
    return u;
  endfunction

  // A group of n ops (1..DECODE_W)
  function void make_group(output wk_uop_t g[DECODE_W], output int unsigned n);
    n = pct(ph.p_full_group) ? DECODE_W : $urandom_range(DECODE_W, 1);
    for (int unsigned k = 0; k < DECODE_W; k++) g[k] = make_op();
  endfunction
endclass
