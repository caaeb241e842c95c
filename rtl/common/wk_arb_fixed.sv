// wk_arb_fixed: fixed-priority arbiter, the lowest-index request wins.
// Combinational: gnt_o is one-hot, or zero when req_i is zero. The "any lower request" terms are
// a parallel prefix OR ($clog2(N) levels), so a wide vector keeps a short path.
module wk_arb_fixed #(
    parameter int unsigned N = 4
) (
    input  logic [N-1:0] req_i,  // requests
    output logic [N-1:0] gnt_o   // grant, one-hot or zero
);

  if (N < 1) begin : g_bad_n
    $error("wk_arb_fixed: N must be at least 1");
  end

  localparam int unsigned Levels = (N > 1) ? $clog2(N) : 1;

  // upto[l][i]: OR of req_i[i-2^l+1 .. i]; upto[Levels][i]: OR of req_i[0 .. i].
  logic [Levels:0][N-1:0] upto;

  assign upto[0] = req_i;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    for (genvar i = 0; i < N; i++) begin : g_bit
      if (i >= (1 << l)) begin : g_or
        assign upto[l+1][i] = upto[l][i] | upto[l][i-(1<<l)];
      end else begin : g_pass
        assign upto[l+1][i] = upto[l][i];
      end
    end
  end

  assign gnt_o[0] = req_i[0];
  for (genvar i = 1; i < N; i++) begin : g_gnt
    assign gnt_o[i] = req_i[i] & ~upto[Levels][i-1];
  end

endmodule
