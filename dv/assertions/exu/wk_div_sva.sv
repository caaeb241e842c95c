// wk_div_sva: checker bound into every wk_div.
// Legal state; busy exactly while an op is held; the slot request only from the last iteration,
// FIX or DONE and never after the grant; an op accepted only when idle; the result leaves only
// from DONE; the iteration count stays within 1 to 64.
module wk_div_sva
  import wk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] state_q,
    input logic       valid_i,
    input logic       busy_o,
    input logic       wb_req_o,
    input logic       granted_q,
    input logic       gnt2_q,
    input logic [6:0] count_q
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] ITER = 3'd2;
  localparam logic [2:0] FIX = 3'd3;
  localparam logic [2:0] DONE = 3'd4;

  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off); a_state_legal :
  assert property (state_q <= DONE);
  a_busy :
  assert property (busy_o == (state_q != IDLE));
  a_req_state :
  assert property (wb_req_o |->
                   !granted_q && ((state_q == ITER && count_q == 7'd1) || state_q == FIX ||
                                  state_q == DONE));
  a_accept_idle :
  assert property (valid_i |-> state_q == IDLE);
  a_result_from_done :
  assert property (gnt2_q |-> state_q == DONE);
  a_count_range :
  assert property (state_q == ITER |-> (count_q >= 7'd1) && (count_q <= 7'd64));

endmodule
