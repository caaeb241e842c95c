// wk_fpu_sva: checker bound into wk_fpu (doc/fpu.rst, "Ports").
// Issue: an op at F1 has a known class and reached F1 two cycles after a select that its
// block signals allowed; a divide or square root never arrives while the divider is busy.
// Result bus: at most one path delivers per cycle and at most one wakeup source fires; a
// wakeup is followed two cycles later by the bus write of the same register unless a kill
// came between; every bus write or completion comes from the result register. Divider: busy
// holds until its result has left; it waits only while busy. Clock enable: high the cycle
// before an op reaches F1 and while any op is inside, low while mstatus.FS is Off.
module wk_fpu_sva
  import wk_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input wk_exec_req_t  isu_fpu_req_i,
    input logic          isu_fpu_rr_valid_i,
    input logic          fpu_isu_fmisc_block_o,
    input logic          fpu_isu_fdiv_wait_o,
    input logic          fpu_isu_fdiv_busy_o,
    input wk_br_update_t exu_br_update_i,
    input wk_flush_t     rob_flush_i,
    input logic          csr_fpu_fs_on_i,
    input wk_wakeup_t    fpu_isu_wakeup_o,
    input wk_wb_t        fpu_isu_wb_o,
    input wk_complete_t  fpu_rob_complete_o,
    input logic          fpu_pmu_busy_o,
    input logic          fma_out_valid,
    input logic          misc_out_valid,
    input logic          div_out_valid,
    input logic          fma_wake,
    input logic          div_gnt,
    input logic          div_wait,
    input logic          fma_busy,
    input logic          misc_busy,
    input logic          res_valid_q
);

  logic [1:0] live_q;
  logic       off;
  logic       kill;
  logic       req_v;
  logic       misc_in;
  logic       fma_in;
  logic       div_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= '0;
    else live_q <= {live_q[0], 1'b1};
  end

  // Two cycles after reset every $past below is defined.
  assign off = !rst_ni || !live_q[1];
  assign kill = rob_flush_i.valid || (exu_br_update_i.valid && exu_br_update_i.mispredict);
  assign req_v = isu_fpu_req_i.valid;
  assign fma_in = req_v && (isu_fpu_req_i.uop.fu == FU_FPU);
  assign misc_in = req_v && (isu_fpu_req_i.uop.fu == FU_FMISC);
  assign div_in = req_v && (isu_fpu_req_i.uop.fu == FU_FDIV);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off);

  // ---- Issue handshake
  a_req_class :
  assert property (req_v |-> (fma_in || misc_in || div_in));
  a_fmisc_slot :
  assert property (misc_in |-> !$past(fpu_isu_fmisc_block_o, 2) && !$past(fpu_isu_fdiv_wait_o, 2));
  a_fma_slot :
  assert property (fma_in |-> !$past(fpu_isu_fdiv_wait_o, 2));
  a_div_idle :
  assert property (div_in |-> !fpu_isu_fdiv_busy_o);
  a_rr_before_f1 :
  assert property (req_v |-> $past(isu_fpu_rr_valid_i));

  // ---- Result bus slots and wakeups
  a_one_path :
  assert property (32'(fma_out_valid) + 32'(misc_out_valid) + 32'(div_out_valid) <= 1);
  a_one_wakeup :
  assert property (32'(fma_wake) + 32'(misc_in) + 32'(div_gnt) <= 1);
  a_wakeup_bus :
  assert property ($past(
      fpu_isu_wakeup_o.valid, 2
  ) && !$past(
      kill, 2
  ) && !$past(
      kill, 1
  ) |-> fpu_isu_wb_o.valid && (fpu_isu_wb_o.pdst == $past(
      fpu_isu_wakeup_o.pdst, 2
  )) && (fpu_isu_wb_o.fp == $past(
      fpu_isu_wakeup_o.fp, 2
  )));
  a_bus_from_result :
  assert property (fpu_isu_wb_o.valid |-> res_valid_q && fpu_rob_complete_o.valid);
  a_complete_clean :
  assert property (fpu_rob_complete_o.valid |-> !fpu_rob_complete_o.exc_valid);

  // ---- Divider busy and slot
  a_div_wait_busy :
  assert property (fpu_isu_fdiv_wait_o |-> fpu_isu_fdiv_busy_o);
  a_div_gnt_wait :
  assert property (div_gnt |-> div_wait);
  a_div_out_busy :
  assert property (div_out_valid |-> fpu_isu_fdiv_busy_o);
  a_div_gnt_send :
  assert property (div_gnt && !kill |=> div_out_valid || kill);
  a_div_busy_start :
  assert property (div_in |=> fpu_isu_fdiv_busy_o);

  // ---- Clock enable
  a_pmu_before_issue :
  assert property (req_v && csr_fpu_fs_on_i && $past(csr_fpu_fs_on_i) |-> $past(fpu_pmu_busy_o));
  a_pmu_inside :
  assert property (csr_fpu_fs_on_i && (fma_busy || misc_busy || fpu_isu_fdiv_busy_o
                   || res_valid_q) |-> fpu_pmu_busy_o);
  a_pmu_fs_off :
  assert property (!csr_fpu_fs_on_i |-> !fpu_pmu_busy_o);
  a_pmu_idle :
  assert property (fpu_pmu_busy_o |-> isu_fpu_rr_valid_i || req_v || fma_busy || misc_busy
                   || fpu_isu_fdiv_busy_o || res_valid_q);

endmodule
