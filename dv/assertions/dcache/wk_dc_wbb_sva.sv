// wk_dc_wbb_sva: checker bound into wk_dc_wbb. Lines of valid entries are all different; a push
// goes into a free buffer with no copy of its line; the write-back request holds its payload
// until accepted; a response names an entry that was sent.
module wk_dc_wbb_sva
  import wk_pkg::*;
#(
    parameter  int unsigned ENTRIES = 2,
    localparam int unsigned LineAW  = PADDR_W - LINE_OFF_W
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic            [ENTRIES-1:0]             valid_q,
    input logic            [ENTRIES-1:0]             sent_q,
    input logic            [ENTRIES-1:0][LineAW-1:0] line_q,
    input logic                                      push_i,
    input logic            [ LineAW-1:0]             push_line_i,
    input logic                                      free_o,
    input logic                                      dc_biu_wr_valid_o,
    input logic                                      dc_biu_wr_ready_i,
    input wk_line_wr_req_t                           dc_biu_wr_req_o,
    input logic                                      biu_dc_wr_valid_i,
    input wk_line_wr_rsp_t                           biu_dc_wr_rsp_i
);

  for (genvar a = 0; a < ENTRIES; a++) begin : g_a
    for (genvar b = a + 1; b < ENTRIES; b++) begin : g_b
      a_unique_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[a] && valid_q[b] && line_q[a] == line_q[b]))
      else $error("write-back buffer holds one line twice");
    end
  end

  logic push_dup;
  always_comb begin
    push_dup = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && line_q[e] == push_line_i) push_dup = 1'b1;
    end
  end

  a_push_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> free_o && !push_dup);

  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_biu_wr_valid_o && !dc_biu_wr_ready_i |=> dc_biu_wr_valid_o
      && $stable(
      dc_biu_wr_req_o
  ));

  a_rsp_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_dc_wr_valid_i |-> int'(biu_dc_wr_rsp_i.wbb) < ENTRIES
      && valid_q[biu_dc_wr_rsp_i.wbb] && sent_q[biu_dc_wr_rsp_i.wbb]);

endmodule
