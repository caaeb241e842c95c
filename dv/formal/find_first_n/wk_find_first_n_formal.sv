// wk_find_first_n_formal: SymbiYosys harness of wk_find_first_n, bound into the proved instance.
// Combinational: immediate assertions over any req_i; each has a twin of the same name after its
// f_ prefix (a_) in wk_find_first_n_sva, which the Verilator unit test runs. f_gnt_spec is the
// equivalence with the specification: select k is the one-hot (k+1)-th lowest set bit of req_i,
// zero when req_i has k or fewer set bits.
module wk_find_first_n_formal #(
    parameter int unsigned N = 8,
    parameter int unsigned K = 2
) (
    input logic [N-1:0]        req_i,
    input logic [K-1:0][N-1:0] gnt_o,
    input logic [K-1:0]        valid_o
);

  // One-hot selects of the K lowest set bits, counting set bits from index 0 upward.
  function automatic logic [K-1:0][N-1:0] first_k(logic [N-1:0] req);
    logic        [K-1:0][N-1:0] gnt;
    int unsigned                seen;
    gnt  = '0;
    seen = 0;
    for (int unsigned i = 0; i < N; i++) begin
      if (req[i]) begin
        for (int unsigned k = 0; k < K; k++) begin
          if (seen == k) gnt[k][i] = 1'b1;
        end
        seen++;
      end
    end
    return gnt;
  endfunction

  // Number of set bits.
  function automatic int unsigned ones(logic [N-1:0] req);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < N; i++) count += 32'(req[i]);
    return count;
  endfunction

  logic [K-1:0][N-1:0] gnt_exp;
  logic [K-1:0]        valid_exp;

  assign gnt_exp = first_k(req_i);

  always_comb begin
    for (int unsigned k = 0; k < K; k++) valid_exp[k] = (ones(req_i) > k);
  end

  always_comb begin
    f_gnt_spec : assert (gnt_o == gnt_exp);
    f_count : assert (valid_o == valid_exp);
  end

endmodule
