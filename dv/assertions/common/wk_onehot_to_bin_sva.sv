// wk_onehot_to_bin_sva: checker for wk_onehot_to_bin, bound to every instance (combinational
// cell: deferred immediate assertions). The caller's input must be one-hot or zero.
module wk_onehot_to_bin_sva #(
    parameter int unsigned N = 4
) (
    input logic [N-1:0] onehot_i
);

  always_comb begin
    a_input_onehot : assert final ($onehot0(onehot_i));
  end

endmodule
