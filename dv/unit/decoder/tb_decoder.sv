// tb_decoder: self-checking test of wk_rvc_expand and wk_decoder (doc/decode.rst).
// 1. Every vector of +vectors (assembled encodings with the fields the generator derived from
//    the assembly it wrote) is decoded and every micro-op field compared; F and D vectors are
//    expected illegal when FPU_PRESENT is 0.
// 2. Random 32-bit words (biased to the defined opcodes) and every 16-bit parcel are decoded
//    and the illegal-instruction verdict compared with the C++ reference (DPI-C), with the FP
//    state on and off.
// 3. Fetch faults pass through and override everything; invariants hold on every decode.
module tb_decoder;
  import wk_pkg::*;

  parameter bit FPU_PRESENT = 1'b0;
  parameter int unsigned RANDOM_WORDS = 200000;

  import "DPI-C" function int wk_ref_legal32(
    int insn,
    int fpu_on
  );
  import "DPI-C" function int wk_ref_legal16(
    int parcel,
    int fpu_on
  );

  wk_fetch_insn_t fetch;
  logic [15:0] parcel;
  logic [31:0] expanded;
  logic fp_on;
  wk_uop_t uop;

  wk_rvc_expand u_rvc (
      .insn_i(parcel),
      .insn_o(expanded)
  );

  wk_decoder #(
      .FPU_PRESENT(FPU_PRESENT)
  ) u_dut (
      .fetch_i(fetch),
      .fp_on_i(fp_on),
      .frm_i  (3'd0),
      .uop_o  (uop)
  );

  int unsigned errors = 0;
  int unsigned checked = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR: %s", what);
  endfunction

  // Apply one encoding (a 16-bit one through the expander) and let the logic settle.
  task automatic apply(logic [31:0] raw, logic is_rvc, logic fp_state);
    parcel = raw[15:0];
    fp_on  = fp_state;
    #1;
    fetch = '0;
    fetch.raw = is_rvc ? {16'b0, raw[15:0]} : raw;
    fetch.insn = is_rvc ? expanded : raw;
    fetch.is_rvc = is_rvc;
    fetch.pc_off = wk_fetch_off_t'($urandom);
    fetch.pc = wk_vaddr_t'({$urandom, $urandom});
    fetch.ftq_idx = wk_ftq_idx_t'($urandom);
    fetch.ftq_last = 1'($urandom);
    fetch.pred_taken = 1'($urandom);
    #1;
  endtask

  function automatic logic is_illegal(wk_uop_t u);
    return u.exc_valid && (u.exc_cause == EXC_ILLEGAL);
  endfunction

  // Invariants of every decode (doc/decode.rst, field rules)
  function automatic void check_invariants(string name);
    if (uop.rd_we && !uop.rd_fp && (uop.ldst == 5'd0)) fail({name, ": rd_we for x0"});
    if ((uop.fu == FU_NONE) != (uop.iq == IQ_NONE)) fail({name, ": fu and iq disagree"});
    if (uop.insn != fetch.raw) fail({name, ": insn is not the raw encoding"});
    if (uop.ftq_idx != fetch.ftq_idx || uop.pc_off != fetch.pc_off
        || uop.is_rvc != fetch.is_rvc || uop.ftq_last != fetch.ftq_last
        || uop.pred_taken != fetch.pred_taken) begin
      fail({name, ": front-end fields not passed through"});
    end
    if (uop.prs1 != '0 || uop.pdst != '0 || uop.br_mask != '0 || uop.rob_ptr != '0) begin
      fail({name, ": rename or dispatch fields not zero"});
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Part 1: generated vectors
  // ---------------------------------------------------------------------------------------

  // BTB type of a branch or jump (the ISA's return-address hints: x1 and x5 are link
  // registers; a jump writing one is a call, a jalr reading one and writing none a return).
  function automatic wk_br_type_e ref_br_type(wk_op_e op, logic [4:0] rd, logic [4:0] rs1);
    bit rd_link = (rd == 5'd1) || (rd == 5'd5);
    bit rs1_link = (rs1 == 5'd1) || (rs1 == 5'd5);
    case (op)
      OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU: return BR_COND;
      OP_JAL: return rd_link ? BR_CALL : BR_JUMP;
      OP_JALR: return rd_link ? BR_ICALL : (rs1_link ? BR_RET : BR_IJUMP);
      default: return BR_NONE;
    endcase
  endfunction

  task automatic run_vectors(string path);
    int fd;
    int n;
    logic [31:0] raw;
    int is_rvc;
    int fp;
    logic [31:0] exp_v[28];
    string name;
    wk_uop_t e;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vectors %s", path);
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %d %d", raw, is_rvc, fp);
      if (n != 3) break;
      for (int k = 0; k < 28; k++) void'($fscanf(fd, "%h", exp_v[k]));
      void'($fscanf(fd, "%s\n", name));
      apply(raw, 1'(is_rvc), 1'b1);
      e = '0;
      if (fp != 0 && !FPU_PRESENT) begin
        e.exc_valid = 1'b1;
        e.exc_cause = EXC_ILLEGAL;
      end else begin
        e.op = wk_op_e'(exp_v[0]);
        e.fu = wk_fu_e'(exp_v[1]);
        e.iq = wk_iq_e'(exp_v[2]);
        e.word = exp_v[3][0];
        e.mem_size = exp_v[4][1:0];
        e.mem_aq = exp_v[5][0];
        e.mem_rl = exp_v[6][0];
        e.csr_imm = exp_v[7][0];
        e.fcvt_unsigned = exp_v[8][0];
        e.fp_dbl = exp_v[9][0];
        e.rm = exp_v[10][2:0];
        e.imm = exp_v[11];
        e.serialize = exp_v[12][0];
        e.lrs1 = exp_v[13][4:0];
        e.lrs2 = exp_v[14][4:0];
        e.lrs3 = exp_v[15][4:0];
        e.ldst = exp_v[16][4:0];
        e.rs1_used = exp_v[17][0];
        e.rs2_used = exp_v[18][0];
        e.rs3_used = exp_v[19][0];
        e.rs1_fp = exp_v[20][0];
        e.rs2_fp = exp_v[21][0];
        e.rs3_fp = exp_v[22][0];
        e.rd_we = exp_v[23][0];
        e.rd_fp = exp_v[24][0];
        e.br_alloc = exp_v[25][0];
        e.exc_valid = exp_v[26][0];
        e.exc_cause = wk_exc_cause_e'(exp_v[27][4:0]);
        if (!e.exc_valid) e.br_type = ref_br_type(e.op, e.ldst, e.lrs1);
      end
      // Front-end fields and the encoding come from the fetch instruction.
      e.ftq_idx = fetch.ftq_idx;
      e.pc_off = fetch.pc_off;
      e.pc_low = fetch.pc[PC_LOW_W:1];
      e.is_rvc = fetch.is_rvc;
      e.ftq_last = fetch.ftq_last;
      e.pred_taken = fetch.pred_taken;
      e.insn = fetch.raw;
      if (uop !== e) begin
        fail($sformatf(
             {
               "%s (%08h): got op %0d fu %0d iq %0d imm %08h rs %0d/%0d/%0d rd %0d ",
               "we %0b exc %0b/%0d, expected op %0d fu %0d iq %0d imm %08h rs ",
               "%0d/%0d/%0d rd %0d we %0b exc %0b/%0d"
             },
             name,
             raw,
             uop.op,
             uop.fu,
             uop.iq,
             uop.imm,
             uop.lrs1,
             uop.lrs2,
             uop.lrs3,
             uop.ldst,
             uop.rd_we,
             uop.exc_valid,
             uop.exc_cause,
             e.op,
             e.fu,
             e.iq,
             e.imm,
             e.lrs1,
             e.lrs2,
             e.lrs3,
             e.ldst,
             e.rd_we,
             e.exc_valid,
             e.exc_cause
             ));
        if (errors <= 30) $display("       got %h\n  expected %h", uop, e);
      end
      check_invariants(name);
      checked++;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------------------
  // Part 2: legality sweeps
  // ---------------------------------------------------------------------------------------
  localparam logic [4:0] Opcodes[22] = '{
      5'b00000,
      5'b00001,
      5'b00011,
      5'b00100,
      5'b00101,
      5'b00110,
      5'b01000,
      5'b01001,
      5'b01011,
      5'b01100,
      5'b01101,
      5'b01110,
      5'b10000,
      5'b10001,
      5'b10010,
      5'b10011,
      5'b10100,
      5'b11000,
      5'b11001,
      5'b11011,
      5'b11100,
      5'b11010
  };

  task automatic run_random32();
    logic [31:0] w;
    logic fp_state;
    int ref_legal;
    for (int unsigned n = 0; n < RANDOM_WORDS; n++) begin
      w = $urandom;
      if (n % 8 != 0) begin
        w[6:0] = {Opcodes[$urandom_range(21)], 2'b11};
        // Bias the sub-opcode fields toward their defined values.
        if ($urandom_range(1) != 0) w[31:25] = 7'($urandom_range(1)) << 5 | 7'($urandom_range(1));
        if ($urandom_range(3) == 0) w[24:20] = 5'($urandom_range(3));
        if (w[6:2] == 5'b11100 && $urandom_range(1) != 0) w[19:7] = '0;
      end
      fp_state = (n % 5 != 0);
      apply(w, 1'b0, fp_state);
      ref_legal = wk_ref_legal32(int'(w), int'(FPU_PRESENT && fp_state));
      if ((ref_legal != 0) == is_illegal(uop)) begin
        fail($sformatf(
             "word %08h (fp on %0b): reference legal %0d, decoder illegal %0b",
             w,
             fp_state,
             ref_legal,
             is_illegal(
                 uop
             )
             ));
      end
      check_invariants($sformatf("word %08h", w));
      checked++;
    end
  endtask

  task automatic run_all16();
    int ref_legal;
    for (int h = 0; h < 65536; h++) begin
      if (h[1:0] == 2'b11) continue;
      for (int f = 0; f < 2; f++) begin
        apply(32'(h), 1'b1, 1'(f));
        ref_legal = wk_ref_legal16(h, int'(FPU_PRESENT && f != 0));
        if ((ref_legal != 0) == is_illegal(uop)) begin
          fail($sformatf(
               "parcel %04h (fp on %0d): reference legal %0d, decoder illegal %0b",
               h,
               f,
               ref_legal,
               is_illegal(
                   uop
               )
               ));
        end
        check_invariants($sformatf("parcel %04h", h));
        checked++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Part 3: fetch faults
  // ---------------------------------------------------------------------------------------
  task automatic run_faults();
    for (int n = 0; n < 200; n++) begin
      apply($urandom, 1'b0, 1'b1);
      fetch.exc_valid = 1'b1;
      fetch.exc_cause = (n % 2 == 0) ? EXC_INSN_ACCESS : EXC_INSN_PAGE;
      fetch.exc_upper = 1'($urandom);
      #1;
      if (!uop.exc_valid || uop.exc_cause != fetch.exc_cause || uop.op != OP_NOP
          || uop.fu != FU_NONE || uop.rd_we || uop.serialize || uop.rs1_used) begin
        fail($sformatf("fetch fault on %08h not passed through", fetch.raw));
      end
      checked++;
    end
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<file> missing");
    run_vectors(path);
    run_random32();
    run_all16();
    run_faults();
    if (errors != 0) begin
      $display("tb_decoder (FPU_PRESENT=%0d): FAIL, %0d errors in %0d checks", FPU_PRESENT, errors,
               checked);
      $fatal(1, "decoder test failed");
    end
    $display("tb_decoder (FPU_PRESENT=%0d): PASS, %0d checks", FPU_PRESENT, checked);
    $finish;
  end

endmodule
