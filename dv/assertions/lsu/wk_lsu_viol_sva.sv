// wk_lsu_viol_sva: checker bound into wk_lsu for the store-address search (doc/lsu.rst,
// memory-ordering violations). One store address resolves per cycle and its search follows one
// cycle later; no load writes its first-pass LQ state in a search cycle (so no load slips
// between the address write and the search); a replay request follows a search that found a
// victim and no flush; at the request the victim is allocated and executed and the resolving
// store is not committed (so neither has retired); the victim is the oldest entry that meets
// the violation condition, recomputed here from the LQ fields.
module wk_lsu_viol_sva
  import wk_pkg::*;
  import wk_lsu_pkg::*;
#(
    parameter int unsigned ENTRIES = 16
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input wk_br_update_t                  exu_br_update_i,
    input wk_flush_t                      rob_flush_i,
    // Store address write (M2) and search (M3)
    input logic                           sq_m2_we,
    input logic            [SQ_IDX_W-1:0] sq_m2_idx,
    input logic                           st_srch_valid,
    input logic            [ PADDR_W-1:3] st_srch_dw,
    input logic            [         7:0] st_srch_mask,
    input wk_sq_ptr_t                     st_srch_sq_ptr,
    // LQ M3 write
    input wk_lsu_lq_wr_t                  lq_m3,
    // LQ fields
    input wk_lq_ptr_t                     lq_head,
    input wk_lsu_lq_srch_t [ ENTRIES-1:0] lq_srch,
    // SQ commit pointer
    input wk_sq_ptr_t                     sq_commit,
    // Request
    input logic                           replay_valid,
    input wk_rob_ptr_t                    replay_ptr,
    input logic            [LQ_IDX_W-1:0] victim_idx,
    input wk_sq_ptr_t                     store_ptr
);

  a_search_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_srch_valid |-> $past(
      sq_m2_we
  ) && (st_srch_sq_ptr.idx == $past(
      sq_m2_idx
  )))
  else $error("store-address search without the store's address write in the previous cycle");

  a_no_load_in_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_srch_valid |-> !(lq_m3.we && lq_m3.first))
  else $error("first-pass LQ write in the cycle of a store-address search");

  a_req_after_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid |-> $past(
      st_srch_valid
  ) && !$past(
      rob_flush_i.valid
  ))
  else $error("replay request without a search in the previous cycle");

  a_req_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_valid |-> lq_srch[victim_idx].live && lq_srch[victim_idx].exec
          && (replay_ptr == lq_srch[victim_idx].rob_ptr) && sq_older(
      store_ptr, lq_srch[victim_idx].sq_ptr
  ))
  else $error("replay request for an entry that is not an executed younger load");

  a_req_store_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid |-> !sq_older(
      store_ptr, sq_commit
  ))
  else $error("replay request after the resolving store committed");

  // The violation condition recomputed from the LQ fields, and the oldest entry meeting it.
  wk_br_mask_t                br_kill;
  logic        [ ENTRIES-1:0] cond;
  logic                       any_cond;
  logic        [LQ_IDX_W-1:0] first_cond;

  assign br_kill = (exu_br_update_i.valid && exu_br_update_i.mispredict) ?
      (wk_br_mask_t'(1) << exu_br_update_i.br_tag) : '0;

  always_comb begin
    any_cond   = 1'b0;
    first_cond = '0;
    for (int unsigned k = 0; k < ENTRIES; k++) begin
      int unsigned e;
      e = int'(lq_head.idx) + k;
      if (e >= ENTRIES) e = e - ENTRIES;
      cond[e] = st_srch_valid && lq_srch[e].live && lq_srch[e].exec &&
          sq_older(st_srch_sq_ptr, lq_srch[e].sq_ptr) && (lq_srch[e].dw == st_srch_dw) &&
          ((lq_srch[e].mask & st_srch_mask) != '0) &&
          !(lq_srch[e].fwd && sq_older(st_srch_sq_ptr, lq_srch[e].fwd_ptr)) &&
          ((lq_srch[e].br_mask & br_kill) == '0);
    end
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      int unsigned e;
      e = int'(lq_head.idx) + k;
      if (e >= ENTRIES) e = e - ENTRIES;
      if (cond[e]) begin
        any_cond   = 1'b1;
        first_cond = LQ_IDX_W'(e);
      end
    end
  end

  a_req_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_cond && !rob_flush_i.valid |=> replay_valid && (victim_idx == $past(
      first_cond
  )))
  else $error("violating load not replayed, or not the oldest one");

  a_req_only_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !any_cond |=> !replay_valid)
  else $error("replay request with no violating load");

endmodule
