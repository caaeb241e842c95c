// wk_find_first_n_sva: checker for wk_find_first_n, bound to every instance (combinational
// cell: deferred immediate assertions). Each select is one-hot or zero, a subset of the
// requests, present exactly when valid_o says so, and above the previous select.
module wk_find_first_n_sva #(
    parameter int unsigned N = 8,
    parameter int unsigned K = 2
) (
    input logic [N-1:0]        req_i,
    input logic [K-1:0][N-1:0] gnt_o,
    input logic [K-1:0]        valid_o
);

  always_comb begin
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
