// wk_dcache_sva: checker bound into wk_dcache. An LSU access has its response exactly two cycles
// after its grant unless it was killed in M2; the write buffer and a fill write never write the
// same bank in one cycle; the clean done pulse comes only while requested; outputs are known.
module wk_dcache_sva
  import wk_pkg::*;
  import wk_dc_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              lsu_dc_req_valid_i,
    input logic              lsu_dc_req_gnt_o,
    input logic              lsu_dc_kill_m2_i,
    input wk_dc_rsp_t        dc_lsu_rsp_m3_o,
    input logic              lsu_dc_clean_req_i,
    input logic              dc_lsu_clean_done_o,
    input logic              wb_go,
    input logic              fill_go,
    input logic        [7:0] wb_bank,
    input logic        [7:0] fill_bank,
    input wk_dc_done_t       dc_lsu_done_o
);

  a_rsp_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##2 (dc_lsu_rsp_m3_o.valid == ($past(
      lsu_dc_req_valid_i && lsu_dc_req_gnt_o, 2
  ) && !$past(
      lsu_dc_kill_m2_i, 1
  ))))
  else $error("D-cache response not two cycles after its grant");

  a_bank_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wb_go && fill_go && ((wb_bank & fill_bank) != 8'h00)));

  a_clean_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_lsu_clean_done_o |-> lsu_dc_clean_req_i);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lsu_dc_req_gnt_o, dc_lsu_rsp_m3_o.valid, dc_lsu_done_o.valid, dc_lsu_clean_done_o}
  ));

endmodule
