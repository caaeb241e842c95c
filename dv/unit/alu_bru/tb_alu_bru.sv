// tb_alu_bru: unit test of wk_alu and wk_bru against the C reference wk_alu_bru_ref.cc (DPI-C).
// The ALU gets every operation, register and immediate forms and the W forms, on random and
// corner operands and random immediates. The branch unit gets a new op every cycle, its FTQ
// data one cycle earlier (RR) than the op (EX1): random block start PCs and offsets, compressed
// and full-size ops, equal and unequal operands, predicted directions and predicted targets
// that are right, wrong in one bit, or random. The expected resolution follows the branch-unit
// rule of the execution-unit section: valid for ops with a checkpoint, mispredict when the
// direction differs or a taken target differs in bits 63:1, target the correct next PC.
module tb_alu_bru;

  import wk_cfg_pkg::*;
  import wk_pkg::*;

  import "DPI-C" function longint unsigned wk_ref_alu(
    input int unsigned op,
    input bit word,
    input longint unsigned rs1,
    input longint unsigned rs2,
    input int unsigned imm,
    input bit rs2_used
  );
  import "DPI-C" function void wk_ref_bru(
    input int unsigned op,
    input bit is_rvc,
    input longint unsigned pc,
    input longint unsigned rs1,
    input longint unsigned rs2,
    input int unsigned imm,
    output bit taken,
    output longint unsigned target,
    output longint unsigned result
  );

  localparam int unsigned ALU_VECTORS = 200000;
  localparam int unsigned BRU_VECTORS = 100000;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  int unsigned errors = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // A random immediate field of the given width, sign-extended to 32 bits.
  function automatic logic [31:0] random_imm(int unsigned width);
    logic [31:0] v;
    v = $urandom();
    for (int unsigned b = width; b < 32; b++) v[b] = v[width-1];
    return v;
  endfunction

  function automatic longint unsigned operand();
    longint unsigned list [10];
    int unsigned     kind;
    list = '{
        64'h0,
        64'h1,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h0000_0000_8000_0000,
        64'h0000_0000_7FFF_FFFF,
        64'h0000_0000_FFFF_FFFF,
        64'hFFFF_FFFF_8000_0000,
        64'h0000_0001_0000_0000
    };
    kind = $urandom_range(9);
    if (kind < 5) return {$urandom(), $urandom()};
    if (kind < 8) return list[$urandom_range(9)];
    return 64'($urandom_range(63));
  endfunction

  // ---------------------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------------------
  wk_exec_uop_t alu_uop;
  wk_xlen_t     alu_rs1;
  wk_xlen_t     alu_rs2;
  wk_xlen_t     alu_result;

  wk_alu u_alu (
      .uop_i   (alu_uop),
      .rs1_i   (alu_rs1),
      .rs2_i   (alu_rs2),
      .result_o(alu_result)
  );

  task automatic run_alu();
    wk_op_e ops[11];
    wk_op_e word_ops[5];
    int unsigned counts[12];
    ops = '{OP_ADD, OP_SUB, OP_SLL, OP_SLT, OP_SLTU, OP_XOR, OP_SRL, OP_SRA, OP_OR, OP_AND, OP_LUI};
    word_ops = '{OP_ADD, OP_SUB, OP_SLL, OP_SRL, OP_SRA};
    counts = '{default: 0};
    for (int unsigned n = 0; n < ALU_VECTORS; n++) begin
      longint unsigned expected;
      bit              word;
      alu_uop = '0;
      word = ($urandom_range(3) == 0);
      alu_uop.word = word;
      alu_uop.op = word ? word_ops[$urandom_range(4)] : ops[$urandom_range(10)];
      alu_uop.rs2_used = (alu_uop.op != OP_LUI) && ($urandom_range(1) != 0);
      if (alu_uop.op == OP_SUB) alu_uop.rs2_used = 1'b1;
      alu_uop.imm = ($urandom_range(1) != 0) ? $urandom() : random_imm(12);
      alu_rs1 = operand();
      alu_rs2 = operand();
      #1;
      expected = wk_ref_alu(32'(alu_uop.op), word, alu_rs1, alu_rs2, alu_uop.imm, alu_uop.rs2_used);
      if (alu_result !== expected) begin
        fail($sformatf(
             "ALU %s word %b rs1 %h rs2 %h imm %h reg %b: %h, expected %h",
             alu_uop.op.name(),
             word,
             alu_rs1,
             alu_rs2,
             alu_uop.imm,
             alu_uop.rs2_used,
             alu_result,
             expected
             ));
      end
      counts[word?11 : 32'(alu_uop.op)]++;
    end
    for (int unsigned c = 1; c < 12; c++) begin
      if (counts[c] < ALU_VECTORS / 40) fail($sformatf("ALU operation %0d seldom tested", c));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Branch unit
  // ---------------------------------------------------------------------------------------
  logic          rr_valid;
  wk_vaddr_t     ftq_start_pc;
  wk_vaddr_t     ftq_pred_target;
  wk_exec_req_t  bru_req;
  wk_br_update_t bru_update;
  wk_xlen_t      bru_result;
  logic          jal_mispredict;

  wk_bru u_bru (
      .clk_i            (clk),
      .rr_valid_i       (rr_valid),
      .ftq_start_pc_i   (ftq_start_pc),
      .ftq_pred_target_i(ftq_pred_target),
      .req_i            (bru_req),
      .br_update_o      (bru_update),
      .result_o         (bru_result),
      .jal_mispredict_o (jal_mispredict)
  );

  typedef struct {
    wk_exec_req_t    req;
    longint unsigned start_pc;
    longint unsigned pred_target;
  } bru_vec_t;

  function automatic bru_vec_t bru_vector();
    bru_vec_t        v;
    wk_op_e          ops    [9];
    longint unsigned pc;
    bit              taken;
    longint unsigned target;
    longint unsigned result;
    ops = '{OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU, OP_JAL, OP_JALR, OP_AUIPC};
    v.req = '0;
    v.req.valid = 1'b1;
    v.req.uop.op = ops[$urandom_range(8)];
    v.req.uop.fu = FU_BRU;
    v.req.uop.is_rvc = ($urandom_range(1) != 0);
    // The decoder's BTB type passes through to the resolution.
    v.req.uop.br_type = wk_br_type_e'($urandom_range(6));
    v.req.uop.pc_off = wk_fetch_off_t'($urandom());
    v.req.uop.br_alloc = (v.req.uop.op != OP_JAL) && (v.req.uop.op != OP_AUIPC);
    v.req.uop.br_tag = wk_br_tag_t'($urandom());
    v.req.uop.br_mask = wk_br_mask_t'($urandom());
    v.req.uop.rob_ptr = wk_rob_ptr_t'($urandom());
    v.req.uop.lq_ptr = wk_lq_ptr_t'($urandom());
    v.req.uop.sq_ptr = wk_sq_ptr_t'($urandom());
    v.req.uop.ftq_idx = wk_ftq_idx_t'($urandom());
    v.req.uop.pred_taken = ($urandom_range(1) != 0);
    v.req.uop.rd_we = ($urandom_range(1) != 0);
    if (v.req.uop.op == OP_AUIPC) v.req.uop.imm = {20'($urandom()), 12'h0};
    else if (v.req.uop.op == OP_JALR) v.req.uop.imm = random_imm(12);
    else v.req.uop.imm = random_imm(21) & ~32'h1;
    v.req.rs1 = operand();
    v.req.rs2 = ($urandom_range(3) == 0) ? v.req.rs1 : operand();
    v.req.rs3 = {$urandom(), $urandom()};
    v.start_pc = {$urandom(), $urandom()} & ~64'h1F;
    pc = {v.start_pc[63:5], v.req.uop.pc_off, 1'b0};
    wk_ref_bru(32'(v.req.uop.op), v.req.uop.is_rvc, pc, v.req.rs1, v.req.rs2, v.req.uop.imm, taken,
               target, result);
    case ($urandom_range(
        3
    ))
      0, 1: v.pred_target = target;
      2: v.pred_target = target ^ (64'h2 << $urandom_range(62));
      default: v.pred_target = {$urandom(), $urandom()};
    endcase
    // A jal is always predicted right; the checker asserts it, so the vector keeps it so.
    if (v.req.uop.op == OP_JAL) begin
      v.req.uop.pred_taken = 1'b1;
      v.pred_target = target;
    end
    return v;
  endfunction

  task automatic check_bru(bru_vec_t v);
    longint unsigned pc;
    bit              taken;
    longint unsigned target;
    longint unsigned result;
    bit              mispredict;
    bit              is_cond;
    pc = {v.start_pc[63:5], v.req.uop.pc_off, 1'b0};
    wk_ref_bru(32'(v.req.uop.op), v.req.uop.is_rvc, pc, v.req.rs1, v.req.rs2, v.req.uop.imm, taken,
               target, result);
    mispredict = (taken != v.req.uop.pred_taken) ||
        (taken && (target[63:1] != v.pred_target[63:1]));
    is_cond = (v.req.uop.op >= OP_BEQ) && (v.req.uop.op <= OP_BGEU);
    if (bru_update.valid !== v.req.uop.br_alloc) fail("resolution valid wrong");
    if (v.req.uop.br_alloc) begin
      if (bru_update.mispredict !== mispredict || bru_update.taken !== taken ||
          bru_update.target !== target) begin
        fail($sformatf(
             {
               "%s pc %h rs1 %h rs2 %h imm %h pred %b %h: ",
               "mispredict %b taken %b %h, expected %b %b %h"
             },
             v.req.uop.op.name(),
             pc,
             v.req.rs1,
             v.req.rs2,
             v.req.uop.imm,
             v.req.uop.pred_taken,
             v.pred_target,
             bru_update.mispredict,
             bru_update.taken,
             bru_update.target,
             mispredict,
             taken,
             target
             ));
      end
      if (bru_update.br_tag !== v.req.uop.br_tag || bru_update.rob_ptr !== v.req.uop.rob_ptr ||
          bru_update.lq_ptr !== v.req.uop.lq_ptr || bru_update.sq_ptr !== v.req.uop.sq_ptr ||
          bru_update.ftq_idx !== v.req.uop.ftq_idx || bru_update.pc_off !== v.req.uop.pc_off ||
          bru_update.br_type !== v.req.uop.br_type ||
          bru_update.br_rvc !== v.req.uop.is_rvc) begin
        fail("resolution fields wrong");
      end
    end
    if (v.req.uop.op == OP_JAL || v.req.uop.op == OP_JALR || v.req.uop.op == OP_AUIPC) begin
      if (bru_result !== result) begin
        fail($sformatf(
             "%s pc %h: result %h, expected %h", v.req.uop.op.name(), pc, bru_result, result));
      end
    end
    if (jal_mispredict !== 1'b0) fail("jal reported mispredicted");
  endtask

  task automatic run_bru();
    bru_vec_t    next;
    bru_vec_t    now;
    int unsigned mispredicts;
    mispredicts = 0;
    rr_valid = 1'b0;
    bru_req = '0;
    next = bru_vector();
    for (int unsigned n = 0; n <= BRU_VECTORS; n++) begin
      @(negedge clk);
      // EX1 of the op whose FTQ data was registered at the last edge, RR of the next one
      if (n > 0) bru_req = now.req;
      rr_valid = 1'b1;
      ftq_start_pc = next.start_pc;
      ftq_pred_target = next.pred_target;
      #0.5;
      if (n > 0) begin
        check_bru(now);
        if (bru_update.mispredict) mispredicts++;
      end
      now  = next;
      next = bru_vector();
    end
    if (mispredicts < BRU_VECTORS / 10 || mispredicts > BRU_VECTORS * 9 / 10) begin
      fail($sformatf("%0d mispredicts: prediction mix wrong", mispredicts));
    end
  endtask

  initial begin
    run_alu();
    run_bru();
    if (errors != 0) $fatal(1, "tb_alu_bru: FAILED with %0d errors", errors);
    $display("tb_alu_bru: %0d ALU and %0d branch-unit vectors, PASSED", ALU_VECTORS, BRU_VECTORS);
    $finish;
  end

endmodule
