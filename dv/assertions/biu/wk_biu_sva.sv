// wk_biu_sva: checker bound into wk_biu.
// Handshake rules on the channels toward the crossing (AR: held, its payload may change while
// the FIFO is full), one transaction per ID, responses
// only for outstanding IDs, and the write engine's beat count.
module wk_biu_sva
  import wk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       biu_axi_ar_valid_o,
    input logic       axi_biu_ar_ready_i,
    input wk_axi_ax_t biu_axi_ar_o,
    input logic       biu_axi_aw_valid_o,
    input logic       axi_biu_aw_ready_i,
    input wk_axi_ax_t biu_axi_aw_o,
    input logic       biu_axi_w_valid_o,
    input logic       axi_biu_w_ready_i,
    input wk_axi_w_t  biu_axi_w_o,
    input logic       axi_biu_r_valid_i,
    input wk_axi_r_t  axi_biu_r_i,
    input logic       axi_biu_b_valid_i,
    input wk_axi_b_t  axi_biu_b_i
);

  // Outstanding IDs as seen at the crossing
  logic [15:0] rd_out_q;
  logic [15:0] wr_out_q;
  int unsigned w_pending_q;  // W beats still owed by accepted AWs

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      w_pending_q <= 0;
    end else begin
      if (biu_axi_ar_valid_o && axi_biu_ar_ready_i) rd_out_q[biu_axi_ar_o.id] <= 1'b1;
      if (axi_biu_r_valid_i && axi_biu_r_i.last) rd_out_q[axi_biu_r_i.id] <= 1'b0;
      if (biu_axi_aw_valid_o && axi_biu_aw_ready_i) wr_out_q[biu_axi_aw_o.id] <= 1'b1;
      if (axi_biu_b_valid_i) wr_out_q[axi_biu_b_i.id] <= 1'b0;
      w_pending_q <= w_pending_q
          + ((biu_axi_aw_valid_o && axi_biu_aw_ready_i) ? (int'(biu_axi_aw_o.len) + 1) : 0)
          - ((biu_axi_w_valid_o && axi_biu_w_ready_i) ? 1 : 0);
    end
  end

  // The AR offer goes from the arbiter straight into the crossing's FIFO: while the FIFO is
  // full a requester nearer the arbiter's pointer may take the offer over, but some request
  // stays offered (every requester holds its request until accepted).
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_ar_valid_o && !axi_biu_ar_ready_i |=> biu_axi_ar_valid_o);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_aw_valid_o && !axi_biu_aw_ready_i |=> biu_axi_aw_valid_o && $stable(
      biu_axi_aw_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_w_valid_o && !axi_biu_w_ready_i |=> biu_axi_w_valid_o && $stable(
      biu_axi_w_o
  ));

  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_ar_valid_o && axi_biu_ar_ready_i |-> !rd_out_q[biu_axi_ar_o.id]);
  a_aw_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_aw_valid_o && axi_biu_aw_ready_i |-> !wr_out_q[biu_axi_aw_o.id]);
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_biu_r_valid_i |-> rd_out_q[axi_biu_r_i.id]);
  a_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_biu_b_valid_i |-> wr_out_q[axi_biu_b_i.id]);

  // The engine sends W beats only for accepted or same-cycle AWs and never more than owed.
  a_w_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_w_valid_o && axi_biu_w_ready_i |->
      (w_pending_q > 0) || (biu_axi_aw_valid_o && axi_biu_aw_ready_i));

endmodule
