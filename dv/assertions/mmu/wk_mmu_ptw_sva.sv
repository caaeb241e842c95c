// wk_mmu_ptw_sva: checker bound into wk_mmu_ptw. The PTE read holds its address until accepted
// and has at most one read outstanding; a response arrives only for an outstanding read; an
// idle walker has no read outstanding and offers nothing; an answer is valid for one cycle and
// never from a stale walk; a walk-cache fill is never from a stale walk. The D-cache op holds
// its payload until taken, one op is in flight at a time and a result comes only for it; an
// A/D update is offered only under menvcfg.ADUE; an A/D update whose line fill failed
// (DCW_FAULT) is answered as an access fault in the next cycle (or not at all when stale).
module wk_mmu_ptw_sva
  import wk_pkg::*;
  import wk_mmu_pkg::*;
  import wk_dc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         rd_valid_o,
    input wk_paddr_t    rd_paddr_o,
    input logic         rd_ready_i,
    input logic         rsp_valid_i,
    input logic         ans_valid_o,
    input wk_walk_ans_t ans_o,
    input logic         wc_fill_o,
    input logic         stale,
    input logic         busy_o,
    input logic         dc_valid_o,
    input wk_dcw_req_t  dc_req_o,
    input logic         dc_ready_i,
    input wk_dcw_rsp_t  dc_rsp_i,
    input logic         adue_i
);

  logic dc_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dc_out_q <= 1'b0;
    else if (dc_valid_o && dc_ready_i) dc_out_q <= 1'b1;
    else if (dc_rsp_i.valid) dc_out_q <= 1'b0;
  end

  // Kind of the D-cache op in flight: the A/D update
  logic dc_ad_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dc_ad_q <= 1'b0;
    else if (dc_valid_o && dc_ready_i) dc_ad_q <= (dc_req_o.kind == DCW_AD);
  end

  a_dc_ad_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_rsp_i.valid && dc_ad_q && (dc_rsp_i.outcome == DCW_FAULT)
      |=> (ans_valid_o && ans_o.fault && ans_o.access) || stale);

  a_dc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_valid_o && !dc_ready_i |=> dc_valid_o && $stable(
      dc_req_o
  ));
  a_dc_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_valid_o |-> !dc_out_q);
  a_dc_rsp_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_rsp_i.valid |-> dc_out_q);
  a_dc_ad_adue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_valid_o && (dc_req_o.kind == DCW_AD) |-> adue_i);
  a_dc_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> !dc_out_q && !dc_valid_o);

  logic out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_q <= 1'b0;
    else if (rd_valid_o && rd_ready_i) out_q <= 1'b1;
    else if (rsp_valid_i) out_q <= 1'b0;
  end

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_paddr_o
  ));
  a_rd_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> !out_q);
  a_rsp_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> out_q);
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> !out_q && !rd_valid_o);
  a_ans_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid_o |=> !ans_valid_o);
  a_ans_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid_o |-> !stale);
  a_wc_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wc_fill_o |-> !stale);

endmodule
