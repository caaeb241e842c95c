// wk_arb_rr: round-robin arbiter over N requesters.
// Combinational grant: the first request at or above the priority pointer, wrapping to the
// lowest request; gnt_o is one-hot, or zero when req_i is zero.
// Handshake: accept_i says the grant was taken this cycle; only then does the pointer move to
// the index above the granted one. A waiting request keeps the grant unless a new request nearer
// the pointer arrives. A request that stays high is granted after at most N-1 accepted grants to
// others.
// Reset: asynchronous, pointer at index 0.
module wk_arb_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,     // clock
    input  logic         rst_ni,    // asynchronous reset, active low
    input  logic [N-1:0] req_i,     // requests
    input  logic         accept_i,  // the grant was taken this cycle
    output logic [N-1:0] gnt_o      // grant, one-hot or zero
);

  if (N < 1) begin : g_bad_n
    $error("wk_arb_rr: N must be at least 1");
  end

  // The pointer is kept as a mask of the indices at or above it.
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_any;

  assign req_masked = req_i & mask_q;

  wk_arb_fixed #(
      .N(N)
  ) u_arb_masked (
      .req_i(req_masked),
      .gnt_o(gnt_masked)
  );

  wk_arb_fixed #(
      .N(N)
  ) u_arb_any (
      .req_i(req_i),
      .gnt_o(gnt_any)
  );

  assign gnt_o = (|req_masked) ? gnt_masked : gnt_any;

  // Next pointer: the indices strictly above the grant (none after index N-1: wrap to 0).
  assign mask_d[0] = 1'b0;
  for (genvar i = 1; i < N; i++) begin : g_mask
    assign mask_d[i] = mask_d[i-1] | gnt_o[i-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '1;
    else if (accept_i && |req_i) mask_q <= (mask_d == '0) ? '1 : mask_d;
  end

endmodule
