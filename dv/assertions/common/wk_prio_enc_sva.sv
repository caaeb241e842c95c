// wk_prio_enc_sva: checker for wk_prio_enc, bound to every instance (combinational cell:
// deferred immediate assertions). valid_o is any request, and the indexed bit is set with no
// set bit below it.
module wk_prio_enc_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic [       N-1:0] req_i,
    input logic [IdxWidth-1:0] idx_o,
    input logic                valid_o
);

  logic [N-1:0] below_idx;

  always_comb begin
    below_idx = '0;
    for (int unsigned i = 0; i < N; i++) below_idx[i] = (i < 32'(idx_o));
  end

  always_comb begin
    a_valid : assert final (valid_o == (req_i != '0));
    a_idx_lowest : assert final (!valid_o || (req_i[idx_o] && (req_i & below_idx) == '0));
  end

endmodule
