// wk_decode_sva: checker of the decode stage (doc/decode.rst): group contiguity, the D1
// register held while rename stalls, nothing loaded in a kill cycle, rd_we never for x0.
// Bound into every wk_decode by wk_ifu_bind.sv.
module wk_decode_sva
  import wk_pkg::*;
#(
    parameter int unsigned DECODE_W = wk_cfg_pkg::DECODE_W
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic          [DECODE_W-1:0] ifu_dec_valid_i,
    input logic                         dec_ifu_ready_o,
    input logic                         ftq_ifu_squash_valid_i,
    input wk_flush_t                    rob_flush_i,
    input wk_br_update_t                exu_br_update_i,
    input logic          [DECODE_W-1:0] dec_ren_valid_o,
    input wk_uop_t       [DECODE_W-1:0] dec_ren_uop_o,
    input logic                         ren_dec_ready_i
);

  logic kill;
  assign kill = rob_flush_i.valid || (exu_br_update_i.valid && exu_br_update_i.mispredict);

  for (genvar k = 1; k < DECODE_W; k++) begin : g_contig
    a_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dec_ren_valid_o[k] |-> dec_ren_valid_o[k-1]);
  end
  for (genvar k = 0; k < DECODE_W; k++) begin : g_slot
    a_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dec_ren_valid_o[k] && !ren_dec_ready_i && !kill && !ftq_ifu_squash_valid_i
                     |=> (dec_ren_valid_o[k] && $stable(
        dec_ren_uop_o[k]
    )) || kill || ftq_ifu_squash_valid_i);
    a_no_x0_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dec_ren_valid_o[k] && dec_ren_uop_o[k].rd_we && !dec_ren_uop_o[k].rd_fp
                     |-> dec_ren_uop_o[k].ldst != 5'd0);
    a_fu_iq :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dec_ren_valid_o[k]
                     |-> (dec_ren_uop_o[k].fu == FU_NONE) == (dec_ren_uop_o[k].iq == IQ_NONE));
  end
  a_kill_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |=> dec_ren_valid_o == '0);
  a_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ftq_ifu_squash_valid_i
                   |-> dec_ifu_ready_o == (!dec_ren_valid_o[0] || ren_dec_ready_i));

endmodule
