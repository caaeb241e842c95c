// wk_dbg_dm_rst: the Debug Module's reset, asserted and released at core clock edges
// (doc/debug.rst, resets). rst_ni (rst_dm_ni) is sampled as data by a two-flop wk_sync; its
// output is the synchronous request (clr_i) of a wk_rst_sync, so rst_no falls at the third or
// fourth rising edge after rst_ni falls and rises at the fourth or fifth after it rises. The
// DM's flops therefore change only at clock edges, also when the reset asserts, and no flop of
// another reset domain that samples a DM output sees an asynchronous change. rst_ni must be
// held low for at least three cycles of a running clock. test_mode_i: rst_no is rst_ni.
module wk_dbg_dm_rst (
    input  logic clk_i,        // core clock, free-running
    input  logic rst_ni,       // Debug Module reset input, asynchronous, active low
    input  logic test_mode_i,  // scan mode: rst_no is rst_ni
    output logic rst_no        // Debug Module reset
);

  logic rst_req;  // rst_ni low, synchronized
  logic scan_rst_n;  // asynchronous reset of the generator, only in scan mode

  // The synchronizer's own flops take their value from rst_ni within two edges and need no
  // reset; in scan mode rst_ni drives the generator's reset directly.
  assign scan_rst_n = rst_ni || !test_mode_i;

  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(scan_rst_n),
      .d_i   (!rst_ni),
      .q_o   (rst_req)
  );

  wk_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (scan_rst_n),
      .clr_i      (rst_req),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_no)
  );

endmodule
