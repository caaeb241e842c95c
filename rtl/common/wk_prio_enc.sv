// wk_prio_enc: priority encoder, index of the lowest set bit.
// Combinational: idx_o is the index of the lowest set bit of req_i and valid_o says one is set
// (idx_o is 0 when none is). Built from wk_arb_fixed and wk_onehot_to_bin.
module wk_prio_enc #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0] req_i,   // input vector
    output logic [IdxWidth-1:0] idx_o,   // index of the lowest set bit
    output logic                valid_o  // some bit is set
);

  if (N < 1) begin : g_bad_n
    $error("wk_prio_enc: N must be at least 1");
  end

  logic [N-1:0] lowest;

  wk_arb_fixed #(
      .N(N)
  ) u_lowest (
      .req_i(req_i),
      .gnt_o(lowest)
  );

  wk_onehot_to_bin #(
      .N(N)
  ) u_index (
      .onehot_i(lowest),
      .bin_o   (idx_o)
  );

  assign valid_o = |req_i;

endmodule
