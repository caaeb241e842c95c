// wk_arb_rr_formal: SymbiYosys harness of wk_arb_rr, bound into the proved instance.
// Immediate assertions only (the form the Yosys proof takes); each has a concurrent twin of the
// same name after its f_ prefix (a_) in wk_arb_rr_sva, which the Verilator unit test runs.
// Inputs are free; the first step is in reset and rst_ni may fall again at any later step.
// The grant is the first request at or above the pointer, wrapping (a loop written from the
// specification); the pointer moves above the grant only on accept. For one requester (any,
// fixed per trace) the number of accepted grants to others while it waits stays below N; the
// invariant over that count and the pointer's distance to the requester makes it inductive.
module wk_arb_rr_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         accept_i,
    input logic [N-1:0] gnt_o,
    // Internal state of the instance
    input logic [N-1:0] mask_q
);

  // Pointer of a well-formed mask (the indices at or above the pointer).
  function automatic int unsigned ptr_of(logic [N-1:0] mask);
    int unsigned ptr;
    ptr = 0;
    for (int i = N - 1; i >= 0; i--) begin
      if (mask[i]) ptr = i;
    end
    return ptr;
  endfunction

  // Expected grant: the first request at or above ptr, wrapping.
  function automatic logic [N-1:0] rr_grant(logic [N-1:0] req, int unsigned ptr);
    logic [N-1:0] gnt;
    logic         found;
    gnt   = '0;
    found = 1'b0;
    for (int unsigned d = 0; d < N; d++) begin
      int unsigned idx;
      idx = (ptr + d >= N) ? ptr + d - N : ptr + d;
      if (!found && req[idx]) begin
        gnt[idx] = 1'b1;
        found    = 1'b1;
      end
    end
    return gnt;
  endfunction

  // Index of a one-hot grant.
  function automatic int unsigned idx_of(logic [N-1:0] gnt);
    int unsigned idx;
    idx = 0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) idx = i;
    end
    return idx;
  endfunction

  // The first step is in reset; live_q as in the checker: high from the edge after a reset.
  logic init_q = 1'b1;
  logic live_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // The watched requester, any index below N, fixed for the trace.
  logic               unused_seq;
  logic        [31:0] watch_any;
  int unsigned        watch;

  wk_formal_free u_free (
      .seq_o  (unused_seq),
      .const_o(watch_any),
      .init_o ()
  );

  always_comb begin
    assume (watch_any < N);
  end

  assign watch = watch_any;

  // Accepted grants to others while the watched request is high, since it was last granted or
  // low. gap is how far the pointer is below it, wrapping.
  int unsigned wait_q;
  int unsigned ptr;
  int unsigned gap;
  int unsigned gnt_idx;
  int unsigned next_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= 0;
    else if (!req_i[watch] || (accept_i && gnt_o[watch])) wait_q <= 0;
    else if (accept_i) wait_q <= wait_q + 1;
  end

  assign ptr = ptr_of(mask_q);
  assign gap = (watch >= ptr) ? watch - ptr : watch + N - ptr;
  assign gnt_idx = idx_of(gnt_o);
  assign next_ptr = (gnt_idx == N - 1) ? 0 : gnt_idx + 1;

  // Properties at every step (reset included).
  always_comb begin
    f_gnt_onehot : assert ((gnt_o & (gnt_o - 1'b1)) == '0);
    f_gnt_requested : assert ((gnt_o & ~req_i) == '0);
    f_gnt_when_req : assert (req_i == '0 || gnt_o != '0);
    f_mask_form : assert (mask_q[N-1] && (mask_q & (mask_q - 1'b1)) == (mask_q << 1));
    f_gnt_rr : assert (gnt_o == rr_grant(req_i, ptr));
    f_wait_gap : assert (wait_q + gap < N);
    f_wait_bound : assert (wait_q < N);
  end

  // Reachability (mode cover only; the proof ignores it): the watched request granted after N-1
  // accepted grants to others.
  always_comb begin
    c_wait_max : cover (wait_q == N - 1 && accept_i && gnt_o[watch]);
  end

  // Properties over the last edge, when it was out of reset.
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && $past(rst_ni)) begin
      if ($past(!accept_i || req_i == '0)) begin
        f_ptr_hold : assert (mask_q == $past(mask_q));
      end
      if ($past(accept_i && req_i != '0)) begin
        f_ptr_move : assert (ptr == $past(next_ptr));
      end
    end
  end

endmodule
