// wk_bpu_oracle: architectural state of the random program: the next PC, the call stack and the
// execution count of every conditional and indirect branch. exec() runs one instruction and
// gives its outcome, which depends only on this state, so a speculative copy (advanced at decode
// along the correct path) and the committed copy (advanced at commit) give equal outcomes.
class wk_bpu_oracle;
  wk_bpu_prog             prog;
  longint unsigned        seed;
  int unsigned            cnt       [];
  logic            [63:0] stack     [$ ];
  logic            [63:0] next_pc;
  int unsigned            max_depth;

  function new(wk_bpu_prog p, longint unsigned s);
    prog = p;
    seed = s;
    cnt  = new[p.n_branch];
    reset(p.main_entry);
  endfunction

  function void reset(logic [63:0] pc);
    foreach (cnt[i]) cnt[i] = 0;
    stack.delete();
    next_pc = pc;
  endfunction

  function void copy(wk_bpu_oracle o);
    cnt = o.cnt;
    stack = o.stack;
    next_pc = o.next_pc;
  endfunction

  function longint unsigned mix(int unsigned id, int unsigned n);
    longint unsigned x;
    x = seed ^ (64'(id) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(n) * 64'hBF58_476D_1CE4_E5B9);
    x = x ^ (x >> 31);
    x = x * 64'h94D0_49BB_1331_11EB;
    x = x ^ (x >> 29);
    return x;
  endfunction

  function bit cond_taken(wk_bpu_prog_insn i, int unsigned n);
    int unsigned h;
    h = int'(mix(i.id, n) % 100);
    case (i.beh)
      wk_bpu_prog_insn::BehBiasT, wk_bpu_prog_insn::BehBiasN: return h < i.param;
      wk_bpu_prog_insn::BehPeriod: return (n % i.param) == 0;
      wk_bpu_prog_insn::BehLoop: return (n % i.param) != i.param - 1;
      default: return h < 50;
    endcase
  endfunction

  function int unsigned ind_pick(wk_bpu_prog_insn i, int unsigned n);
    int unsigned m;
    int unsigned h;
    m = i.ind_tgt.size();
    h = int'(mix(i.id, n) % 100);
    if (m == 1) return 0;
    case (i.beh)
      wk_bpu_prog_insn::BehIndFirst: return (h < 70) ? 0 : 1 + (h % (m - 1));
      wk_bpu_prog_insn::BehIndRound: return n % m;
      default: return h % m;
    endcase
  endfunction

  // Runs the instruction at pc (i null: a 2-byte non-branch).
  function void exec(wk_bpu_prog_insn i, logic [63:0] pc, output bit taken,
                     output logic [63:0] nxt);
    taken = 0;
    nxt   = pc + 64'd2;
    if (i != null) begin
      nxt = pc + 64'(i.size);
      case (i.kind)
        BR_COND: begin
          taken = cond_taken(i, cnt[i.id]);
          cnt[i.id]++;
          if (taken) nxt = i.target;
        end
        BR_JUMP: begin
          taken = 1;
          nxt   = i.target;
        end
        BR_CALL: begin
          stack.push_back(pc + 64'(i.size));
          taken = 1;
          nxt   = i.target;
        end
        BR_RET: begin
          taken = 1;
          nxt   = (stack.size() > 0) ? stack.pop_back() : prog.main_entry;
        end
        BR_IJUMP, BR_ICALL: begin
          taken = 1;
          nxt   = i.ind_tgt[ind_pick(i, cnt[i.id])];
          cnt[i.id]++;
          if (i.kind == BR_ICALL) stack.push_back(pc + 64'(i.size));
        end
        default: ;
      endcase
    end
    if (stack.size() > max_depth) max_depth = stack.size();
    next_pc = nxt;
  endfunction
endclass
