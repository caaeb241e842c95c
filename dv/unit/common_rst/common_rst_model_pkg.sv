// common_rst_model_pkg: reference model of the edge-asserted reset cell wk_rst_gen, written from
// its specification (doc/common.rst): a two-stage synchronizer samples the reset request
// (rst_ni low) at each rising edge; its output and clr_i form the request of a reset stage
// whose output falls at the edge that samples the request high and rises at the second
// consecutive edge that samples it low; rst_ni and rcv_rst_ni both low (rst_ni alone in test
// mode) clear the whole cell at once, the synchronizer to "request". A flop whose input changed
// since the previous edge may take the new value at this edge or one edge later (the two edge
// counts the specification allows), so the model keeps the set of states that every such
// choice reaches and drops those that the observed output contradicts. A low pulse of rst_ni
// shorter than the 3 cycles that the specification needs to take it for certain may also be
// lost: from its fall the model follows a second set as if rst_ni had stayed high, and joins
// it to the first when the pulse ends early.
package common_rst_model_pkg;

  localparam int unsigned NumStates = 12;  // first stage, second stage, reset stage count 0-2

  typedef struct packed {
    logic       sync1;      // first synchronizer stage: request sampled
    logic       sync2;      // second synchronizer stage: synchronized request
    logic [1:0] low_edges;  // consecutive edges with the request sampled low, up to 2
  } rst_state_t;

  class rst_gen_model;
    bit [NumStates-1:0] states;  // the states the cell can be in
    bit [NumStates-1:0] lost;  // the states without the current short pulse of rst_ni
    bit pulse_open = 1'b0;  // a pulse of rst_ni is low, lost may still join
    int unsigned errors = 0;
    int unsigned max_states = 1;

    function new();
      reset();
    endfunction

    static function int unsigned index(rst_state_t s);
      return 6 * int'(s.sync1) + 3 * int'(s.sync2) + int'(s.low_edges);
    endfunction

    static function rst_state_t state(int unsigned i);
      rst_state_t s;
      s.sync1 = (i / 6) != 0;
      s.sync2 = ((i / 3) % 2) != 0;
      s.low_edges = 2'(i % 3);
      return s;
    endfunction

    static function bit [NumStates-1:0] cleared();
      rst_state_t s;
      bit [NumStates-1:0] set;
      s.sync1 = 1'b1;
      s.sync2 = 1'b1;
      s.low_edges = 2'd0;
      set = '0;
      set[index(s)] = 1'b1;
      return set;
    endfunction

    // The asynchronous clear: the synchronizer reads "request", the output is low.
    function void reset();
      states = cleared();
      lost   = cleared();
    endfunction

    // rst_ni falls: a pulse starts that may be lost if it ends within 3 cycles.
    function void pulse_start();
      lost = states;
      pulse_open = 1'b1;
    endfunction

    // rst_ni rises; is_short: it was low for less than 3 cycles.
    function void pulse_end(bit is_short);
      if (pulse_open && is_short) states = states | lost;
      pulse_open = 1'b0;
    endfunction

    // One rising edge of a set. req_now: rst_ni low just before the edge; changed: rst_ni
    // changed, or the asynchronous clear ended, since the previous edge (the first stage may
    // keep its value); clr: clr_i at the edge.
    static function bit [NumStates-1:0] step(bit [NumStates-1:0] set, bit req_now, bit changed,
                                             bit clr);
      bit [NumStates-1:0] next;
      next = '0;
      for (int unsigned i = 0; i < NumStates; i++) begin
        if (set[i]) begin
          rst_state_t s;
          rst_state_t n;
          bit request;
          s = state(i);
          request = s.sync2 || clr;
          n.sync2 = s.sync1;
          n.low_edges = request ? 2'd0 : (s.low_edges == 2'd2 ? 2'd2 : s.low_edges + 2'd1);
          n.sync1 = req_now;
          next[index(n)] = 1'b1;
          if (changed) begin
            n.sync1 = s.sync1;
            next[index(n)] = 1'b1;
          end
        end
      end
      return next;
    endfunction

    // One rising edge; clear: the asynchronous clear is active at the edge.
    function void edge_step(bit req_now, bit changed, bit clr, bit clear);
      if (clear) begin
        reset();
        pulse_open = 1'b0;
        return;
      end
      states = step(states, req_now, changed, clr);
      if (pulse_open) lost = step(lost, 1'b0, 1'b0, clr);
      if ($countones(states) > max_states) max_states = $countones(states);
    endfunction

    // Output of a state: high once the request has been sampled low at two edges.
    static function bit out_of(int unsigned i);
      rst_state_t s;
      s = state(i);
      return s.low_edges == 2'd2;
    endfunction

    static function bit [NumStates-1:0] with_out(bit [NumStates-1:0] set, bit rst_no);
      bit [NumStates-1:0] keep;
      keep = '0;
      for (int unsigned i = 0; i < NumStates; i++) keep[i] = set[i] && (out_of(i) == rst_no);
      return keep;
    endfunction

    // Whether an output value is possible now.
    function bit allows(bit rst_no);
      return with_out(states, rst_no) != '0;
    endfunction

    // The observed output: keeps the states that give it. Returns 0 (and goes on from every
    // state with that output) when none of them does.
    function bit observe(bit rst_no);
      bit [NumStates-1:0] keep;
      keep = with_out(states, rst_no);
      lost = with_out(lost, rst_no);
      if (keep != '0) begin
        states = keep;
        return 1'b1;
      end
      errors++;
      states = with_out('1, rst_no);
      return 1'b0;
    endfunction

    // The output the model predicts when it is certain: 0 or 1, else 2.
    function int unsigned predicted();
      bit can0;
      bit can1;
      can0 = with_out(states, 1'b0) != '0;
      can1 = with_out(states, 1'b1) != '0;
      if (can0 && can1) return 2;
      return can1 ? 1 : 0;
    endfunction
  endclass

endpackage
