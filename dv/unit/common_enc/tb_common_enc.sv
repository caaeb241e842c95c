// tb_common_enc: unit test of wk_onehot_to_bin, wk_prio_enc and wk_find_first_n against
// reference loops. Every legal input for N up to 8 (each one-hot vector and zero for
// wk_onehot_to_bin, every vector for the others); for wider N, random vectors whose bit
// density changes from sparse to dense.
module tb_common_enc;

  localparam int unsigned RandomVectors = 20000;
  localparam int unsigned NumOh = 5;
  localparam int unsigned OhSizes[NumOh] = '{1, 2, 5, 8, 96};
  localparam int unsigned NumPe = 4;
  localparam int unsigned PeSizes[NumPe] = '{1, 3, 8, 96};
  localparam int unsigned NumFf = 5;
  localparam int unsigned FfSizes[NumFf] = '{1, 5, 8, 20, 96};
  localparam int unsigned FfCounts[NumFf] = '{1, 2, 3, 3, 3};
  localparam int unsigned NumBlocks = NumOh + NumPe + NumFf;

  int unsigned errors[NumBlocks];
  int unsigned vectors[NumBlocks];
  bit done[NumBlocks];

  // A random vector of n bits, each set with a probability that depends on the vector number.
  function automatic logic [127:0] random_vector(int unsigned n, int unsigned number);
    automatic int unsigned density_pct[5] = '{1, 5, 30, 70, 97};
    automatic int unsigned pct = density_pct[number%5];
    logic [127:0] vec = '0;
    for (int unsigned i = 0; i < n; i++) vec[i] = ($urandom_range(99) < pct);
    return vec;
  endfunction

  for (genvar b = 0; b < NumOh; b++) begin : g_onehot_to_bin
    localparam int unsigned N = OhSizes[b];
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

    logic [       N-1:0] onehot;
    logic [IdxWidth-1:0] bin;

    wk_onehot_to_bin #(
        .N(N)
    ) u_dut (
        .onehot_i(onehot),
        .bin_o   (bin)
    );

    initial begin
      for (int unsigned i = 0; i <= N; i++) begin
        // i == N: the zero vector, index 0.
        onehot = (i < N) ? N'(1) << i : '0;
        #1;
        vectors[b]++;
        if (32'(bin) != ((i < N) ? i : 0)) begin
          errors[b]++;
          $display("ERROR onehot_to_bin N=%0d: %b gives %0d", N, onehot, bin);
        end
      end
      done[b] = 1'b1;
    end
  end

  for (genvar b = 0; b < NumPe; b++) begin : g_prio_enc
    localparam int unsigned N = PeSizes[b];
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
    localparam int unsigned Block = NumOh + b;

    logic [       N-1:0] req;
    logic [IdxWidth-1:0] idx;
    logic                valid;

    wk_prio_enc #(
        .N(N)
    ) u_dut (
        .req_i  (req),
        .idx_o  (idx),
        .valid_o(valid)
    );

    task automatic check();
      automatic int unsigned exp_idx = 0;
      automatic bit exp_valid = 1'b0;
      for (int i = N - 1; i >= 0; i--) begin
        if (req[i]) begin
          exp_idx   = i;
          exp_valid = 1'b1;
        end
      end
      #1;
      vectors[Block]++;
      if (valid != exp_valid || 32'(idx) != exp_idx) begin
        errors[Block]++;
        if (errors[Block] <= 10) begin
          $display("ERROR prio_enc N=%0d: %b gives %0d/%0b, expected %0d/%0b", N, req, idx, valid,
                   exp_idx, exp_valid);
        end
      end
    endtask

    initial begin
      if (N <= 8) begin
        for (int unsigned v = 0; v < (1 << N); v++) begin
          req = N'(v);
          check();
        end
      end else begin
        for (int unsigned v = 0; v < RandomVectors; v++) begin
          req = N'(random_vector(N, v));
          check();
        end
      end
      done[Block] = 1'b1;
    end
  end

  for (genvar b = 0; b < NumFf; b++) begin : g_find_first_n
    localparam int unsigned N = FfSizes[b];
    localparam int unsigned K = FfCounts[b];
    localparam int unsigned Block = NumOh + NumPe + b;

    logic [N-1:0]        req;
    logic [K-1:0][N-1:0] gnt;
    logic [K-1:0]        valid;

    wk_find_first_n #(
        .N(N),
        .K(K)
    ) u_dut (
        .req_i  (req),
        .gnt_o  (gnt),
        .valid_o(valid)
    );

    task automatic check();
      automatic logic [K-1:0][N-1:0] exp_gnt = '0;
      automatic logic [K-1:0] exp_valid = '0;
      automatic int unsigned found = 0;
      for (int unsigned i = 0; i < N; i++) begin
        if (req[i] && found < K) begin
          exp_gnt[found][i] = 1'b1;
          exp_valid[found]  = 1'b1;
          found++;
        end
      end
      #1;
      vectors[Block]++;
      if (gnt != exp_gnt || valid != exp_valid) begin
        errors[Block]++;
        if (errors[Block] <= 10) begin
          $display("ERROR find_first_n N=%0d K=%0d: %b gives %b/%b", N, K, req, gnt, valid);
        end
      end
    endtask

    initial begin
      if (N <= 8) begin
        for (int unsigned v = 0; v < (1 << N); v++) begin
          req = N'(v);
          check();
        end
      end else begin
        for (int unsigned v = 0; v < RandomVectors; v++) begin
          req = N'(random_vector(N, v));
          check();
        end
      end
      done[Block] = 1'b1;
    end
  end

  initial begin
    int unsigned total_errors;
    int unsigned total_vectors;
    wait (done.and());
    total_errors  = 0;
    total_vectors = 0;
    foreach (errors[b]) begin
      total_errors += errors[b];
      total_vectors += vectors[b];
    end
    $display("%0d vectors over %0d encoder instances, %0d errors", total_vectors, NumBlocks,
             total_errors);
    if (total_errors != 0) $fatal(1, "common_enc: FAILED, %0d errors", total_errors);
    $display("common_enc: PASSED");
    $finish;
  end

endmodule
