// wk_bpu_l2btb_sva: checker for wk_bpu_l2btb, bound to every instance by wk_bpu_bind.sv.
// One port operation per cycle (sweep, queued write, demand lookup or prefetch read), the
// priority rules, a write goes to one way only, no victim is lost outside the sweep, and the
// wait bounds: the write-queue head at most PORT_WAIT cycles, a prefetch read at most
// PORT_WAIT + 1 cycles not counting cycles with a full write queue.
module wk_bpu_l2btb_sva #(
    parameter int unsigned L2BTB_WAYS = 4,
    parameter int unsigned PORT_WAIT  = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  sweep_q,
    input logic                  p2_req_i,
    input logic                  p2_grant_o,
    input logic                  do_write,
    input logic                  q_full,
    input logic [L2BTB_WAYS-1:0] ram_req,
    input logic                  ram_we,
    input logic                  vict_valid_i,
    input logic                  vict_drop_o,
    input logic                  pf_req_i,
    input logic                  pf_gnt_o,
    input logic                  wr_urgent,
    input logic                  pf_urgent,
    input logic                  q_out_valid
);

  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off); a_one_op :
  assert property ($onehot0({sweep_q, do_write, p2_grant_o, pf_gnt_o}));

  a_grant_rule :
  assert property (p2_grant_o == (p2_req_i && !sweep_q && !wr_urgent && !pf_urgent));

  a_pf_grant_rule :
  assert property (pf_gnt_o == (pf_req_i && !sweep_q && !wr_urgent && (pf_urgent || !p2_req_i)));

  a_write_lowest :
  assert property (do_write && !wr_urgent |-> !p2_req_i && !pf_req_i);

  a_full_drains :
  assert property (q_full && !sweep_q |-> do_write);

  a_write_one_way :
  assert property (do_write |-> ram_we && $onehot(ram_req));

  a_read_all_ways :
  assert property (p2_grant_o |-> !ram_we && (&ram_req));

  a_no_drop_after_sweep :
  assert property (!sweep_q && vict_valid_i |-> !vict_drop_o);

  // ---- Wait bounds
  int unsigned wr_wait_q;
  int unsigned pf_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_wait_q <= 0;
      pf_wait_q <= 0;
    end else begin
      if (!q_out_valid || do_write || sweep_q) wr_wait_q <= 0;
      else wr_wait_q <= wr_wait_q + 1;
      if (!pf_req_i || pf_gnt_o || sweep_q) pf_wait_q <= 0;
      else if (!q_full) pf_wait_q <= pf_wait_q + 1;
    end
  end

  a_write_wait_bound :
  assert property (wr_wait_q <= PORT_WAIT);

  a_pf_wait_bound :
  assert property (pf_wait_q <= PORT_WAIT + 1);

endmodule
