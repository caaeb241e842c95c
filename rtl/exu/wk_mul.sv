// wk_mul: 64 x 64 multiplier, three pipelined stages, one op per cycle.
// MUL, MULH, MULHSU, MULHU and MULW (OP_MUL with word). The operands are extended to 65-bit
// signed values and split into four 16-bit digits (the top digit 17 bits, signed).
// EX1: sixteen 17 x 17 signed digit products, registered. EX2: carry-save reduction of the
// shifted products to two 128-bit vectors (3:2 compressors, six levels), registered. EX3:
// 128-bit add and result select; res_o is combinational in EX3 and wk_exu registers it onto
// result bus 1 (an op in EX1 in cycle e is on the bus in e+3). The product is exact modulo
// 2**128. Every stage drops ops killed by mask or flush and clears resolved mask bits.
module wk_mul
  import wk_pkg::*;
  import wk_isu_pkg::*;
  import wk_exu_pkg::*;
(
    input  logic           clk_i,        // clock
    input  logic           rst_ni,       // reset, active low
    // EX1
    input  logic           valid_i,      // a multiply enters (kills of this cycle applied)
    input  wk_exec_req_t   req_i,        // op and operands
    // Recovery
    input  wk_br_update_t  br_update_i,  // mask clear, kill
    input  logic           flush_i,      // kill everything
    // EX3
    output wk_exu_result_t res_o,        // result of the op in EX3
    output logic           busy_o        // an op is in EX2 or EX3
);

  localparam int unsigned DIGITS = 4;
  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned PP_N = DIGITS * DIGITS;
  localparam int unsigned PP_W = 2 * (DIGIT_W + 1);  // signed 17 x 17 product
  localparam int unsigned PROD_W = 2 * XLEN;

  // Operands per digit count of a 3:2 reduction level: N -> 2 * (N / 3) + N % 3.
  function automatic int unsigned level_count(int unsigned level);
    int unsigned n;
    n = PP_N;
    for (int unsigned l = 0; l < level; l++) n = 2 * (n / 3) + (n % 3);
    return n;
  endfunction

  function automatic int unsigned level_total();
    int unsigned l;
    l = 0;
    while (level_count(l) > 2) l++;
    return l;
  endfunction

  localparam int unsigned LEVELS = level_total();

  typedef struct packed {
    logic        rd_we;
    wk_preg_t    pdst;
    wk_rob_ptr_t rob_ptr;
    wk_br_mask_t br_mask;
    wk_op_e      op;
    logic        word;
  } mul_meta_t;

  // ---------------------------------------------------------------------------------------
  // EX1: digit products
  // ---------------------------------------------------------------------------------------
  logic                           a_signed;
  logic                           b_signed;
  logic      [  XLEN:0]           a_ext;
  logic      [  XLEN:0]           b_ext;
  logic      [PP_N-1:0][PP_W-1:0] pp_x1;
  mul_meta_t                      meta_x1;

  assign a_signed = (req_i.uop.op == OP_MULH) || (req_i.uop.op == OP_MULHSU);
  assign b_signed = (req_i.uop.op == OP_MULH);
  assign a_ext = {a_signed & req_i.rs1[XLEN-1], req_i.rs1};
  assign b_ext = {b_signed & req_i.rs2[XLEN-1], req_i.rs2};

  // Digit d of an extended operand: bits [16d+15:16d], the top one with the extension bit.
  function automatic logic signed [DIGIT_W:0] digit(logic [XLEN:0] x, int unsigned d);
    logic signed [DIGIT_W:0] v;
    if (d == DIGITS - 1) v = x[XLEN:XLEN-DIGIT_W];
    else v = {1'b0, x[d*DIGIT_W+:DIGIT_W]};
    return v;
  endfunction

  for (genvar i = 0; i < DIGITS; i++) begin : g_row
    for (genvar j = 0; j < DIGITS; j++) begin : g_col
      logic signed [DIGIT_W:0] a_digit;
      logic signed [DIGIT_W:0] b_digit;
      logic signed [ PP_W-1:0] digit_product;  // operands signed: extended to PP_W first
      assign a_digit = digit(a_ext, i);
      assign b_digit = digit(b_ext, j);
      assign digit_product = a_digit * b_digit;
      assign pp_x1[i*DIGITS+j] = digit_product;
    end
  end

  always_comb begin
    meta_x1.rd_we = req_i.uop.rd_we;
    meta_x1.pdst = req_i.uop.pdst;
    meta_x1.rob_ptr = req_i.uop.rob_ptr;
    meta_x1.br_mask = br_mask_clear(req_i.uop.br_mask, br_update_i);
    meta_x1.op = req_i.uop.op;
    meta_x1.word = req_i.uop.word;
  end

  // ---------------------------------------------------------------------------------------
  // EX2: carry-save reduction
  // ---------------------------------------------------------------------------------------
  logic                           x2_valid_q;
  mul_meta_t                      x2_meta_q;
  logic      [PP_N-1:0][PP_W-1:0] x2_pp_q;
  logic                           x2_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x2_valid_q <= 1'b0;
    else x2_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x2_meta_q <= meta_x1;
      x2_pp_q   <= pp_x1;
    end
  end

  assign x2_live = x2_valid_q && !op_kill(x2_meta_q.br_mask, br_update_i, flush_i);

  // Level 0: each signed product, sign-extended and shifted to its digit position.
  logic [LEVELS:0][PP_N-1:0][PROD_W-1:0] csa;

  for (genvar i = 0; i < DIGITS; i++) begin : g_place_row
    for (genvar j = 0; j < DIGITS; j++) begin : g_place_col
      logic signed [  PP_W-1:0] p;
      logic signed [PROD_W-1:0] p_ext;
      assign p = x2_pp_q[i*DIGITS+j];
      assign p_ext = PROD_W'(p);
      assign csa[0][i*DIGITS+j] = p_ext << (DIGIT_W * (i + j));
    end
  end

  // Each level compresses groups of three into a sum and a shifted carry; leftovers pass.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned N = level_count(l);
    localparam int unsigned NEXT = level_count(l + 1);
    for (genvar g = 0; g < N / 3; g++) begin : g_csa
      logic [PROD_W-1:0] x, y, z;
      assign x = csa[l][3*g];
      assign y = csa[l][3*g+1];
      assign z = csa[l][3*g+2];
      assign csa[l+1][2*g] = x ^ y ^ z;
      assign csa[l+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    for (genvar r = 0; r < N % 3; r++) begin : g_pass
      assign csa[l+1][2*(N/3)+r] = csa[l][3*(N/3)+r];
    end
    for (genvar u = NEXT; u < PP_N; u++) begin : g_unused
      assign csa[l+1][u] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // EX3: carry-propagate add and select
  // ---------------------------------------------------------------------------------------
  logic                   x3_valid_q;
  mul_meta_t              x3_meta_q;
  logic      [PROD_W-1:0] x3_sum_q;
  logic      [PROD_W-1:0] x3_carry_q;
  mul_meta_t              x3_meta_d;
  logic      [PROD_W-1:0] product;
  wk_xlen_t               result;

  always_comb begin
    x3_meta_d = x2_meta_q;
    x3_meta_d.br_mask = br_mask_clear(x2_meta_q.br_mask, br_update_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x3_valid_q <= 1'b0;
    else x3_valid_q <= x2_live;
  end

  always_ff @(posedge clk_i) begin
    if (x2_live) begin
      x3_meta_q  <= x3_meta_d;
      x3_sum_q   <= csa[LEVELS][0];
      x3_carry_q <= csa[LEVELS][1];
    end
  end

  assign product = x3_sum_q + x3_carry_q;

  always_comb begin
    if (x3_meta_q.op == OP_MUL) begin
      result = x3_meta_q.word ? {{(XLEN - 32) {product[31]}}, product[31:0]} : product[XLEN-1:0];
    end else begin
      result = product[PROD_W-1:XLEN];
    end
    res_o.valid = x3_valid_q && !op_kill(x3_meta_q.br_mask, br_update_i, flush_i);
    res_o.rd_we = x3_meta_q.rd_we;
    res_o.pdst = x3_meta_q.pdst;
    res_o.rob_ptr = x3_meta_q.rob_ptr;
    res_o.br_mask = br_mask_clear(x3_meta_q.br_mask, br_update_i);
    res_o.data = result;
  end

  assign busy_o = x2_valid_q || x3_valid_q;

  // Level outputs beyond the last level's two vectors are zero by construction.
  logic unused_csa;
  assign unused_csa = ^csa;

  // The valid bit of the request is valid_i; rs3 and the other payload fields are unused.
  logic unused_req;
  assign unused_req = ^{req_i.valid, req_i.rs3, req_i.uop};

endmodule
