// wk_dbg_dm_rst: the Debug Module's reset, asserted and released at core clock edges
// (doc/debug.rst, resets). rst_ni (rst_dm_ni) is sampled as data by a two-flop wk_sync; its
// output is the synchronous request (clr_i) of a wk_rst_sync, so rst_no falls at the third or
// fourth rising edge after rst_ni falls and rises at the fourth or fifth after it rises. The
// DM's flops therefore change only at clock edges, also when the reset asserts, and no flop of
// another reset domain that samples a DM output sees an asynchronous change. rst_ni must be
// held low for at least three cycles of a running clock. While the AXI reset (rst_axi_ni) is
// low as well, as at power-on, every flop that samples a DM output (the core's, asserted with
// it, and the bus interface's) is in reset itself: then rst_ni asserts rst_no at once, without
// a clock (the generator's asynchronous reset is the OR of the two, so the AXI reset alone
// never resets the DM). test_mode_i: rst_no is rst_ni.
module wk_dbg_dm_rst (
    input  logic clk_i,        // core clock, free-running
    input  logic rst_ni,       // Debug Module reset input, asynchronous, active low
    input  logic rst_axi_ni,   // AXI reset input, asynchronous, active low
    input  logic test_mode_i,  // scan mode: rst_no is rst_ni
    output logic rst_no        // Debug Module reset
);

  logic rst_req;  // rst_ni low, synchronized
  logic gen_rst_n;  // asynchronous reset of the generator

  // Both resets low: the generator is reset at once (rst_no low, the request held). Its
  // release leaves the request set while rst_ni is still low, and otherwise releases the
  // two-flop request synchronizer, whose first stage may resolve either way. Scan mode:
  // rst_ni alone.
  assign gen_rst_n = test_mode_i ? rst_ni : (rst_ni || rst_axi_ni);

  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(gen_rst_n),
      .d_i   (!rst_ni),
      .q_o   (rst_req)
  );

  wk_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (gen_rst_n),
      .clr_i      (rst_req),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_no)
  );

endmodule
