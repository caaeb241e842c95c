// wk_bpu_prog_insn: one static instruction of the random program: address, size, the branch
// type a decoder gives it (BR_NONE for a non-branch), the direct target, the indirect targets,
// and for conditional and indirect branches the outcome behaviour the oracle applies.
class wk_bpu_prog_insn;
  // Outcome behaviours of a conditional branch
  localparam int unsigned BehBiasT = 0;  // taken with probability param %
  localparam int unsigned BehBiasN = 1;  // taken with probability param %
  localparam int unsigned BehBidir = 2;  // taken with probability 50 %
  localparam int unsigned BehPeriod = 3;  // taken every param-th execution
  localparam int unsigned BehLoop = 4;  // loop back edge: not taken every param-th
  // Target choice of an indirect jump or call
  localparam int unsigned BehIndFirst = 0;  // first target 70 %, others uniform
  localparam int unsigned BehIndRound = 1;  // round robin
  localparam int unsigned BehIndRandom = 2;  // uniform

  logic        [63:0] pc;
  int unsigned        size;
  wk_br_type_e        kind;
  logic        [63:0] target;
  logic        [63:0] ind_tgt                                                [$];
  int unsigned        id;  // branch number for the oracle's execution counts
  int unsigned        beh;
  int unsigned        param;
  // Layout links, resolved to addresses once the code is placed
  int                 tgt_insn;  // index of the target instruction, or -1
  int                 tgt_func;  // index of the target function, or -1
  int                 ind_insn                                               [$];
  int                 ind_func                                               [$];

  function new(int unsigned size_i, wk_br_type_e kind_i);
    size = size_i;
    kind = kind_i;
    pc = '0;
    target = '0;
    id = 0;
    beh = 0;
    param = 0;
    tgt_insn = -1;
    tgt_func = -1;
  endfunction

  // Takes a checkpoint in the back end: conditional branches and jalr.
  function bit resolvable();
    return kind inside {BR_COND, BR_RET, BR_IJUMP, BR_ICALL};
  endfunction
endclass
