// wk_bpu_tb_op: one instruction of a fetch block in the back end, with its outcome (from the
// oracle on the correct path, random on a wrong path), whether it mispredicts, and its
// resolution, completion and commit state.
class wk_bpu_tb_op;
  wk_bpu_prog_insn        insn;
  logic            [63:0] pc;
  int unsigned            size;
  wk_br_type_e            kind;
  bit                     resolvable;
  bit                     taken;
  logic            [63:0] next;
  bit                     misp;
  bit                     resolved;
  longint unsigned        resolved_at;
  longint unsigned        resolve_at;
  longint unsigned        complete_at;

  function new(wk_bpu_prog_insn i, logic [63:0] pc_i);
    insn = i;
    pc = pc_i;
    size = (i == null) ? 2 : i.size;
    kind = (i == null) ? BR_NONE : i.kind;
    resolvable = (i != null) && i.resolvable();
    taken = 0;
    next = pc_i + 64'(size);
    misp = 0;
    resolved = 0;
  endfunction
endclass
