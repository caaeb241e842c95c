// wk_pmu_sva: checker of the power controller (doc/pmu.rst), bound into wk_pmu and sampled on
// the free-running core clock. Light idle and the stopped state close every gate; the
// Q-Channel answers follow the LPI rules; QACCEPTn falls only with the core drained, cleaned
// and quiet; the clean request is held until done; a wake in light idle opens the gates at
// once; QACTIVE rises for an enabled interrupt line whatever the state. A halt request from
// the Debug Module wakes light idle and raises QACTIVE, and QACCEPTn never falls while the
// hart is halted or a halt request is pending (doc/debug.rst). A system bus request raises
// QACTIVE, QACCEPTn never falls in a cycle with one, and the bus interface grants none while
// QACCEPTn is low. The sequencer's state
// register holds one of its states, QACCEPTn is low exactly in STOPPED and EXIT, QDENY high
// exactly in DENY and DENY_WAIT, and the synchronized request stays low from STOP to QUIET.
// The Q-Channel rules, the clean hold and these state links are the concurrent twins of the
// SymbiYosys harness's properties of wk_pmu_seq (dv/formal/pmu_seq, same names after the
// prefix).
module wk_pmu_sva (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       idle_q,            // sequencer in light idle
    input logic       stopped_q,         // sequencer in the stopped state
    input logic       main_en,
    input logic       fpu_en,
    input logic       pf_en,
    input logic       walk_en,
    input logic       lsq_en,
    input logic       wake,
    input logic       haltreq,           // Debug Module halt request
    input logic       debug_mode,        // the hart is halted
    input logic       sba_valid,         // Debug Module system bus request
    input logic       sba_hold,          // ... held at the bus interface
    input logic       qreq_n_sync,
    input logic       qaccept_no,
    input logic       qdeny_o,
    input logic       qactive_o,
    input logic [3:0] irq_lines,
    input logic [3:0] irq_en,
    input logic       drained,
    input logic       mem_quiet,
    input logic       biu_idle,
    input logic       dclean_req,
    input logic       dclean_done,
    // Sequencer state
    input logic       state_legal,       // the state register holds one of the states
    input logic       accept_state,      // STOPPED or EXIT
    input logic       deny_state,        // DENY or DENY_WAIT
    input logic       stop_clean_state,  // STOP or CLEAN
    input logic       quiet_state        // QUIET
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Every gate is closed in every cycle of light idle (until the wake) and of the stopped
  // state (requirement: every gated unit's clock enable low throughout idle).
  a_idle_closed :
  assert property ((idle_q && !main_en) |-> !fpu_en && !pf_en && !walk_en && !lsq_en)
  else $error("wk_pmu: a gate is open in light idle");
  a_stopped_closed :
  assert property (stopped_q |-> !main_en && !fpu_en && !pf_en && !walk_en && !lsq_en)
  else $error("wk_pmu: a gate is open in the stopped state");
  // A wake in light idle opens the main gates in the same cycle.
  a_wake_opens :
  assert property ((idle_q && wake) |-> main_en)
  else $error("wk_pmu: a wake in light idle left the gates closed");
  // Fine-grained enables never open without the main enable.
  a_nested :
  assert property ((fpu_en || pf_en || walk_en || lsq_en) |-> main_en)
  else $error("wk_pmu: a fine-grained gate is open with the main gate closed");

  // Q-Channel device rules.
  a_accept_deny :
  assert property (!(!qaccept_no && qdeny_o))
  else $error("wk_pmu: QACCEPTn low and QDENY high together");
  a_accept_fall :
  assert property ($fell(qaccept_no) |-> $past(!qreq_n_sync && drained && mem_quiet))
  else $error("wk_pmu: QACCEPTn fell without a request or with work left");
  a_accept_rise :
  assert property ($rose(qaccept_no) |-> $past(qreq_n_sync))
  else $error("wk_pmu: QACCEPTn rose while the request is still low");
  a_deny_rise :
  assert property ($rose(qdeny_o) |-> $past(!qreq_n_sync))
  else $error("wk_pmu: QDENY rose without a request");
  a_deny_fall :
  assert property ($fell(qdeny_o) |-> $past(qreq_n_sync))
  else $error("wk_pmu: QDENY fell before the request rose");
  a_state_legal :
  assert property (state_legal)
  else $error("wk_pmu: sequencer state outside its states");
  a_accept_state :
  assert property (!qaccept_no == accept_state)
  else $error("wk_pmu: QACCEPTn low outside STOPPED and EXIT, or high in them");
  a_deny_state :
  assert property (qdeny_o == deny_state)
  else $error("wk_pmu: QDENY high outside DENY and DENY_WAIT, or low in them");
  a_req_held :
  assert property (stop_clean_state || quiet_state |-> !qreq_n_sync)
  else $error("wk_pmu: the request rose before it was answered");
  a_stopped_bus_idle :
  assert property (stopped_q |-> biu_idle)
  else $error("wk_pmu: stopped with an AXI transaction outstanding");
  a_stopped_accepting :
  assert property (stopped_q |-> !qaccept_no)
  else $error("wk_pmu: stopped with QACCEPTn high");

  // The D-cache clean request is held until the LSU reports it done.
  a_clean_held :
  assert property ((dclean_req && !dclean_done) |=> dclean_req)
  else $error("wk_pmu: clean request dropped before done");

  // Debug: a halt request is a wake and keeps QACTIVE high; no quiesce while halted.
  a_halt_wake_opens :
  assert property ((idle_q && haltreq) |-> main_en)
  else $error("wk_pmu: a halt request in light idle left the gates closed");
  a_qactive_haltreq :
  assert property (haltreq |-> qactive_o)
  else $error("wk_pmu: QACTIVE low with a halt request");
  a_accept_not_halted :
  assert property ($fell(qaccept_no) |-> $past(!haltreq && !debug_mode))
  else $error("wk_pmu: quiesce accepted while halted or with a halt request");

  // System bus access: a waiting request asks for the exit; none is granted once accepted.
  a_qactive_sba :
  assert property (sba_valid |-> qactive_o)
  else $error("wk_pmu: QACTIVE low with a system bus request waiting");
  a_accept_no_sba :
  assert property ($fell(qaccept_no) |-> $past(!sba_valid))
  else $error("wk_pmu: quiesce accepted in a cycle with a system bus request");
  a_sba_held :
  assert property (!qaccept_no |-> sba_hold)
  else $error("wk_pmu: system bus request not held while QACCEPTn is low");

  // QACTIVE is high for an enabled interrupt line in every state.
  a_qactive_irq :
  assert property (((irq_lines & irq_en) != '0) |-> qactive_o)
  else $error("wk_pmu: QACTIVE low with an enabled interrupt line high");

endmodule
