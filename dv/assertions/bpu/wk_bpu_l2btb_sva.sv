// wk_bpu_l2btb_sva: checker for wk_bpu_l2btb, bound to every instance by wk_bpu_bind.sv.
// One port operation per cycle (sweep, queued write or lookup), no lookup during the
// initialization sweep or with a full write queue, a write goes to one way only, and no victim
// is lost outside the sweep.
module wk_bpu_l2btb_sva #(
    parameter int unsigned L2BTB_WAYS = 4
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
    input logic                  vict_drop_o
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
  assert property ($onehot0({sweep_q, do_write, p2_grant_o}));

  a_grant_rule :
  assert property (p2_grant_o == (p2_req_i && !sweep_q && !q_full));

  a_full_drains :
  assert property (q_full && !sweep_q |-> do_write);

  a_write_one_way :
  assert property (do_write |-> ram_we && $onehot(ram_req));

  a_read_all_ways :
  assert property (p2_grant_o |-> !ram_we && (&ram_req));

  a_no_drop_after_sweep :
  assert property (!sweep_q && vict_valid_i |-> !vict_drop_o);

endmodule
