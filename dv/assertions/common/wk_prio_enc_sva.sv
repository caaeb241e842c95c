// wk_prio_enc_sva: checker for wk_prio_enc, bound to every instance (combinational cell:
// deferred immediate assertions). valid_o is any request, and the indexed bit is set with no
// set bit below it; a_idx_spec: the index is that of the lowest set bit, 0 when none is set.
// a_valid and a_idx_spec are the twins of the SymbiYosys harness's properties
// (dv/formal/prio_enc, same names after the prefix): the cell has no clock, so the twins are
// deferred immediate assertions.
module wk_prio_enc_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic [       N-1:0] req_i,
    input logic [IdxWidth-1:0] idx_o,
    input logic                valid_o
);

  // Index of the lowest set bit, 0 when none is set.
  function automatic logic [IdxWidth-1:0] lowest_idx(logic [N-1:0] req);
    logic [IdxWidth-1:0] idx;
    idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req[i]) idx = IdxWidth'(i);
    end
    return idx;
  endfunction

  logic [N-1:0] below_idx;

  always_comb begin
    below_idx = '0;
    for (int unsigned i = 0; i < N; i++) below_idx[i] = (i < 32'(idx_o));
  end

  always_comb begin
    a_valid : assert final (valid_o == (req_i != '0));
    a_idx_lowest : assert final (!valid_o || (req_i[idx_o] && (req_i & below_idx) == '0));
    a_idx_spec : assert final (idx_o == lowest_idx(req_i));
  end

endmodule
