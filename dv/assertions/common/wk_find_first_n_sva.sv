// wk_find_first_n_sva: checker for wk_find_first_n, bound to every instance (combinational
// cell: deferred immediate assertions). Each select is one-hot or zero, a subset of the
// requests, present exactly when valid_o says so, and above the previous select; a_gnt_spec:
// select k is the one-hot (k+1)-th lowest set bit of req_i. a_gnt_spec and a_count are the twins
// of the SymbiYosys harness's properties (dv/formal/find_first_n, same names after the prefix):
// the cell has no clock, so the twins are deferred immediate assertions.
module wk_find_first_n_sva #(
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

  always_comb begin
    a_gnt_spec : assert final (gnt_o == first_k(req_i));
    for (int unsigned k = 0; k < K; k++) begin
      a_onehot : assert final ($onehot0(gnt_o[k]));
      a_requested : assert final ((gnt_o[k] & ~req_i) == '0);
      a_valid : assert final (valid_o[k] == (gnt_o[k] != '0));
      a_count : assert final (valid_o[k] == ($countones(req_i) > k));
      // Ordered: a select lies above the previous one (so the selects are also disjoint).
      if (k > 0) begin
        a_ordered : assert final (gnt_o[k] == '0 || gnt_o[k] > gnt_o[k-1]);
      end
    end
  end

endmodule
