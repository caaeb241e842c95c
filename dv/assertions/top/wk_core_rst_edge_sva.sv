// wk_core_rst_edge_sva: watches one signal between the core clock's reset domains of wk_core
// (instantiated by wk_core_rst_sva): the signal changes only in the time step of a rising
// edge of the core clock. A change at any other time (a zero-delay simulation shows an
// asynchronous reset assertion so) is judged at the next edge, when every event of the edge's
// own time step is known: the checker's order against the clock gates, the flops and its own
// edge process cannot make an edge's change look like one between edges. A payload (qual_i
// its valid) is judged only when its valid is high just before that edge: a payload changes
// between edges while nothing samples it (the AXI side writes the entry that the core side's
// read multiplexer shows before its valid). While exempt_i is high at the change (power-on,
// test mode) every change is allowed. No latency, no handshake; nothing is driven.
module wk_core_rst_edge_sva #(
    parameter string       IFC   = "",  // interface of the signal, named in the failure
    parameter string       NAME  = "",  // the signal's name in wk_core
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,     // core clock, free-running
    input logic             exempt_i,  // changes allowed at any time
    input logic             qual_i,    // the signal is sampled at the next edge (1 if always)
    input logic [WIDTH-1:0] sig_i
);

  realtime edge_t = 0.0;  // time of the last rising edge
  realtime off_t = -1.0;  // first change between edges since that edge, -1 if none
  realtime qual_t = -1.0;  // time step of the last change of qual_i
  logic    qual_cur = 1'b0;  // qual_i as last seen
  logic    qual_old = 1'b0;  // qual_i before the time step qual_t

  // qual_i as it was before the current time step, whatever the order of this step's events
  always @(qual_i) begin
    if ($realtime != qual_t) begin
      qual_old = qual_cur;
      qual_t   = $realtime;
    end
    qual_cur = qual_i;
  end

  always @(sig_i) begin
    if ($realtime != edge_t && off_t < 0 && !exempt_i) off_t = $realtime;
  end

  always @(posedge clk_i) begin
    a_at_edge :
    assert (off_t < 0 || off_t == $realtime || !(qual_t == $realtime ? qual_old : qual_i))
    else $error("wk_core: %s: %s changed between core clock edges at %0t", IFC, NAME, off_t);
    off_t  = -1.0;
    edge_t = $realtime;
  end

endmodule
