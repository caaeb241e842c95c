// wk_dc_pf_sva: checker bound into wk_dc_pf. The offer is taken only while it stands; no
// offer while disabled; the control state is known.
module wk_dc_pf_sva #(
    parameter int unsigned STREAMS = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic               pf_req_o,
    input logic               pf_take_i,
    input logic [STREAMS-1:0] v_q
);

  a_take_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_take_i |-> pf_req_o);

  a_off_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |-> !pf_req_o);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({pf_req_o, pf_take_i, v_q}));

endmodule
