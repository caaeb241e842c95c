// wk_ifu_resteer: stage F4 of the fetch unit, the decode-time resteer.
// The candidate written by F3 in cycle t is registered and checked in t+1: one 64-bit add
// (pc + imm, the direct target) and one incrementer (pc + 2 or 4, the fall-through), the
// target compare for a predicted taken direct branch (carry-free, beside the add), and the
// decision (fire_o, used in the same cycle to kill the younger fetch state). The resteer
// (wk_resteer_t) is registered and valid for one cycle, t+2. A flush, a mispredict or a
// squash of the candidate's block in t+1 cancels it.
module wk_ifu_resteer
  import wk_pkg::*;
  import wk_ifu_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Candidate from F3
    input  logic                       cand_valid_i,
    input  wk_ifu_cand_t               cand_i,
    // Cancel
    input  logic                       kill_ext_i,      // flush or mispredict this cycle
    input  logic                       squash_valid_i,
    input  logic         [FTQ_IDX_W:0] squash_dist_i,
    input  wk_ftq_idx_t                ftq_next_i,
    // Decision (F4) and the registered resteer
    output logic                       fire_o,          // resteer decided this cycle
    output wk_ftq_idx_t                fire_ftq_idx_o,  // its block
    output wk_resteer_t                resteer_o,
    output logic                       resteer_rvc_o    // the corrected branch is 16-bit
);

  logic cand_valid_q;
  wk_ifu_cand_t cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= cand_valid_i && !kill_ext_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) cand_q <= cand_i;
  end

  // ---------------------------------------------------------------------------------------
  // F4: target and fall-through, decision
  // ---------------------------------------------------------------------------------------
  wk_vaddr_t imm_ext;
  wk_vaddr_t target;
  wk_vaddr_t fall;
  wk_vaddr_t cmp_sum;  // bit i: the carry into bit i that pc + imm == pred_target requires
  logic [VADDR_W-2:0] cmp_carry;  // bit i: the carry out of bit i under that requirement
  logic target_differs;
  logic cancel;
  wk_resteer_t rs;

  assign imm_ext = {{(VADDR_W - 21) {cand_q.imm[20]}}, cand_q.imm};
  assign target = cand_q.pc + imm_ext;
  assign fall = cand_q.pc + (cand_q.rvc ? VADDR_W'(2) : VADDR_W'(4));

  // Timing: fire_o kills the F1 to F3 state and gates the instruction-buffer write in this
  // cycle, so the compare does not wait for the 64-bit carry chain of target. pc + imm equals
  // pred_target exactly when every bit's required carry-in equals the carry out of the bit
  // below (a carry-free test, a few gates and a 64-bit OR). The add only feeds the register.
  assign cmp_sum = cand_q.pc ^ imm_ext ^ cand_q.pred_target;
  assign cmp_carry = (cand_q.pc[VADDR_W-2:0] & imm_ext[VADDR_W-2:0])
                     | ((cand_q.pc[VADDR_W-2:0] | imm_ext[VADDR_W-2:0])
                        & ~cand_q.pred_target[VADDR_W-2:0]);
  assign target_differs = (cmp_sum != {cmp_carry, 1'b0});
  assign cancel = kill_ext_i || (squash_valid_i && (ftq_dist(
      ftq_next_i, cand_q.ftq_idx
  ) <= squash_dist_i));
  assign fire_o = cand_valid_q && !cancel && ((cand_q.kind != CAND_CHECK) || target_differs);
  assign fire_ftq_idx_o = cand_q.ftq_idx;

  always_comb begin
    rs = '0;
    rs.valid = 1'b1;
    rs.ftq_idx = cand_q.ftq_idx;
    rs.br_off = cand_q.br_off;
    rs.br_type = cand_q.br_type;
    case (cand_q.kind)
      CAND_CHECK, CAND_JAL: begin
        rs.pc = target;
        rs.btb_write = 1'b1;
        rs.target = target;
        rs.taken = 1'b1;
      end
      CAND_COND: begin
        rs.pc = fall;
        rs.btb_write = 1'b1;
        rs.target = target;
        rs.taken = 1'b0;
      end
      CAND_JALR: begin
        rs.pc = cand_q.pred_target;
        rs.btb_write = 1'b1;
        rs.target = cand_q.pred_target;
        rs.taken = 1'b1;
      end
      default: begin  // CAND_ALIAS
        rs.pc = fall;
        rs.btb_inval = 1'b1;
        rs.br_type = BR_NONE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Resteer register (valid one cycle)
  // ---------------------------------------------------------------------------------------
  logic rs_valid_q;
  wk_resteer_t rs_q;
  logic rs_rvc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q <= 1'b0;
    end else begin
      rs_valid_q <= fire_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_o) begin
      rs_q <= rs;
      rs_rvc_q <= cand_q.rvc;
    end
  end

  always_comb begin
    resteer_o = rs_q;
    resteer_o.valid = rs_valid_q;
  end
  assign resteer_rvc_o = rs_rvc_q;

endmodule
