// wk_mul: 64 x 64 multiplier, three pipelined stages, one op per cycle.
// MUL, MULH, MULHSU, MULHU and MULW (OP_MUL with word). The operands are extended to 65-bit
// signed values and split into four 16-bit digits (the top digit 17 bits, signed).
// EX1: sixteen 17 x 17 signed digit products, each reduced to two 34-bit carry-save vectors
// (no carry-propagate add), registered. EX2: carry-save reduction of the 32 shifted vectors and
// one constant to two 128-bit vectors (3:2 compressors), registered. EX3: 128-bit add and
// result select; res_o is combinational in EX3 and wk_exu registers it onto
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
  localparam int unsigned DIGIT_N = DIGIT_W + 1;  // bits of a signed digit
  localparam int unsigned PP_N = DIGITS * DIGITS;
  localparam int unsigned PP_W = 2 * DIGIT_N;  // signed 17 x 17 product
  localparam int unsigned PP_ROWS = DIGIT_N + 1;  // partial-product rows and the constant row
  localparam int unsigned X2_ROWS = 2 * PP_N + 1;  // two vectors per product and the offset
  localparam int unsigned PROD_W = 2 * XLEN;

  // Operands per digit count of a 3:2 reduction level: N -> 2 * (N / 3) + N % 3.
  function automatic int unsigned level_count(int unsigned rows, int unsigned level);
    int unsigned n;
    n = rows;
    for (int unsigned l = 0; l < level; l++) n = 2 * (n / 3) + (n % 3);
    return n;
  endfunction

  function automatic int unsigned level_total(int unsigned rows);
    int unsigned l;
    l = 0;
    while (level_count(rows, l) > 2) l++;
    return l;
  endfunction

  localparam int unsigned PP_LEVELS = level_total(PP_ROWS);
  localparam int unsigned LEVELS = level_total(X2_ROWS);

  // A digit product a * b (17-bit signed digits) is registered as the two vectors of the
  // unsigned value a * b + 2**(PP_W-1), which lies in [0, 2**PP_W) (modified Baugh-Wooley form,
  // see EX1). EX2 adds this constant: minus the sum of those offsets at the digit positions,
  // modulo 2**128 (an offset shifted past bit 127 is zero).
  function automatic logic [PROD_W-1:0] offset_fix();
    logic [PROD_W-1:0] k;
    k = '0;
    for (int unsigned i = 0; i < DIGITS; i++) begin
      for (int unsigned j = 0; j < DIGITS; j++) begin
        k = k - (PROD_W'(1) << (PP_W - 1 + DIGIT_W * (i + j)));
      end
    end
    return k;
  endfunction

  localparam logic [PROD_W-1:0] OFFSET_FIX = offset_fix();

  typedef struct packed {
    logic        rd_we;
    wk_preg_t    pdst;
    wk_rob_ptr_t rob_ptr;
    wk_br_mask_t br_mask;
    wk_op_e      op;
    logic        word;
  } mul_meta_t;

  // ---------------------------------------------------------------------------------------
  // EX1: digit products in carry-save form
  // ---------------------------------------------------------------------------------------
  logic                           a_signed;
  logic                           b_signed;
  logic      [  XLEN:0]           a_ext;
  logic      [  XLEN:0]           b_ext;
  logic      [PP_N-1:0][PP_W-1:0] pp_sum_x1;
  logic      [PP_N-1:0][PP_W-1:0] pp_carry_x1;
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

  // For signed 17-bit digits a and b (n = 17):
  //   a * b = sum over r, c < 16 of a[r] b[c] 2**(r+c) + a[16] b[16] 2**32
  //           - sum over c < 16 of a[16] b[c] 2**(16+c) - sum over r < 16 of a[r] b[16] 2**(16+r),
  // and -x 2**k = ~x 2**k - 2**k for a bit x, so a * b + 2**33 is the sum of the bits a[r] b[c]
  // at r + c, inverted where exactly one of r and c is 16, plus 2**17. That sum is below 2**34,
  // so the 3:2 reduction of its rows to two vectors loses no carry at 34 bits.
  for (genvar i = 0; i < DIGITS; i++) begin : g_row
    for (genvar j = 0; j < DIGITS; j++) begin : g_col
      logic signed [  DIGIT_W:0]                        a_digit;
      logic signed [  DIGIT_W:0]                        b_digit;
      logic        [PP_ROWS-1:0][   PP_W-1:0]           pp_bits;
      logic        [PP_LEVELS:0][PP_ROWS-1:0][PP_W-1:0] pp_row;
      assign a_digit = digit(a_ext, i);
      assign b_digit = digit(b_ext, j);

      // Row r holds a[r] b[c] at bit r + c; the last row holds the constant 2**17.
      always_comb begin
        pp_bits = '0;
        for (int unsigned r = 0; r < DIGIT_N; r++) begin
          for (int unsigned c = 0; c < DIGIT_N; c++) begin
            pp_bits[r][r+c] = (a_digit[r] & b_digit[c]) ^ ((r == DIGIT_W) != (c == DIGIT_W));
          end
        end
        pp_bits[DIGIT_N][DIGIT_N] = 1'b1;
      end

      assign pp_row[0] = pp_bits;

      // 3:2 levels as in EX2; leftovers pass.
      for (genvar l = 0; l < PP_LEVELS; l++) begin : g_pp_level
        localparam int unsigned N = level_count(PP_ROWS, l);
        localparam int unsigned NEXT = level_count(PP_ROWS, l + 1);
        for (genvar g = 0; g < N / 3; g++) begin : g_csa
          logic [PP_W-1:0] x, y, z;
          assign x = pp_row[l][3*g];
          assign y = pp_row[l][3*g+1];
          assign z = pp_row[l][3*g+2];
          assign pp_row[l+1][2*g] = x ^ y ^ z;
          assign pp_row[l+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
        end
        for (genvar r = 0; r < N % 3; r++) begin : g_pass
          assign pp_row[l+1][2*(N/3)+r] = pp_row[l][3*(N/3)+r];
        end
        for (genvar u = NEXT; u < PP_ROWS; u++) begin : g_unused
          assign pp_row[l+1][u] = '0;
        end
      end

      assign pp_sum_x1[i*DIGITS+j]   = pp_row[PP_LEVELS][0];
      assign pp_carry_x1[i*DIGITS+j] = pp_row[PP_LEVELS][1];

      // Level outputs beyond the last level's two vectors are zero by construction.
      logic unused_pp_row;
      assign unused_pp_row = ^pp_row;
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
  logic      [PP_N-1:0][PP_W-1:0] x2_pp_sum_q;
  logic      [PP_N-1:0][PP_W-1:0] x2_pp_carry_q;
  logic                           x2_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x2_valid_q <= 1'b0;
    else x2_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x2_meta_q     <= meta_x1;
      x2_pp_sum_q   <= pp_sum_x1;
      x2_pp_carry_q <= pp_carry_x1;
    end
  end

  assign x2_live = x2_valid_q && !op_kill(x2_meta_q.br_mask, br_update_i, flush_i);

  // Level 0: both vectors of each product, zero-extended and shifted to its digit position,
  // and the constant that removes the offsets.
  logic [LEVELS:0][X2_ROWS-1:0][PROD_W-1:0] csa;

  for (genvar i = 0; i < DIGITS; i++) begin : g_place_row
    for (genvar j = 0; j < DIGITS; j++) begin : g_place_col
      logic [PROD_W-1:0] s_ext;
      logic [PROD_W-1:0] c_ext;
      assign s_ext = PROD_W'(x2_pp_sum_q[i*DIGITS+j]);
      assign c_ext = PROD_W'(x2_pp_carry_q[i*DIGITS+j]);
      assign csa[0][2*(i*DIGITS+j)] = s_ext << (DIGIT_W * (i + j));
      assign csa[0][2*(i*DIGITS+j)+1] = c_ext << (DIGIT_W * (i + j));
    end
  end
  assign csa[0][X2_ROWS-1] = OFFSET_FIX;

  // Each level compresses groups of three into a sum and a shifted carry; leftovers pass.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned N = level_count(X2_ROWS, l);
    localparam int unsigned NEXT = level_count(X2_ROWS, l + 1);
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
    for (genvar u = NEXT; u < X2_ROWS; u++) begin : g_unused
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
