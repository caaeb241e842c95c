// tb_common_arb: unit test of wk_arb_fixed and wk_arb_rr against reference models, for N of 1,
// 3, 5 and 8. Requesters behave like real ones: a request mostly stays up until its grant is
// accepted, sometimes drops early, and new requests arrive at a rate that changes in phases;
// accept_i is random, with one asynchronous reset under traffic. Checks every cycle: the fixed
// grant is the lowest request; the round-robin grant is the first request from the model's
// pointer, which moves past the grant only on accept; and no request that stays up waits
// through more than N-1 accepted grants to others.
module tb_common_arb;

  localparam int unsigned NumSizes = 4;
  localparam int unsigned Sizes[NumSizes] = '{1, 3, 5, 8};
  localparam int unsigned Cycles = 40000;
  localparam int unsigned PhaseCycles = 500;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;  // falls at 1 ns: asynchronous reset flops react to the edge
  int unsigned arrive_pct = 30;
  int unsigned errors[NumSizes];
  int unsigned accepted[NumSizes];
  int unsigned max_wait[NumSizes];

  always #5 clk_i = ~clk_i;

  for (genvar s = 0; s < NumSizes; s++) begin : g_size
    localparam int unsigned N = Sizes[s];

    logic [N-1:0] req;
    logic accept;
    logic [N-1:0] gnt_fixed;
    logic [N-1:0] gnt_rr;
    logic [N-1:0] taken;  // grant accepted at the last rising edge
    int unsigned pointer;  // model of the round-robin pointer
    int unsigned waited[N];  // accepted grants to others while request i stayed up

    wk_arb_fixed #(
        .N(N)
    ) u_fixed (
        .req_i(req),
        .gnt_o(gnt_fixed)
    );

    wk_arb_rr #(
        .N(N)
    ) u_rr (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (req),
        .accept_i(accept),
        .gnt_o   (gnt_rr)
    );

    function automatic logic [N-1:0] lowest(logic [N-1:0] vec);
      for (int unsigned i = 0; i < N; i++) if (vec[i]) return N'(1) << i;
      return '0;
    endfunction

    function automatic logic [N-1:0] round_robin(logic [N-1:0] vec, int unsigned from);
      for (int unsigned k = 0; k < N; k++) begin
        automatic int unsigned i = (from + k) % N;
        if (vec[i]) return N'(1) << i;
      end
      return '0;
    endfunction

    task automatic error(string what, logic [N-1:0] got, logic [N-1:0] exp);
      errors[s]++;
      if (errors[s] <= 10) begin
        $display("%0t ERROR N=%0d: %s grant %b, expected %b (req %b)", $time, N, what, got, exp,
                 req);
      end
    endtask

    // A request stays up until its grant is accepted, except for an occasional early drop.
    always @(negedge clk_i) begin
      automatic logic [N-1:0] next = req & ~taken;
      if (!rst_ni) next = '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (next[i] && ($urandom_range(99) < 2)) next[i] = 1'b0;
        else if (!next[i] && ($urandom_range(99) < arrive_pct)) next[i] = 1'b1;
      end
      req    <= next;
      accept <= ($urandom_range(99) < 70);
    end

    always @(negedge rst_ni) begin
      pointer = 0;
      for (int unsigned i = 0; i < N; i++) waited[i] = 0;
    end

    always @(posedge clk_i) begin
      if (rst_ni) begin
        automatic logic [N-1:0] exp_rr = round_robin(req, pointer);
        if (gnt_fixed != lowest(req)) error("fixed", gnt_fixed, lowest(req));
        if (gnt_rr != exp_rr) error("round-robin", gnt_rr, exp_rr);
        if (accept && exp_rr != '0) begin
          accepted[s]++;
          for (int unsigned i = 0; i < N; i++) begin
            if (exp_rr[i]) begin
              pointer   = (i + 1) % N;
              waited[i] = 0;
            end else if (req[i]) begin
              waited[i]++;
              if (waited[i] > max_wait[s]) max_wait[s] = waited[i];
              if (waited[i] > N - 1) begin
                errors[s]++;
                $display("%0t ERROR N=%0d: request %0d waited %0d grants", $time, N, i, waited[i]);
              end
            end
          end
        end
        // Grant taken (the requester drops it) or request withdrawn: the wait starts again.
        for (int unsigned i = 0; i < N; i++) if (!req[i]) waited[i] = 0;
        taken <= accept ? exp_rr : '0;
      end else begin
        taken <= '0;
      end
    end
  end

  initial begin
    int unsigned total_errors;
    #1 rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk_i);
      if (cycle % PhaseCycles == 0) arrive_pct = 5 + 30 * $urandom_range(3);
      if (cycle == Cycles / 2) begin
        #3 rst_ni = 1'b0;
        #4 rst_ni = 1'b1;
      end
    end
    total_errors = 0;
    for (int unsigned s = 0; s < NumSizes; s++) begin
      $display("N=%0d: %0d accepted grants, longest wait %0d grants, %0d errors", Sizes[s],
               accepted[s], max_wait[s], errors[s]);
      total_errors += errors[s];
      if (accepted[s] < Cycles / 4 || (Sizes[s] > 1 && max_wait[s] != Sizes[s] - 1)) begin
        $display("ERROR N=%0d: traffic did not reach the longest allowed wait", Sizes[s]);
        total_errors++;
      end
    end
    if (total_errors != 0) $fatal(1, "common_arb: FAILED, %0d errors", total_errors);
    $display("common_arb: PASSED");
    $finish;
  end

endmodule
