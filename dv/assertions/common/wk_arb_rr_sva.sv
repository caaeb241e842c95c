// wk_arb_rr_sva: checker for wk_arb_rr, bound to every instance.
// The grant is one-hot or zero, a subset of the requests, and present whenever a request is;
// without accept_i the pointer holds, so while no new request appears the grant stays with its
// request.
module wk_arb_rr_sva #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         accept_i,
    input logic [N-1:0] gnt_o
);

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

  a_gnt_onehot :
  assert property ($onehot0(gnt_o));

  a_gnt_requested :
  assert property ((gnt_o & ~req_i) == '0);

  a_gnt_when_req :
  assert property (|req_i |-> |gnt_o);

  // Without accept_i the pointer holds: with no new request the grant stays with its request.
  a_gnt_kept :
  assert property (|gnt_o && !accept_i ##1 s_no_new_req_still_waiting |-> $stable(gnt_o));

endmodule
