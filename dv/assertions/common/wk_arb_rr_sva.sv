// wk_arb_rr_sva: checker for wk_arb_rr, bound to every instance.
// The grant is one-hot or zero, a subset of the requests, and present whenever a request is;
// without accept_i the pointer holds, so while no new request appears the grant stays with its
// request. The pointer is a well-formed mask, the grant is the first request at or above it
// (wrapping), the pointer moves above the grant on accept only, and no request waits through N
// accepted grants to others. These are the concurrent twins of the SymbiYosys harness's
// properties (dv/formal/arb_rr, same names after the prefix); the formal harness watches one
// requester, this checker every one.
module wk_arb_rr_sva #(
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

  // Low from an asynchronous reset until the edge after it, so that a reset pulse between two
  // edges also disables the properties that span them.
  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off);

  sequence s_no_new_req_still_waiting;
    (req_i & ~$past(
        req_i
    )) == '0 && (req_i & $past(
        gnt_o
    )) != '0;
  endsequence

  int unsigned ptr;
  int unsigned gnt_idx;
  int unsigned next_ptr;

  assign ptr = ptr_of(mask_q);
  assign gnt_idx = idx_of(gnt_o);
  assign next_ptr = (gnt_idx == N - 1) ? 0 : gnt_idx + 1;

  a_gnt_onehot :
  assert property ($onehot0(gnt_o));

  a_gnt_requested :
  assert property ((gnt_o & ~req_i) == '0);

  a_gnt_when_req :
  assert property (|req_i |-> |gnt_o);

  // Without accept_i the pointer holds: with no new request the grant stays with its request.
  a_gnt_kept :
  assert property (|gnt_o && !accept_i ##1 s_no_new_req_still_waiting |-> $stable(gnt_o));

  a_mask_form :
  assert property (mask_q[N-1] && (mask_q & (mask_q - 1'b1)) == (mask_q << 1));

  a_gnt_rr :
  assert property (gnt_o == rr_grant(req_i, ptr));

  a_ptr_hold :
  assert property (!accept_i || req_i == '0 |=> $stable(mask_q));

  a_ptr_move :
  assert property (accept_i && req_i != '0 |=> ptr == $past(next_ptr));

  // Per requester: accepted grants to others while its request is high, since it was last
  // granted or low; gap is how far the pointer is below it, wrapping.
  for (genvar w = 0; w < N; w++) begin : g_watch
    int unsigned wait_q;
    int unsigned gap;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) wait_q <= 0;
      else if (!req_i[w] || (accept_i && gnt_o[w])) wait_q <= 0;
      else if (accept_i) wait_q <= wait_q + 1;
    end

    assign gap = (w >= ptr) ? w - ptr : w + N - ptr;

    a_wait_gap :
    assert property (wait_q + gap < N);

    a_wait_bound :
    assert property (wait_q < N);
  end

endmodule
