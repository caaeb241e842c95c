// wk_rvc_expand: RV64C expander, a 16-bit encoding to its 32-bit equivalent.
// Combinational, no state. Quadrants 0 to 2 of the unprivileged specification's RVC tables;
// a reserved encoding (including the all-zero parcel) expands to 32'h0, which the decoder
// rejects as illegal. HINT encodings expand to the base instruction they alias (they write x0
// or have no effect). The caller passes only parcels with insn_i[1:0] != 2'b11.
module wk_rvc_expand
  import wk_pkg::*;
(
    input  logic [15:0] insn_i,  // 16-bit encoding
    output logic [31:0] insn_o   // 32-bit form, or zero when reserved
);

  localparam logic [2:0] F3Zero = 3'b000;
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  // 32-bit instruction formats
  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                        logic [4:0] rd, wk_opcode_e opc);
    return {imm, rs1, f3, rd, opc, 2'b11};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3, wk_opcode_e opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc, 2'b11};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] f7, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [4:0] rd, wk_opcode_e opc);
    return {f7, rs2, rs1, f3, rd, opc, 2'b11};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], OPC_BRANCH, 2'b11};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL, 2'b11};
  endfunction

  // Fields of the 16-bit forms
  logic [ 4:0] rd_full;  // bits [11:7]
  logic [ 4:0] rs2_full;  // bits [6:2]
  logic [ 4:0] rd_prime;  // bits [4:2] + 8
  logic [ 4:0] rs1_prime;  // bits [9:7] + 8
  logic [ 2:0] funct3;
  logic [ 5:0] imm6;  // {[12], [6:2]}
  logic [11:0] imm6_sext;
  logic [ 9:0] addi4spn_imm;
  logic [ 7:0] ld_off;  // C.LD / C.FLD / C.SD / C.FSD
  logic [ 6:0] lw_off;  // C.LW / C.SW
  logic [ 8:0] ldsp_off;  // C.LDSP / C.FLDSP
  logic [ 7:0] lwsp_off;  // C.LWSP
  logic [ 8:0] sdsp_off;  // C.SDSP / C.FSDSP
  logic [ 7:0] swsp_off;  // C.SWSP
  logic [ 9:0] addi16sp_imm;
  logic [11:1] cj_off;
  logic [ 8:1] cb_off;

  assign rd_full = insn_i[11:7];
  assign rs2_full = insn_i[6:2];
  assign rd_prime = {2'b01, insn_i[4:2]};
  assign rs1_prime = {2'b01, insn_i[9:7]};
  assign funct3 = insn_i[15:13];
  assign imm6 = {insn_i[12], insn_i[6:2]};
  assign imm6_sext = {{6{imm6[5]}}, imm6};
  assign addi4spn_imm = {insn_i[10:7], insn_i[12:11], insn_i[5], insn_i[6], 2'b00};
  assign ld_off = {insn_i[6:5], insn_i[12:10], 3'b000};
  assign lw_off = {insn_i[5], insn_i[12:10], insn_i[6], 2'b00};
  assign ldsp_off = {insn_i[4:2], insn_i[12], insn_i[6:5], 3'b000};
  assign lwsp_off = {insn_i[3:2], insn_i[12], insn_i[6:4], 2'b00};
  assign sdsp_off = {insn_i[9:7], insn_i[12:10], 3'b000};
  assign swsp_off = {insn_i[8:7], insn_i[12:9], 2'b00};
  assign addi16sp_imm = {insn_i[12], insn_i[4:3], insn_i[5], insn_i[2], insn_i[6], 4'b0000};
  assign cj_off = {
    insn_i[12], insn_i[8], insn_i[10:9], insn_i[6], insn_i[7], insn_i[2], insn_i[11], insn_i[5:3]
  };
  assign cb_off = {insn_i[12], insn_i[6:5], insn_i[2], insn_i[11:10], insn_i[4:3]};

  // Quadrant 0: stack-pointer based add and register-based loads and stores.
  logic [31:0] q0_insn;
  always_comb begin
    q0_insn = '0;
    case (funct3)
      3'b000: begin
        if (addi4spn_imm != '0) begin
          q0_insn = enc_i({2'b00, addi4spn_imm}, RegSp, F3Zero, rd_prime, OPC_OP_IMM);
        end
      end
      3'b001:  q0_insn = enc_i({4'b0, ld_off}, rs1_prime, 3'b011, rd_prime, OPC_LOAD_FP);
      3'b010:  q0_insn = enc_i({5'b0, lw_off}, rs1_prime, 3'b010, rd_prime, OPC_LOAD);
      3'b011:  q0_insn = enc_i({4'b0, ld_off}, rs1_prime, 3'b011, rd_prime, OPC_LOAD);
      3'b101:  q0_insn = enc_s({4'b0, ld_off}, rd_prime, rs1_prime, 3'b011, OPC_STORE_FP);
      3'b110:  q0_insn = enc_s({5'b0, lw_off}, rd_prime, rs1_prime, 3'b010, OPC_STORE);
      3'b111:  q0_insn = enc_s({4'b0, ld_off}, rd_prime, rs1_prime, 3'b011, OPC_STORE);
      default: q0_insn = '0;  // 3'b100 is reserved
    endcase
  end

  // Quadrant 1, funct3 100: shifts, andi and register-register arithmetic on x8..x15.
  logic [31:0] q1_arith_insn;
  always_comb begin
    q1_arith_insn = '0;
    case (insn_i[11:10])
      2'b00:
      q1_arith_insn =
          enc_r({6'b000000, imm6[5]}, imm6[4:0], rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM);
      2'b01:
      q1_arith_insn =
          enc_r({6'b010000, imm6[5]}, imm6[4:0], rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM);
      2'b10: q1_arith_insn = enc_i(imm6_sext, rs1_prime, 3'b111, rs1_prime, OPC_OP_IMM);
      default: begin
        case ({
          insn_i[12], insn_i[6:5]
        })
          3'b000: q1_arith_insn = enc_r(7'b0100000, rd_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP);
          3'b001: q1_arith_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b100, rs1_prime, OPC_OP);
          3'b010: q1_arith_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b110, rs1_prime, OPC_OP);
          3'b011: q1_arith_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b111, rs1_prime, OPC_OP);
          3'b100:
          q1_arith_insn = enc_r(7'b0100000, rd_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP_32);
          3'b101:
          q1_arith_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP_32);
          default: q1_arith_insn = '0;  // reserved (Zcb space)
        endcase
      end
    endcase
  end

  // Quadrant 1: immediates, jumps and branches.
  logic [31:0] q1_insn;
  always_comb begin
    q1_insn = '0;
    case (funct3)
      3'b000:  q1_insn = enc_i(imm6_sext, rd_full, F3Zero, rd_full, OPC_OP_IMM);
      3'b001: begin
        if (rd_full != RegZero) begin
          q1_insn = enc_i(imm6_sext, rd_full, F3Zero, rd_full, OPC_OP_IMM_32);
        end
      end
      3'b010:  q1_insn = enc_i(imm6_sext, RegZero, F3Zero, rd_full, OPC_OP_IMM);
      3'b011: begin
        if (rd_full == RegSp) begin
          if (addi16sp_imm != '0) begin
            q1_insn = enc_i({{2{addi16sp_imm[9]}}, addi16sp_imm}, RegSp, F3Zero, RegSp, OPC_OP_IMM);
          end
        end else if (imm6 != '0) begin
          q1_insn = {{14{imm6[5]}}, imm6, rd_full, OPC_LUI, 2'b11};
        end
      end
      3'b100:  q1_insn = q1_arith_insn;
      3'b101:  q1_insn = enc_j({{9{cj_off[11]}}, cj_off[11:1]}, RegZero);
      3'b110:  q1_insn = enc_b({{4{cb_off[8]}}, cb_off[8:1]}, RegZero, rs1_prime, 3'b000);
      default: q1_insn = enc_b({{4{cb_off[8]}}, cb_off[8:1]}, RegZero, rs1_prime, 3'b001);
    endcase
  end

  // Quadrant 2: stack-pointer loads and stores, register moves and jumps.
  logic [31:0] q2_insn;
  always_comb begin
    q2_insn = '0;
    case (funct3)
      3'b000:
      q2_insn = enc_r({6'b000000, imm6[5]}, imm6[4:0], rd_full, 3'b001, rd_full, OPC_OP_IMM);
      3'b001: q2_insn = enc_i({3'b0, ldsp_off}, RegSp, 3'b011, rd_full, OPC_LOAD_FP);
      3'b010: begin
        if (rd_full != RegZero) begin
          q2_insn = enc_i({4'b0, lwsp_off}, RegSp, 3'b010, rd_full, OPC_LOAD);
        end
      end
      3'b011: begin
        if (rd_full != RegZero) begin
          q2_insn = enc_i({3'b0, ldsp_off}, RegSp, 3'b011, rd_full, OPC_LOAD);
        end
      end
      3'b100: begin
        if (!insn_i[12]) begin
          if (rs2_full == RegZero) begin
            if (rd_full != RegZero) begin
              q2_insn = enc_i(12'd0, rd_full, F3Zero, RegZero, OPC_JALR);
            end
          end else begin
            q2_insn = enc_r(7'b0000000, rs2_full, RegZero, F3Zero, rd_full, OPC_OP);
          end
        end else if (rs2_full == RegZero) begin
          if (rd_full == RegZero) begin
            q2_insn = 32'h0010_0073;  // ebreak
          end else begin
            q2_insn = enc_i(12'd0, rd_full, F3Zero, RegRa, OPC_JALR);
          end
        end else begin
          q2_insn = enc_r(7'b0000000, rs2_full, rd_full, F3Zero, rd_full, OPC_OP);
        end
      end
      3'b101: q2_insn = enc_s({3'b0, sdsp_off}, rs2_full, RegSp, 3'b011, OPC_STORE_FP);
      3'b110: q2_insn = enc_s({4'b0, swsp_off}, rs2_full, RegSp, 3'b010, OPC_STORE);
      default: q2_insn = enc_s({3'b0, sdsp_off}, rs2_full, RegSp, 3'b011, OPC_STORE);
    endcase
  end

  always_comb begin
    case (insn_i[1:0])
      2'b00:   insn_o = q0_insn;
      2'b01:   insn_o = q1_insn;
      2'b10:   insn_o = q2_insn;
      default: insn_o = '0;
    endcase
  end

endmodule
