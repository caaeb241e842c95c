// wk_bru: branch unit: conditional branches, jal, jalr, auipc.
// RR: the FTQ read of the op's block (start PC, predicted target) is registered, enabled by
// rr_valid_i. EX1 (combinational from req_i and that register): PC = {start[63:5], pc_off, 0};
// direction, taken target (jalr clears bit 0), link PC + 2 or 4, auipc PC + imm, and the
// prediction check against uop.pred_taken and the FTQ's predicted target. The target compare
// is carry-free (a + b == k without the adder), so it runs beside the adders and the whole
// check fits EX1. Outputs are registered by wk_exu: the branch resolution and the result are
// valid one cycle after EX1 (select to resolution: 3 cycles).
module wk_bru
  import wk_pkg::*;
(
    input  logic          clk_i,              // clock
    // RR: FTQ read data of the RR-stage op
    input  logic          rr_valid_i,         // port 2 holds an op in RR
    input  wk_vaddr_t     ftq_start_pc_i,     // block start PC
    input  wk_vaddr_t     ftq_pred_target_i,  // block predicted target
    // EX1
    input  wk_exec_req_t  req_i,              // op and operands (kills applied)
    output wk_br_update_t br_update_o,        // resolution (to be registered)
    output wk_xlen_t      result_o,           // link or auipc value
    output logic          jal_mispredict_o    // a jal was not predicted right (checker)
);

  logic [VADDR_W-1:FETCH_BLOCK_OFF_W] start_pc_q;  // block start, 32-byte aligned
  wk_vaddr_t pred_target_q;

  always_ff @(posedge clk_i) begin
    if (rr_valid_i) begin
      start_pc_q <= ftq_start_pc_i[VADDR_W-1:FETCH_BLOCK_OFF_W];
      pred_target_q <= ftq_pred_target_i;
    end
  end

  wk_exec_uop_t uop;
  wk_vaddr_t    pc;
  wk_xlen_t     imm;
  wk_xlen_t     base;  // rs1 for jalr, else the PC
  wk_vaddr_t    sum;
  wk_vaddr_t    target;
  wk_vaddr_t    link;
  logic         is_cond;
  logic         is_jalr;
  logic         is_jal;
  logic         cond;
  logic         taken;
  logic         target_hit;
  logic         mispredict;

  assign uop = req_i.uop;
  assign pc = {start_pc_q, uop.pc_off, 1'b0};
  assign imm = {{(XLEN - 32) {uop.imm[31]}}, uop.imm};
  assign is_jalr = (uop.op == OP_JALR);
  assign is_jal = (uop.op == OP_JAL);
  assign is_cond = (uop.op >= OP_BEQ) && (uop.op <= OP_BGEU);
  assign base = is_jalr ? req_i.rs1 : pc;
  assign sum = base + imm;
  assign target = {sum[VADDR_W-1:1], is_jalr ? 1'b0 : sum[0]};
  assign link = pc + (uop.is_rvc ? 64'd2 : 64'd4);


  always_comb begin
    case (uop.op)
      OP_BEQ:  cond = (req_i.rs1 == req_i.rs2);
      OP_BNE:  cond = (req_i.rs1 != req_i.rs2);
      OP_BLT:  cond = ($signed(req_i.rs1) < $signed(req_i.rs2));
      OP_BGE:  cond = ($signed(req_i.rs1) >= $signed(req_i.rs2));
      OP_BLTU: cond = (req_i.rs1 < req_i.rs2);
      OP_BGEU: cond = (req_i.rs1 >= req_i.rs2);
      default: cond = 1'b0;
    endcase
  end

  assign taken = is_cond ? cond : (is_jal || is_jalr);

  // base + imm == pred_target on bits 63:1, without the carry chain: bit i of the sum equals
  // k_i exactly when the carry into bit i is a_i ^ b_i ^ k_i, and if the sum matches k below
  // bit i, that carry is g_{i-1} | (p_{i-1} & ~k_{i-1}). Bit 0 is not compared (jalr clears
  // it, other targets are even); the carry out of bit 0 is a_0 & b_0.
  always_comb begin
    logic [VADDR_W-1:0] half;  // a ^ b
    logic [VADDR_W-1:1] need;  // carry bits 1 to 63 need to produce k
    logic [VADDR_W-2:0] give;  // carry bits 0 to 62 give when the sum matches k up to them
    half = base ^ imm;
    need = half[VADDR_W-1:1] ^ pred_target_q[VADDR_W-1:1];
    give = (base[VADDR_W-2:0] & imm[VADDR_W-2:0]) |
        (half[VADDR_W-2:0] & ~pred_target_q[VADDR_W-2:0]);
    give[0] = base[0] & imm[0];
    target_hit = (need == give);
  end

  // Taken but predicted not taken, predicted taken but not taken, or a different target.
  assign mispredict = (taken != uop.pred_taken) || (taken && !target_hit);

  always_comb begin
    br_update_o.valid = req_i.valid && uop.br_alloc;
    br_update_o.mispredict = req_i.valid && uop.br_alloc && mispredict;
    br_update_o.br_tag = uop.br_tag;
    br_update_o.rob_ptr = uop.rob_ptr;
    br_update_o.lq_ptr = uop.lq_ptr;
    br_update_o.sq_ptr = uop.sq_ptr;
    br_update_o.ftq_idx = uop.ftq_idx;
    br_update_o.pc_off = uop.pc_off;
    br_update_o.br_type = uop.br_type;
    br_update_o.br_rvc = uop.is_rvc;
    br_update_o.taken = taken;
    br_update_o.target = taken ? target : link;
  end

  assign result_o = (uop.op == OP_AUIPC) ? sum : link;
  assign jal_mispredict_o = req_i.valid && is_jal && mispredict;

  // Fields of the payload that do not concern the branch unit.
  logic unused_req;
  assign unused_req = ^{req_i.rs3, uop, ftq_start_pc_i[FETCH_BLOCK_OFF_W-1:0]};

endmodule
