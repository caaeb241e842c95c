// tb_muldiv: unit test of wk_mul and wk_div against the C reference wk_muldiv_ref.cc (DPI-C).
// The testbench plays the issue unit: it sends multiplies every cycle at random and a divide
// whenever the divider is idle, with random and corner operands (0, 1, -1, the most negative
// and most positive values, divisors of zero, signed overflow, W forms with junk in the upper
// half), random branch masks, random resolutions (mask clear and kill) and flushes, a random
// delay before each bus-1 slot grant, and a reset under traffic. Its model follows the
// execution-unit section: a multiply in EX1 in cycle e leaves EX3 in e+2; a divide asks for
// its slot from cycle e+1+s (e+2 without iteration); a grant in g gives the wakeup in g+1 and
// the result in g+2; a kill removes an op at the end of its cycle and the result output drops
// it within the cycle. Every output is checked in every cycle; the test fails on any mismatch
// and on missing coverage of the corner classes.
module tb_muldiv;

  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_exu_pkg::*;

  import "DPI-C" function longint unsigned wk_ref_muldiv(
    input int unsigned op,
    input bit word,
    input longint unsigned a,
    input longint unsigned b
  );
  import "DPI-C" function int unsigned wk_ref_div_iters(
    input int unsigned op,
    input bit word,
    input longint unsigned a,
    input longint unsigned b
  );

  localparam int unsigned MUL_OPS = 20000;  // multiplies to issue
  localparam int unsigned DIV_OPS = 1500;  // divides to issue
  localparam int unsigned RESET_AT = 20000;  // cycle of the reset under traffic
  localparam longint unsigned MIN64 = 64'h8000_0000_0000_0000;
  localparam int unsigned OP_KINDS = 8;  // OP_MUL to OP_MULHU, OP_DIV to OP_REMU
  localparam int unsigned MIN_PER_MUL = 1000;  // issued multiplies of each kind, at least
  localparam int unsigned MIN_PER_DIV = 40;  // issued divides of each kind and form, at least

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // DUT inputs
  logic           mul_valid;
  logic           div_valid;
  wk_exec_req_t   req;
  wk_br_update_t  br_update;
  logic           flush;
  logic           div_gnt;
  // DUT outputs
  wk_exu_result_t mul_res;
  logic           mul_busy;
  logic           div_busy;
  logic           div_req;
  wk_wakeup_t     div_wakeup;
  wk_exu_result_t div_res;

  wk_mul u_mul (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (mul_valid),
      .req_i      (req),
      .br_update_i(br_update),
      .flush_i    (flush),
      .res_o      (mul_res),
      .busy_o     (mul_busy)
  );

  wk_div u_div (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (div_valid),
      .req_i      (req),
      .br_update_i(br_update),
      .flush_i    (flush),
      .busy_o     (div_busy),
      .wb_req_o   (div_req),
      .wb_gnt_i   (div_gnt),
      .wakeup_o   (div_wakeup),
      .res_o      (div_res)
  );

  // ---------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit              valid;
    wk_br_mask_t     mask;
    wk_preg_t        pdst;
    wk_rob_ptr_t     rob_ptr;
    bit              rd_we;
    longint unsigned data;
  } op_t;

  op_t         mul_x2;  // multiply in EX2 in this cycle
  op_t         mul_x3;  // multiply in EX3 in this cycle

  op_t         div_op;  // divide held by the divider (valid: not killed)
  longint      div_accept_cycle;
  longint      div_req_cycle;  // first cycle of the slot request
  longint      div_gnt_cycle;  // -1 before the grant
  int unsigned gnt_delay;  // cycles the testbench still withholds the grant

  longint      cycle;
  int unsigned errors;
  int unsigned mul_issued;
  int unsigned div_issued;
  int unsigned mul_checked;
  int unsigned div_checked;
  int unsigned killed;
  int unsigned flushes;
  int unsigned div_zero_seen;
  int unsigned div_overflow_seen;
  int unsigned div_word_seen;
  int unsigned mulh_seen;
  int unsigned early_seen;
  int unsigned long_div_seen;

  // Ops issued (not killed at issue) per operation, OP_MUL to OP_REMU, and form (1: W)
  typedef int unsigned op_count_t[OP_KINDS][2];
  op_count_t op_seen;

  function automatic bit kill_now(wk_br_mask_t mask);
    return flush || (br_update.valid && br_update.mispredict && mask[br_update.br_tag]);
  endfunction

  function automatic wk_br_mask_t clear_now(wk_br_mask_t mask);
    wk_br_mask_t m;
    m = mask;
    if (br_update.valid) m[br_update.br_tag] = 1'b0;
    return m;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------
  function automatic longint unsigned corner();
    longint unsigned list[14];
    list = '{
        64'h0,
        64'h1,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h2,
        64'hFFFF_FFFF_FFFF_FFFE,
        MIN64,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h0000_0000_8000_0000,
        64'h0000_0000_7FFF_FFFF,
        64'h0000_0000_FFFF_FFFF,
        64'h0000_0001_0000_0000,
        64'hFFFF_FFFF_8000_0000,
        64'h8000_0000_0000_0001,
        64'h0000_0000_0000_0003
    };
    return list[$urandom_range(13)];
  endfunction

  function automatic longint unsigned operand(bit word);
    longint unsigned v;
    int unsigned     kind;
    kind = $urandom_range(99);
    if (kind < 40) v = {$urandom(), $urandom()};
    else if (kind < 75) v = corner();
    else if (kind < 90) v = 64'($urandom_range(255));
    else v = -64'($urandom_range(255));
    // W forms: junk in the upper half, which the operation must ignore
    if (word && ($urandom_range(1) != 0)) v[63:32] = $urandom();
    return v;
  endfunction

  function automatic wk_br_mask_t random_mask();
    wk_br_mask_t m;
    m = '0;
    for (int unsigned b = 0; b < BR_CHECKPOINTS; b++) m[b] = ($urandom_range(3) == 0);
    return m;
  endfunction

  function automatic wk_exec_req_t make_req(wk_op_e op, bit word, longint unsigned a,
                                            longint unsigned b, wk_br_mask_t mask, bit rd_we);
    wk_exec_req_t r;
    r = '0;
    r.valid = 1'b1;
    r.uop.op = op;
    r.uop.fu = (op >= OP_DIV) ? FU_DIV : FU_MUL;
    r.uop.word = word;
    r.uop.rs2_used = 1'b1;
    r.uop.rd_we = rd_we;
    r.uop.pdst = wk_preg_t'($urandom_range(INT_PREGS - 1, 1));
    r.uop.br_mask = mask;
    r.uop.rob_ptr = wk_rob_ptr_t'($urandom());
    r.rs1 = a;
    r.rs2 = b;
    r.rs3 = {$urandom(), $urandom()};  // unused operand: junk
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Checks of this cycle's outputs against the model
  // ---------------------------------------------------------------------------------------
  task automatic check_outputs();
    bit exp_mul;
    bit exp_wake;
    bit exp_res;
    bit exp_req;
    exp_mul = mul_x3.valid && !kill_now(mul_x3.mask);
    if (mul_res.valid !== exp_mul) begin
      fail($sformatf("multiplier result valid %b, expected %b", mul_res.valid, exp_mul));
    end else if (exp_mul) begin
      mul_checked++;
      if (mul_res.data !== mul_x3.data) begin
        fail($sformatf("multiply result %h, expected %h", mul_res.data, mul_x3.data));
      end
      if (mul_res.pdst !== mul_x3.pdst || mul_res.rob_ptr !== mul_x3.rob_ptr ||
          mul_res.rd_we !== mul_x3.rd_we || mul_res.br_mask !== clear_now(
              mul_x3.mask
          )) begin
        fail("multiply destination, ROB pointer or mask wrong");
      end
    end
    if (mul_busy !== (mul_x2.valid || mul_x3.valid)) fail("multiplier busy wrong");

    exp_req = div_op.valid && (div_gnt_cycle < 0) && (cycle >= div_req_cycle);
    if (div_req !== exp_req) begin
      fail($sformatf(
           "divider request %b, expected %b (accepted %0d, request from %0d)",
           div_req,
           exp_req,
           div_accept_cycle,
           div_req_cycle
           ));
    end
    exp_wake = div_op.valid && div_op.rd_we && (div_gnt_cycle >= 0) && (cycle == div_gnt_cycle + 1);
    if (div_wakeup.valid !== exp_wake) begin
      fail($sformatf("divider wakeup %b, expected %b", div_wakeup.valid, exp_wake));
    end else if (exp_wake && (div_wakeup.pdst !== div_op.pdst || div_wakeup.fp !== 1'b0)) begin
      fail("divider wakeup names the wrong register");
    end
    exp_res = div_op.valid && (div_gnt_cycle >= 0) && (cycle == div_gnt_cycle + 2) &&
        !kill_now(div_op.mask);
    if (div_res.valid !== exp_res) begin
      fail($sformatf("divider result valid %b, expected %b", div_res.valid, exp_res));
    end else if (exp_res) begin
      div_checked++;
      if (div_res.data !== div_op.data) begin
        fail($sformatf("divide result %h, expected %h", div_res.data, div_op.data));
      end
      if (div_res.pdst !== div_op.pdst || div_res.rob_ptr !== div_op.rob_ptr ||
          div_res.rd_we !== div_op.rd_we || div_res.br_mask !== clear_now(
              div_op.mask
          )) begin
        fail("divide destination, ROB pointer or mask wrong");
      end
    end
    if (div_busy !== div_op.valid)
      fail($sformatf("divider busy %b, expected %b", div_busy, div_op.valid));
  endtask

  // ---------------------------------------------------------------------------------------
  // Model update for the edge at the end of this cycle
  // ---------------------------------------------------------------------------------------
  task automatic advance(op_t issued_mul, bit issued_div, op_t new_div, int unsigned iters);
    // Multiplier pipeline
    mul_x3 = mul_x2;
    if (mul_x3.valid && kill_now(mul_x3.mask)) begin
      mul_x3.valid = 1'b0;
      killed++;
    end
    mul_x3.mask = clear_now(mul_x3.mask);
    mul_x2 = issued_mul;
    // Divider
    if (div_op.valid) begin
      if (kill_now(div_op.mask)) begin
        div_op.valid = 1'b0;
        killed++;
      end else if (div_gnt_cycle >= 0 && cycle == div_gnt_cycle + 2) begin
        div_op.valid = 1'b0;  // the result left in this cycle
      end else begin
        if (div_gnt && div_gnt_cycle < 0) div_gnt_cycle = cycle;
        div_op.mask = clear_now(div_op.mask);
      end
    end
    if (issued_div) begin
      div_op = new_div;
      div_accept_cycle = cycle;
      div_req_cycle = (iters > 0) ? cycle + 1 + longint'(iters) : cycle + 2;
      div_gnt_cycle = -1;
      gnt_delay = $urandom_range(3);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Main loop: drive at the falling edge, check, then advance the model
  // ---------------------------------------------------------------------------------------
  initial begin
    op_t         none;
    op_t         m_op;
    op_t         d_op;
    bit          m_go;
    bit          d_go;
    int unsigned iters;
    none = '{default: 0};
    mul_x2 = none;
    mul_x3 = none;
    div_op = none;
    div_gnt_cycle = -1;
    errors = 0;
    op_seen = '{default: '{default: 0}};
    cycle = 0;
    mul_valid = 1'b0;
    div_valid = 1'b0;
    req = '0;
    br_update = '0;
    flush = 1'b0;
    div_gnt = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (mul_issued < MUL_OPS || div_issued < DIV_OPS || div_op.valid) begin
      @(negedge clk);
      cycle++;
      // Reset under traffic: everything in flight is dropped.
      if (cycle == longint'(RESET_AT)) begin
        rst_n = 1'b0;
        mul_valid = 1'b0;
        div_valid = 1'b0;
        div_gnt = 1'b0;
        br_update = '0;
        flush = 1'b0;
        mul_x2 = none;
        mul_x3 = none;
        div_op = none;
        div_gnt_cycle = -1;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      // Resolution and flush of this cycle
      br_update = '0;
      if ($urandom_range(9) == 0) begin
        br_update.valid = 1'b1;
        br_update.br_tag = wk_br_tag_t'($urandom_range(BR_CHECKPOINTS - 1));
        br_update.mispredict = ($urandom_range(3) == 0);
      end
      flush = ($urandom_range(299) == 0);
      if (flush) flushes++;

      // A multiply, dropped by the issue unit when this cycle kills it
      m_go = 1'b0;
      m_op = none;
      d_go = 1'b0;
      d_op = none;
      iters = 0;
      mul_valid = 1'b0;
      div_valid = 1'b0;
      if (mul_issued < MUL_OPS && $urandom_range(2) != 0) begin
        wk_op_e          op;
        bit              word;
        longint unsigned a;
        longint unsigned b;
        wk_br_mask_t     mask;
        int unsigned     pick;
        pick = $urandom_range(4);
        op = (pick == 4) ? OP_MUL : wk_op_e'(32'(OP_MUL) + pick);
        word = (pick == 4);
        a = operand(word);
        b = operand(word);
        mask = random_mask();
        req = make_req(op, word, a, b, clear_now(mask), $urandom_range(9) != 0);
        if (!kill_now(mask)) begin
          m_go = 1'b1;
          mul_valid = 1'b1;
          m_op.valid = 1'b1;
          m_op.mask = clear_now(mask);
          m_op.pdst = req.uop.pdst;
          m_op.rob_ptr = req.uop.rob_ptr;
          m_op.rd_we = req.uop.rd_we;
          m_op.data = wk_ref_muldiv(32'(op), word, a, b);
          mul_issued++;
          if (op != OP_MUL) mulh_seen++;
          op_seen[32'(op)-32'(OP_MUL)][word]++;
        end
      end
      // A divide when the divider is idle (the port carries one op per cycle)
      if (!m_go && div_issued < DIV_OPS && !div_op.valid && $urandom_range(1) == 0) begin
        wk_op_e          op;
        bit              word;
        longint unsigned a;
        longint unsigned b;
        wk_br_mask_t     mask;
        op = wk_op_e'(32'(OP_DIV) + $urandom_range(3));
        word = ($urandom_range(1) != 0);
        a = operand(word);
        b = ($urandom_range(7) == 0) ? 64'h0 : operand(word);
        if ($urandom_range(15) == 0) begin  // signed overflow
          a = word ? {$urandom(), 32'h8000_0000} : MIN64;
          b = word ? {$urandom(), 32'hFFFF_FFFF} : 64'hFFFF_FFFF_FFFF_FFFF;
        end
        mask = ($urandom_range(2) == 0) ? random_mask() : '0;
        req  = make_req(op, word, a, b, clear_now(mask), $urandom_range(9) != 0);
        if (!kill_now(mask)) begin
          d_go = 1'b1;
          div_valid = 1'b1;
          d_op.valid = 1'b1;
          d_op.mask = clear_now(mask);
          d_op.pdst = req.uop.pdst;
          d_op.rob_ptr = req.uop.rob_ptr;
          d_op.rd_we = req.uop.rd_we;
          d_op.data = wk_ref_muldiv(32'(op), word, a, b);
          iters = wk_ref_div_iters(32'(op), word, a, b);
          div_issued++;
          if (word ? (b[31:0] == 32'h0) : (b == 64'h0)) div_zero_seen++;
          if (word ? (a[31:0] == 32'h8000_0000 && b[31:0] == 32'hFFFF_FFFF) :
              (a == MIN64 && b == 64'hFFFF_FFFF_FFFF_FFFF)) begin
            if (op == OP_DIV || op == OP_REM) div_overflow_seen++;
          end
          if (word) div_word_seen++;
          op_seen[32'(op)-32'(OP_MUL)][word]++;
          if (iters == 0) early_seen++;
          if (iters >= 60) long_div_seen++;
        end
      end
      if (!m_go && !d_go) req.valid = 1'b0;

      // The slot grant, after a random delay, only while the divider asks
      div_gnt = 1'b0;
      if (div_req) begin
        if (gnt_delay == 0) div_gnt = 1'b1;
        else gnt_delay--;
      end

      #0.5;
      check_outputs();
      advance(m_op, d_go, d_op, iters);
    end

    repeat (4) @(negedge clk);
    $display("tb_muldiv: %0d multiplies and %0d divides checked, %0d killed, %0d flushes",
             mul_checked, div_checked, killed, flushes);
    $display("tb_muldiv: divide by zero %0d, overflow %0d, W forms %0d, no iteration %0d,",
             div_zero_seen, div_overflow_seen, div_word_seen, early_seen);
    $display("tb_muldiv: 60 or more iterations %0d, upper-half multiplies %0d", long_div_seen,
             mulh_seen);
    if (mul_checked < MUL_OPS / 2 || div_checked < DIV_OPS / 2 || killed < 100 ||
        flushes < 10 || div_zero_seen < 50 || div_overflow_seen < 10 || div_word_seen < 200 ||
        early_seen < 50 || long_div_seen < 10 || mulh_seen < 1000) begin
      fail("coverage of the corner classes too low");
    end
    // Every multiply kind (MULW is OP_MUL with word) and every divide kind in both forms
    for (int unsigned k = 0; k < OP_KINDS; k++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        bit          needed;
        int unsigned minimum;
        wk_op_e      kind;
        kind = wk_op_e'(32'(OP_MUL) + k);
        needed = (k >= 4) || (k == 0) || (w == 0);
        minimum = (k < 4) ? MIN_PER_MUL : MIN_PER_DIV;
        if (needed && op_seen[k][w] < minimum) begin
          fail($sformatf(
               "operation %s (W form %0d) issued only %0d times", kind.name(), w, op_seen[k][w]));
        end
      end
    end
    if (errors != 0) $fatal(1, "tb_muldiv: FAILED with %0d errors", errors);
    $display("tb_muldiv: PASSED");
    $finish;
  end

  // Time limit
  initial begin
    #2ms;
    $fatal(1, "tb_muldiv: time limit");
  end

endmodule
