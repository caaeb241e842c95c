// wk_find_first_n: the K lowest set bits of a vector, as K one-hot selects.
// Combinational: gnt_o[k] selects the (k+1)-th lowest set bit of req_i and valid_o[k] says it
// exists (gnt_o[k] is zero otherwise). The selects are disjoint and in index order. Used for
// allocating up to K entries per cycle (free lists, issue select).
// Built as K fixed-priority stages, each removing its grant from the vector for the next.
module wk_find_first_n #(
    parameter int unsigned N = 8,
    parameter int unsigned K = 2
) (
    input  logic [N-1:0]        req_i,   // input vector
    output logic [K-1:0][N-1:0] gnt_o,   // one-hot select of the (k+1)-th lowest set bit
    output logic [K-1:0]        valid_o  // that bit exists
);

  if (N < 1 || K < 1 || K > N) begin : g_bad_param
    $error("wk_find_first_n: need 1 <= K <= N");
  end

  logic [K:0][N-1:0] remaining;

  assign remaining[0] = req_i;

  for (genvar k = 0; k < K; k++) begin : g_stage
    wk_arb_fixed #(
        .N(N)
    ) u_lowest (
        .req_i(remaining[k]),
        .gnt_o(gnt_o[k])
    );
    assign valid_o[k] = |remaining[k];
    assign remaining[k+1] = remaining[k] & ~gnt_o[k];
  end

  logic unused_remaining;
  assign unused_remaining = ^remaining[K];

endmodule
