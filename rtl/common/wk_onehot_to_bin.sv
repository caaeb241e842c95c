// wk_onehot_to_bin: index of the set bit of a one-hot vector.
// Combinational. onehot_i must be one-hot or zero (zero gives index 0); anything else is a
// caller error, flagged by the checker. Each output bit is the OR of the input bits whose index
// has that bit set.
module wk_onehot_to_bin #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0] onehot_i,  // one-hot or zero
    output logic [IdxWidth-1:0] bin_o      // index of the set bit
);

  if (N < 1) begin : g_bad_n
    $error("wk_onehot_to_bin: N must be at least 1");
  end

  for (genvar b = 0; b < IdxWidth; b++) begin : g_bit
    logic [N-1:0] has_bit;  // inputs whose index has bit b set
    for (genvar i = 0; i < N; i++) begin : g_in
      if (((i >> b) & 1) != 0) begin : g_set
        assign has_bit[i] = onehot_i[i];
      end else begin : g_clear
        assign has_bit[i] = 1'b0;
      end
    end
    assign bin_o[b] = |has_bit;
  end

  // Index 0 sets no output bit.
  logic unused_index0;
  assign unused_index0 = onehot_i[0];

endmodule
