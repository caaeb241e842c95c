// wk_iq_tb_stim: the front end and rename of the issue-queue test. It keeps the physical
// registers (free, live: written or being written, dead: producer killed), the rename
// checkpoints and the ops in flight, and makes each cycle's dispatch group: a random mix of
// every class of the three queues with dependences on recent results, or the directed
// programs of the throughput figures. It never sends a queue more ops than its free count.
class wk_iq_tb_stim;
  localparam int unsigned MinLive = 16;  // registers kept live per file
  localparam int unsigned Recent = 6;  // "recent" sources: the last registers allocated
  localparam byte RegFree = 0;
  localparam byte RegLive = 1;
  localparam byte RegDead = 2;

  wk_iq_tb_phase_t ph;
  byte state_int[INT_PREGS];
  byte state_fp[FP_PREGS];
  wk_preg_t free_int[$];
  wk_preg_t free_fp[$];
  wk_preg_t live_int[$];  // in allocation order
  wk_preg_t live_fp[$];
  int unsigned ckpt_free[$];
  int unsigned ckpt_used[$];  // in allocation order
  wk_iq_tb_op ops[$];  // dispatched ops that a kill or a resolution can reach
  wk_iq_tb_op all_ops[$];
  wk_iq_tb_op phase_ops[$];  // ops of the current phase, for the figures
  int unsigned next_id;
  int unsigned rob_idx;
  // Directed programs
  int unsigned prog_i;
  wk_isu_tag_t chain_tag;
  wk_isu_tag_t burst_tag;
  int unsigned burst_left;
  bit burst_wait;
  int unsigned bursts;
  int unsigned n_dis_resolve;  // an op dispatched with the bit of that cycle's resolution

  function new();
    next_id = 1;
    rob_idx = 0;
    n_dis_resolve = 0;
    reset();
  endfunction

  // State after a reset: 31 integer and 32 FP registers hold committed values.
  function void reset();
    free_int.delete();
    free_fp.delete();
    live_int.delete();
    live_fp.delete();
    for (int unsigned r = 0; r < INT_PREGS; r++) begin
      state_int[r] = ((r >= 1) && (r < 32)) ? RegLive : RegFree;
      if ((r >= 1) && (r < 32)) live_int.push_back(wk_preg_t'(r));
      else if (r >= 32) free_int.push_back(wk_preg_t'(r));
    end
    for (int unsigned r = 0; r < FP_PREGS; r++) begin
      state_fp[r] = (r < 32) ? RegLive : RegFree;
      if (r < 32) live_fp.push_back(wk_preg_t'(r));
      else free_fp.push_back(wk_preg_t'(r));
    end
    ckpt_free.delete();
    ckpt_used.delete();
    for (int unsigned t = 0; t < BR_CHECKPOINTS; t++) ckpt_free.push_back(t);
    foreach (ops[i]) ops[i].alive = 1'b0;
    ops.delete();
    chain_tag  = '0;
    burst_wait = 1'b0;
    burst_left = 0;
  endfunction

  function void start_phase(wk_iq_tb_phase_t p);
    ph = p;
    phase_ops.delete();
    prog_i = 0;
    chain_tag = '0;
    burst_wait = 1'b0;
    burst_left = 0;
    bursts = 0;
  endfunction

  function wk_br_mask_t unresolved();
    wk_br_mask_t m;
    m = '0;
    foreach (ckpt_used[i]) m[ckpt_used[i]] = 1'b1;
    return m;
  endfunction

  function bit can_alloc(bit fp);
    return fp ? (free_fp.size() > 0) : (free_int.size() > 0);
  endfunction

  function wk_preg_t alloc(bit fp);
    wk_preg_t r;
    if (fp) begin
      r = free_fp.pop_front();
      state_fp[int'(r)] = RegLive;
      live_fp.push_back(r);
    end else begin
      r = free_int.pop_front();
      state_int[r] = RegLive;
      live_int.push_back(r);
    end
    return r;
  endfunction

  // A source register of file fp: x0 now and then, else a recent or any live register.
  function wk_preg_t pick_src(bit fp);
    int unsigned n;
    if (!fp && ($urandom_range(99) < 12)) return '0;
    n = fp ? live_fp.size() : live_int.size();
    if (n == 0) return '0;
    if ($urandom_range(99) < ph.p_recent) begin
      int unsigned k;
      k = (n < Recent) ? n : Recent;
      return fp ? live_fp[n-1-$urandom_range(k-1)] : live_int[n-1-$urandom_range(k-1)];
    end
    return fp ? live_fp[$urandom_range(n-1)] : live_int[$urandom_range(n-1)];
  endfunction

  function void set_src(wk_iq_tb_op op, int unsigned o, bit fp, wk_preg_t r);
    if (o == 0) begin
      op.uop.rs1_used = 1'b1;
      op.uop.rs1_fp = fp;
      op.uop.prs1 = r;
    end else if (o == 1) begin
      op.uop.rs2_used = 1'b1;
      op.uop.rs2_fp = fp;
      op.uop.prs2 = r;
    end else begin
      op.uop.rs3_used = 1'b1;
      op.uop.rs3_fp = fp;
      op.uop.prs3 = r;
    end
  endfunction

  function void rand_src(wk_iq_tb_op op, int unsigned o, bit fp);
    set_src(op, o, fp, pick_src(fp));
  endfunction

  // The shape of one random op of queue q (no registers allocated yet)
  function wk_iq_tb_op random_op(int unsigned q);
    wk_iq_tb_op  op;
    int unsigned w;
    op = new(next_id, q);
    w  = $urandom_range(99);
    if (q == Q_INT) begin
      op.uop.iq = IQ_INT;
      if (w < 40) begin
        op.uop.op = OP_ADD;
        op.uop.fu = FU_ALU;
        rand_src(op, 0, 1'b0);
        if ($urandom_range(1) == 1) rand_src(op, 1, 1'b0);
        op.uop.rd_we = $urandom_range(99) < 92;
      end else if (w < 43) begin
        op.uop.op = OP_CSRRS;
        op.uop.fu = FU_CSR;
        rand_src(op, 0, 1'b0);
        op.uop.rd_we = 1'b1;
      end else if (w < 55) begin
        op.uop.op = OP_MUL;
        op.uop.fu = FU_MUL;
        rand_src(op, 0, 1'b0);
        rand_src(op, 1, 1'b0);
        op.uop.rd_we = $urandom_range(99) < 95;
      end else if (w < 60) begin
        op.uop.op = OP_DIV;
        op.uop.fu = FU_DIV;
        rand_src(op, 0, 1'b0);
        rand_src(op, 1, 1'b0);
        op.uop.rd_we = $urandom_range(99) < 95;
      end else if (w < 75) begin
        op.uop.op = OP_BNE;
        op.uop.fu = FU_BRU;
        rand_src(op, 0, 1'b0);
        rand_src(op, 1, 1'b0);
        op.uop.br_alloc = 1'b1;
      end else if (w < 80) begin
        op.uop.op = OP_JAL;
        op.uop.fu = FU_BRU;
        op.uop.rd_we = 1'b1;
      end else if (w < 88) begin
        op.uop.op = OP_JALR;
        op.uop.fu = FU_BRU;
        rand_src(op, 0, 1'b0);
        op.uop.rd_we = ($urandom_range(1) == 1);
        op.uop.br_alloc = 1'b1;
      end else begin
        op.uop.op = OP_AUIPC;
        op.uop.fu = FU_BRU;
        op.uop.rd_we = 1'b1;
      end
    end else if (q == Q_MEM) begin
      op.uop.iq = IQ_MEM;
      op.uop.fu = FU_LSU;
      rand_src(op, 0, 1'b0);
      if (w < 48) begin
        op.uop.op = ($urandom_range(9) == 0) ? OP_LOADU : OP_LOAD;
        op.uop.rd_we = $urandom_range(99) < 95;
        op.uop.rd_fp = $urandom_range(99) < 20;
      end else if (w < 75) begin
        op.uop.op = OP_STORE;
        rand_src(op, 1, $urandom_range(99) < 20);
      end else if (w < 79) begin
        op.uop.op = OP_LR;
        op.uop.rd_we = 1'b1;
      end else if (w < 83) begin
        op.uop.op = OP_SC;
        rand_src(op, 1, 1'b0);
        op.uop.rd_we = 1'b1;
      end else if (w < 92) begin
        op.uop.op = ($urandom_range(1) == 1) ? OP_AMOADD : OP_AMOSWAP;
        rand_src(op, 1, 1'b0);
        op.uop.rd_we = $urandom_range(99) < 90;
      end else begin
        op.uop.op = OP_SFENCE;
        if ($urandom_range(1) == 1) rand_src(op, 1, 1'b0);
      end
    end else begin
      op.uop.iq = IQ_FP;
      op.uop.op = OP_NOP;
      if (w < 85) begin
        op.uop.fu = FU_FPU;
        rand_src(op, 0, $urandom_range(99) < 80);
        if ($urandom_range(99) < 80) rand_src(op, 1, 1'b1);
        if ($urandom_range(99) < 30) rand_src(op, 2, 1'b1);
        op.uop.rd_we = 1'b1;
        op.uop.rd_fp = $urandom_range(99) < 85;
      end else begin
        op.uop.fu = FU_FDIV;
        rand_src(op, 0, 1'b1);
        if ($urandom_range(1) == 1) rand_src(op, 1, 1'b1);
        op.uop.rd_we = 1'b1;
        op.uop.rd_fp = 1'b1;
      end
    end
    return op;
  endfunction

  function wk_iq_tb_op alu_op(wk_preg_t src);
    wk_iq_tb_op op;
    op = new(next_id, Q_INT);
    op.uop.iq = IQ_INT;
    op.uop.op = OP_ADD;
    op.uop.fu = FU_ALU;
    set_src(op, 0, 1'b0, src);
    op.uop.rd_we = 1'b1;
    return op;
  endfunction

  // The next op of a directed program, or null when the program waits
  function wk_iq_tb_op directed_op(int unsigned queue_busy);
    wk_iq_tb_op op;
    case (ph.mode)
      MODE_INDEP: begin
        if ((prog_i % 3) == 2) begin
          op = new(next_id, Q_INT);
          op.uop.iq = IQ_INT;
          op.uop.op = OP_AUIPC;
          op.uop.fu = FU_BRU;
          op.uop.rd_we = 1'b1;
        end else begin
          op = alu_op('0);
        end
      end
      MODE_CHAIN: op = alu_op(chain_tag.preg);
      MODE_BURST: begin
        if (burst_wait) begin
          if (queue_busy != 0) return null;
          burst_wait = 1'b0;
        end
        if (burst_left == 0) begin
          op = new(next_id, Q_INT);
          op.uop.iq = IQ_INT;
          op.uop.op = OP_DIV;
          op.uop.fu = FU_DIV;
          set_src(op, 0, 1'b0, '0);
          set_src(op, 1, 1'b0, '0);
          op.uop.rd_we = 1'b1;
        end else if ((burst_left % 3) == 1) begin
          op = new(next_id, Q_INT);
          op.uop.iq = IQ_INT;
          op.uop.op = OP_BEQ;
          op.uop.fu = FU_BRU;
          set_src(op, 0, 1'b0, burst_tag.preg);
          set_src(op, 1, 1'b0, '0);
          op.uop.br_alloc = 1'b1;
        end else begin
          op = alu_op(burst_tag.preg);
        end
      end
      MODE_LOADUSE: begin
        if ((prog_i % 2) == 0) begin
          op = new(next_id, Q_MEM);
          op.uop.iq = IQ_MEM;
          op.uop.op = OP_LOAD;
          op.uop.fu = FU_LSU;
          set_src(op, 0, 1'b0, '0);
          op.uop.rd_we = 1'b1;
        end else begin
          op = alu_op(chain_tag.preg);
        end
      end
      default: return null;
    endcase
    return op;
  endfunction

  function int unsigned pick_queue();
    int unsigned w;
    w = $urandom_range(ph.w_int + ph.w_mem + ph.w_fp - 1);
    if (w < ph.w_int) return Q_INT;
    if (w < ph.w_int + ph.w_mem) return Q_MEM;
    return Q_FP;
  endfunction

  // The dispatch group of cycle c (accepted slots, in slot order). free: the queues' free
  // counts; busy: ops held by the integer queue and the environment (for the burst program).
  function void group(int unsigned c, wk_iq_tb_cycle_t cyc, int unsigned free[NQ],
                      int unsigned busy, output wk_iq_tb_op g[$]);
    int unsigned left [NQ];
    wk_br_mask_t mask;
    g.delete();
    if (cyc.flush || (cyc.br.valid && cyc.br.mispredict) || (ph.mode == MODE_IDLE)) return;
    left = free;
    mask = unresolved();
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      wk_iq_tb_op op;
      if (ph.mode == MODE_RANDOM) begin
        if ($urandom_range(99) >= ph.p_slot) break;
        op = random_op(pick_queue());
      end else begin
        op = directed_op(busy);
        if (op == null) break;
      end
      if (left[op.q] == 0) break;
      if (op.uop.rd_we && !can_alloc(op.uop.rd_fp)) break;
      if (op.uop.br_alloc && (ckpt_free.size() == 0)) break;
      // Accepted: allocate its register and checkpoint, number it.
      next_id++;
      left[op.q]--;
      op.uop.imm = op.id;
      op.uop.rob_ptr.idx = rob_idx[ROB_IDX_W-1:0];
      rob_idx = (rob_idx + 1) % ROB_ENTRIES;
      op.uop.br_mask = mask;
      op.mask = mask;
      if (cyc.br.valid && mask[cyc.br.br_tag]) n_dis_resolve++;
      if (op.uop.rd_we) op.uop.pdst = alloc(op.uop.rd_fp);
      if (op.uop.br_alloc) begin
        op.uop.br_tag = wk_br_tag_t'(ckpt_free.pop_front());
        ckpt_used.push_back(32'(op.uop.br_tag));
        mask[op.uop.br_tag] = 1'b1;
      end
      op.make_tags();
      op.dis_cycle = c;
      g.push_back(op);
      ops.push_back(op);
      all_ops.push_back(op);
      phase_ops.push_back(op);
      // Program state
      prog_i++;
      if (ph.mode == MODE_CHAIN) chain_tag = {1'b0, op.uop.pdst};
      if ((ph.mode == MODE_LOADUSE) && (op.q == Q_MEM)) chain_tag = {1'b0, op.uop.pdst};
      if (ph.mode == MODE_BURST) begin
        if (burst_left == 0) begin
          burst_tag  = {1'b0, op.uop.pdst};
          burst_left = 3 * ((IQ_INT_ENTRIES - 1) / 3);
        end else begin
          op.fig_group = bursts + 1;
          burst_left--;
          if (burst_left == 0) begin
            burst_wait = 1'b1;
            bursts++;
          end
        end
      end
    end
  endfunction

  function void kill_reg(wk_uop_t u);
    if (!u.rd_we) return;
    if (u.rd_fp) begin
      state_fp[int'(u.pdst)] = RegDead;
      foreach (live_fp[i]) if (live_fp[i] == u.pdst) live_fp.delete(i);
    end else begin
      state_int[u.pdst] = RegDead;
      foreach (live_int[i]) if (live_int[i] == u.pdst) live_int.delete(i);
    end
  endfunction

  // The edge that ends cycle c: kills, mask clears, checkpoint frees, op retirement.
  function void advance(wk_iq_tb_cycle_t cyc, wk_iq_tb_env env);
    wk_iq_tb_op keep[$];
    foreach (ops[i]) begin
      if (ops[i].killed_by(cyc)) begin
        ops[i].alive = 1'b0;
        kill_reg(ops[i].uop);
        if (ops[i].uop.br_alloc) begin
          foreach (ckpt_used[j]) begin
            if (ckpt_used[j] == 32'(ops[i].uop.br_tag)) begin
              ckpt_used.delete(j);
              ckpt_free.push_back(32'(ops[i].uop.br_tag));
              break;
            end
          end
        end
        continue;
      end
      if (cyc.br.valid) ops[i].mask[cyc.br.br_tag] = 1'b0;
      if (!(ops[i].done && !env.holds_op(ops[i]))) keep.push_back(ops[i]);
    end
    ops = keep;
    if (cyc.br.valid) begin
      foreach (ckpt_used[j]) begin
        if (ckpt_used[j] == 32'(cyc.br.br_tag)) begin
          ckpt_used.delete(j);
          ckpt_free.push_back(32'(cyc.br.br_tag));
          break;
        end
      end
    end
  endfunction

  // Registers return to the free list once nothing names them: dead ones at once, live ones
  // (oldest first, keeping MinLive per file) with the phase's probability.
  function void release_regs(wk_iq_ref_queue m[NQ], wk_iq_tb_env env, wk_iq_tb_busy busy);
    for (int unsigned f = 0; f < 2; f++) begin
      bit fp;
      int unsigned n;
      int unsigned freed;
      int idx;
      fp = f[0];
      n  = fp ? FP_PREGS : INT_PREGS;
      for (int unsigned r = (fp ? 0 : 1); r < n; r++) begin
        byte st;
        st = fp ? state_fp[r] : state_int[r];
        if (st == RegDead) begin
          wk_isu_tag_t t;
          t.fp   = fp;
          t.preg = wk_preg_t'(r);
          if (!named(t, m, env)) begin
            if (fp) begin
              state_fp[r] = RegFree;
              free_fp.push_back(wk_preg_t'(r));
            end else begin
              state_int[r] = RegFree;
              free_int.push_back(wk_preg_t'(r));
            end
          end
        end
      end
      freed = 0;
      idx   = 0;
      // Up to eight candidates from the oldest; a released one leaves the list (same index).
      while (idx < 8) begin
        wk_isu_tag_t t;
        int live;
        live = fp ? live_fp.size() : live_int.size();
        if ((live <= int'(MinLive)) || (freed >= 4) || (idx >= live)) break;
        if ($urandom_range(99) >= ph.p_free) begin
          idx++;
          continue;
        end
        t.fp   = fp;
        t.preg = fp ? live_fp[idx] : live_int[idx];
        if (busy.get(t) || named(t, m, env)) begin
          idx++;
          continue;
        end
        if (fp) begin
          state_fp[int'(t.preg)] = RegFree;
          free_fp.push_back(t.preg);
          live_fp.delete(idx);
        end else begin
          state_int[t.preg] = RegFree;
          free_int.push_back(t.preg);
          live_int.delete(idx);
        end
        freed++;
      end
    end
  endfunction

  function bit named(wk_isu_tag_t t, wk_iq_ref_queue m[NQ], wk_iq_tb_env env);
    for (int unsigned q = 0; q < NQ; q++) if (m[q].refers(t)) return 1'b1;
    foreach (ops[i]) begin
      if (ops[i].alive && ops[i].uop.rd_we && (ops[i].uop.rd_fp == t.fp) &&
          (ops[i].uop.pdst == t.preg) && env.holds_op(
              ops[i]
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
