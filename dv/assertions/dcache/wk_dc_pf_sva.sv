// wk_dc_pf_sva: checker bound into wk_dc_pf. A grant only for an offer; at most one prefetch
// op in flight, and each granted op reaches M3 (pf_done_i) exactly two cycles after its grant
// (a prefetch op is never killed); no offer while disabled; the control state is known.
module wk_dc_pf_sva #(
    parameter int unsigned STREAMS = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic               pf_req_o,
    input logic               pf_gnt_i,
    input logic               pf_done_i,
    input logic               op_q,
    input logic [STREAMS-1:0] v_q
);

  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_gnt_i |-> pf_req_o);

  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_req_o |-> !op_q);

  a_done_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_gnt_i |-> ##2 pf_done_i);

  a_done_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_done_i |-> op_q);

  a_off_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |-> !pf_req_o);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({pf_req_o, op_q, v_q}));

endmodule
