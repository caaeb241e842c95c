// wk_qchannel_sva: AMBA LPI Q-Channel protocol checker (concurrent assertions), bound to the
// Q-Channel agent and sampled on the core clock. Legal states {QREQn, QACCEPTn, QDENY}:
// Q_RUN 110, Q_REQUEST 010, Q_STOPPED 000, Q_EXIT 100, Q_DENIED 011, Q_CONTINUE 111.
// Controller: QREQn falls only in Q_RUN and rises only in Q_STOPPED or Q_DENIED. Device:
// QACCEPTn falls only in Q_REQUEST and rises only in Q_EXIT; QDENY rises only in Q_REQUEST
// and falls only in Q_CONTINUE; QACCEPTn low and QDENY high never together.
module wk_qchannel_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic qreq_n,
    input logic qaccept_n,
    input logic qdeny,
    input logic qactive
);

  default clocking cb @(posedge clk_i);
  endclocking

  a_no_accept_and_deny :
  assert property (disable iff (!rst_ni) !(!qaccept_n && qdeny))
  else $error("Q-Channel: QACCEPTn low and QDENY high together");
  a_req_fall :
  assert property (disable iff (!rst_ni) $fell(qreq_n) |-> $past(qaccept_n) && !$past(qdeny))
  else $error("Q-Channel: QREQn fell outside Q_RUN");
  a_req_rise :
  assert property (disable iff (!rst_ni) $rose(qreq_n) |-> !$past(qaccept_n) || $past(qdeny))
  else $error("Q-Channel: QREQn rose before QACCEPTn or QDENY answered");
  a_accept_fall :
  assert property (disable iff (!rst_ni) $fell(qaccept_n) |-> !$past(qreq_n) && !$past(qdeny))
  else $error("Q-Channel: QACCEPTn fell outside Q_REQUEST");
  a_accept_rise :
  assert property (disable iff (!rst_ni) $rose(qaccept_n) |-> $past(qreq_n))
  else $error("Q-Channel: QACCEPTn rose outside Q_EXIT");
  a_deny_rise :
  assert property (disable iff (!rst_ni) $rose(qdeny) |-> !$past(qreq_n) && $past(qaccept_n))
  else $error("Q-Channel: QDENY rose outside Q_REQUEST");
  a_deny_fall :
  assert property (disable iff (!rst_ni) $fell(qdeny) |-> $past(qreq_n))
  else $error("Q-Channel: QDENY fell outside Q_CONTINUE");

endmodule
