// wk_ftq_p3_sva: checker of the P3 write path of wk_ftq, bound to every instance by
// wk_bpu_bind.sv. The P3 write is dropped by a redirect and by a P4 squash; a P4 correction
// without squash and a P3 write in one cycle are both applied (the P4 one through the
// correction port, the P3 one through its own), to different entries; the squash source is
// the P4 override when it squashes, else the P3 override.
module wk_ftq_p3_sva
  import wk_pkg::*;
  import wk_bpu_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        red_v,
    input logic        ovr_v,
    input logic        ovr_sq,
    input logic        p3_v,
    input logic        p3_sq,
    input logic        sq_v,
    input wk_ftq_idx_t sq_idx,
    input logic        corr_v,
    input wk_ftq_idx_t corr_idx,
    input wk_bpu_ovr_t bpu_ftq_ovr_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_p3_dropped_by_redirect :
  assert property (red_v |-> !p3_v);

  a_p3_dropped_by_p4_squash :
  assert property (ovr_sq |-> !p3_v);

  a_p3_and_p4_both_applied :
  assert property (ovr_v && p3_v |->
      corr_v && (corr_idx == bpu_ftq_ovr_i.ftq_idx) &&
      (bpu_ftq_ovr_i.p3.ftq_idx != bpu_ftq_ovr_i.ftq_idx));

  a_squash_source :
  assert property (sq_v |->
      (sq_idx == (ovr_sq ? bpu_ftq_ovr_i.ftq_idx : bpu_ftq_ovr_i.p3.ftq_idx)) &&
      (sq_v == (ovr_sq || p3_sq)));

endmodule
