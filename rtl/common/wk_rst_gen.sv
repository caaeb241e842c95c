// wk_rst_gen: reset of a domain asserted and released at rising edges of clk_i. rst_ni is
// sampled as data by a two-flop wk_sync whose output is the synchronous request of a two-flop
// wk_rst_sync: rst_no falls at the third or fourth edge after rst_ni falls and rises at the
// fourth or fifth after it rises, never between edges, so no register of another reset domain
// that samples the domain's registers sees an asynchronous change. rst_ni must be held low
// for at least three cycles of the running clock. clr_i (a flop of the clk_i domain): rst_no
// is low from an edge with clr_i high and rises at the second edge after clr_i is low.
// rcv_rst_ni low: every receiver of the domain's outputs is in reset; then rst_ni low asserts
// rst_no at once, without a clock (power-on). Every flop's asynchronous reset is
// rst_ni || rcv_rst_ni, so rcv_rst_ni low alone does nothing, and after both were low rst_no
// rises at the fourth or fifth edge after rst_ni rises, whichever input rises first.
// test_mode_i: rst_no is rst_ni, and rst_ni alone resets the flops. rst_state_no is the last
// flop itself, before the scan-mode bypass that drives the domain's reset net: the copy that
// another domain's synchronizer samples as data, so that its path does not run through the
// reset net's whole load (equal to rst_no outside scan mode).
module wk_rst_gen (
    input  logic clk_i,        // clock of the reset domain, free-running
    input  logic rst_ni,       // reset input, asynchronous, active low; sampled as data
    input  logic rcv_rst_ni,   // low: every receiver of the domain's outputs is in reset
    input  logic clr_i,        // synchronous reset request from a flop of the clk_i domain
    input  logic test_mode_i,  // scan mode: rst_no is rst_ni
    output logic rst_no,       // reset of the domain, active low
    output logic rst_state_no  // the reset stage's last flop, for use as data
);

  logic gen_rst_n;  // asynchronous reset of the generator's flops
  logic req_rst;  // rst_ni low, synchronized
  logic req_any;  // synchronous request into the reset stage

  // Both inputs low: the generator is reset at once (rst_no low, the request held). Its release
  // leaves the request set while rst_ni is still low, and otherwise releases the request
  // synchronizer, whose first stage may resolve either way.
  assign gen_rst_n = test_mode_i ? rst_ni : (rst_ni || rcv_rst_ni);

  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(gen_rst_n),
      .d_i   (!rst_ni),
      .q_o   (req_rst)
  );

  assign req_any = req_rst || clr_i;

  // The reset stage without its own bypass: the bypass is applied here, after the data copy.
  wk_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (gen_rst_n),
      .clr_i      (req_any),
      .test_mode_i(1'b0),
      .rst_no     (rst_state_no)
  );

  assign rst_no = test_mode_i ? rst_ni : rst_state_no;

endmodule
