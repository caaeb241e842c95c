// ifu_ref: reference model of the fetch unit's output for one fetch block, written from the
// fetch unit section of the specification (fetch blocks, skipped parcel, resteer candidate
// table, fetch faults). Given a block as the FTQ handed it and whether the previous block took
// this block's first parcel, it gives the instructions fetch must deliver, the resteer it must
// send (if any), whether this block takes the next block's first parcel, and whether fetch
// stops after a fault.
import wk_pkg::*;

class ifu_ref;

  typedef struct {
    logic [63:0]   pc;
    logic [31:0]   raw;
    logic          is_rvc;
    wk_ftq_idx_t   ftq_idx;
    wk_fetch_off_t pc_off;
    logic          ftq_last;
    logic          pred_taken;
    logic          exc_valid;
    logic          exc_upper;
  } exp_insn_t;

  // Results of the last run()
  exp_insn_t insns[$];
  logic rs_valid;
  wk_resteer_t rs;
  logic rs_rvc;
  logic consumed_next;
  logic halted;

  ifu_image img;

  function new(ifu_image image);
    img = image;
  endfunction

  typedef enum {
    K_NONE,
    K_JAL,
    K_BRANCH,
    K_JALR
  } kind_e;

  static function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  // Branch class and direct offset of an instruction, from its encoding (RV64C included).
  function automatic void classify(logic [31:0] raw, logic rvc, output kind_e k,
                                   output wk_br_type_e t, output longint off);
    logic [15:0] h;
    h   = raw[15:0];
    k   = K_NONE;
    t   = BR_NONE;
    off = 0;
    if (rvc) begin
      if (h[1:0] == 2'b01 && h[15:13] == 3'b101) begin  // c.j
        k   = K_JAL;
        t   = BR_JUMP;
        off = longint'($signed({h[12], h[8], h[10:9], h[6], h[7], h[2], h[11], h[5:3], 1'b0}));
      end else if (h[1:0] == 2'b01 && h[15:14] == 2'b11) begin  // c.beqz, c.bnez
        k   = K_BRANCH;
        t   = BR_COND;
        off = longint'($signed({h[12], h[6:5], h[2], h[11:10], h[4:3], 1'b0}));
      end else if (h[1:0] == 2'b10 && h[15:13] == 3'b100 && h[6:2] == 5'd0
                   && h[11:7] != 5'd0) begin  // c.jr, c.jalr
        k = K_JALR;
        if (h[12]) t = BR_ICALL;
        else t = is_link(h[11:7]) ? BR_RET : BR_IJUMP;
      end
    end else begin
      case (raw[6:0])
        7'b1101111: begin
          k   = K_JAL;
          t   = is_link(raw[11:7]) ? BR_CALL : BR_JUMP;
          off = longint'($signed({raw[31], raw[19:12], raw[20], raw[30:21], 1'b0}));
        end
        7'b1100011: begin
          if (raw[14:13] != 2'b01) begin
            k   = K_BRANCH;
            t   = BR_COND;
            off = longint'($signed({raw[31], raw[7], raw[30:25], raw[11:8], 1'b0}));
          end
        end
        7'b1100111: begin
          if (raw[14:12] == 3'b000) begin
            k = K_JALR;
            if (is_link(raw[11:7])) t = BR_ICALL;
            else t = is_link(raw[19:15]) ? BR_RET : BR_IJUMP;
          end
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void resteer(wk_fetch_req_t b, logic [63:0] pc, logic write, logic inval,
                                  wk_fetch_off_t off, wk_br_type_e t, logic [63:0] target,
                                  logic taken, logic rvc);
    rs_valid = 1'b1;
    rs = '0;
    rs.valid = 1'b1;
    rs.ftq_idx = b.ftq_idx;
    rs.pc = pc;
    rs.btb_write = write;
    rs.btb_inval = inval;
    rs.br_off = off;
    rs.br_type = inval ? BR_NONE : t;
    rs.target = write ? target : '0;
    rs.taken = taken;
    rs_rvc = rvc;
  endfunction

  function automatic void run(wk_fetch_req_t b, bit skip);
    logic [63:0] region;
    int s;
    int e;
    int p;
    bit pt;
    bit nt;  // a conditional branch predicted not taken at br_off: checked there too
    exp_insn_t x;
    insns.delete();
    rs_valid = 1'b0;
    consumed_next = 1'b0;
    halted = 1'b0;
    region = {b.start_pc[63:5], 5'b0};
    s = int'(b.start_pc[4:1]);
    pt = b.br_valid && b.pred_taken && (int'(b.br_off) >= s);
    nt = b.br_valid && !b.pred_taken && (int'(b.br_off) >= s);
    e = pt ? int'(b.br_off) : 15;
    p = skip ? s + 1 : s;
    if (skip && (pt || nt) && int'(b.br_off) == s) begin
      resteer(b, b.start_pc + 2, 1'b0, 1'b1, b.br_off, BR_NONE, '0, 1'b0, 1'b1);
      return;
    end
    while (p <= e) begin
      logic [63:0] pc;
      logic [15:0] h0;
      logic [15:0] h1;
      bit rvc;
      kind_e k;
      wk_br_type_e t;
      longint off;
      bit at_br;
      bit cov_br;
      bit last;
      logic [63:0] target;
      logic [63:0] fall;
      pc = region + 64'(2 * p);
      h0 = img.parcel(pc);
      rvc = (h0[1:0] != 2'b11);
      x = '{default: '0};
      x.pc = pc;
      x.ftq_idx = b.ftq_idx;
      x.pc_off = wk_fetch_off_t'(p);
      if (img.fault(pc) || (!rvc && img.fault(pc + 2))) begin
        x.exc_valid = 1'b1;
        x.exc_upper = !img.fault(pc);
        x.ftq_last  = 1'b1;
        insns.push_back(x);
        halted = 1'b1;
        return;
      end
      h1 = img.parcel(pc + 2);
      x.raw = rvc ? {16'b0, h0} : {h1, h0};
      x.is_rvc = rvc;
      classify(x.raw, rvc, k, t, off);
      target = pc + 64'(off);
      fall   = pc + (rvc ? 64'd2 : 64'd4);
      at_br  = pt && p == int'(b.br_off);
      cov_br = (pt || nt) && !rvc && p + 1 == int'(b.br_off);
      last   = 1'b0;
      if (k == K_JAL && !at_br) begin
        resteer(b, target, 1'b1, 1'b0, wk_fetch_off_t'(p), t, target, 1'b1, rvc);
        x.pred_taken = 1'b1;
        last = 1'b1;
      end else if (cov_br) begin
        resteer(b, fall, 1'b0, 1'b1, wk_fetch_off_t'(p), BR_NONE, '0, 1'b0, rvc);
        last = 1'b1;
      end else if (at_br) begin
        last = 1'b1;
        case (k)
          K_JAL: begin
            x.pred_taken = 1'b1;
            if (b.br_type != t || target != b.pred_target) begin
              resteer(b, target, 1'b1, 1'b0, wk_fetch_off_t'(p), t, target, 1'b1, rvc);
            end
          end
          K_BRANCH: begin
            if (b.br_type == BR_COND) begin
              x.pred_taken = 1'b1;
              if (target != b.pred_target) begin
                resteer(b, target, 1'b1, 1'b0, wk_fetch_off_t'(p), t, target, 1'b1, rvc);
              end
            end else begin
              resteer(b, fall, 1'b1, 1'b0, wk_fetch_off_t'(p), t, target, 1'b0, rvc);
            end
          end
          K_JALR: begin
            x.pred_taken = 1'b1;
            // Any other predicted type, a direct one or another indirect class, is corrected.
            if (b.br_type != t) begin
              resteer(b, b.pred_target, 1'b1, 1'b0, wk_fetch_off_t'(p), t, b.pred_target, 1'b1,
                      rvc);
            end
          end
          default: resteer(b, fall, 1'b0, 1'b1, wk_fetch_off_t'(p), BR_NONE, '0, 1'b0, rvc);
        endcase
      end else if (nt && p == int'(b.br_off)) begin
        // Predicted not taken: a conditional branch goes on, a jalr is left to the branch
        // unit (a jal was taken above as unpredicted); anything else is an alias: invalidate.
        if (!(k inside {K_BRANCH, K_JALR})) begin
          resteer(b, fall, 1'b0, 1'b1, wk_fetch_off_t'(p), BR_NONE, '0, 1'b0, rvc);
          last = 1'b1;
        end
      end
      if (last || rs_valid) begin
        x.ftq_last = 1'b1;
        insns.push_back(x);
        return;
      end
      // The block's last instruction: it may take parcel e + 1
      if (p + (rvc ? 1 : 2) > e) begin
        x.ftq_last = 1'b1;
        consumed_next = !rvc && (p == e) && !pt;
      end
      insns.push_back(x);
      p += rvc ? 1 : 2;
    end
  endfunction
endclass
