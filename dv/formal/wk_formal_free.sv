// wk_formal_free: free values for the SymbiYosys harnesses (formal only, read by Yosys's own
// Verilog frontend with -formal, since the SystemVerilog frontend has no $anyseq or $anyconst).
// seq_o takes any value at every step; const_o takes any value, the same at every step; init_o
// is high in the first step only (with free clocks, a step is not a clock cycle).
module wk_formal_free (
    output logic        seq_o,    // any value, new at every step
    output logic [31:0] const_o,  // any value, fixed for the whole trace
    output logic        init_o    // first step of the trace
);

  assign seq_o   = $anyseq;
  assign const_o = $anyconst;
  assign init_o  = $initstate;

endmodule
