// wk_lsu_sq_sva: checker bound into wk_lsu_sq. Pointer invariants (head <= drain <= commit <=
// tail within the ring, occupancy within the size), allocation exactly at the tail, commits only
// of completed stores, pops only of committed and written entries, mispredict pointer within the
// allocated range, the free count.
module wk_lsu_sq_sva
  import wk_pkg::*;
  import wk_lsu_pkg::*;
#(
    parameter int unsigned ENTRIES = 12,
    parameter int unsigned DISPATCH_W = 3
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input wk_sq_ptr_t                       head_q,
    input wk_sq_ptr_t                       drain_q,
    input wk_sq_ptr_t                       commit_q,
    input wk_sq_ptr_t                       tail_q,
    input logic          [    SQ_CNT_W-1:0] free_q,
    input logic          [  DISPATCH_W-1:0] slot_alloc,
    input wk_uop_t       [  DISPATCH_W-1:0] dis_uop_i,
    input logic          [COMMIT_CNT_W-1:0] commit_i,
    input wk_br_update_t                    br_i,
    input wk_flush_t                        flush_i,
    input logic          [     ENTRIES-1:0] completed_q,
    input logic          [     ENTRIES-1:0] written_q,
    input logic                             pop,
    input logic                             done_valid,
    input logic          [    SQ_IDX_W-1:0] done_idx,
    // Store dropped at the drain after a refill error
    input logic                             dr_drop,
    input logic          [     PADDR_W-1:0] dr_paddr,
    input logic                             buserr_valid,
    input wk_paddr_t                        buserr_addr
);

  a_drop_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dr_drop |-> (drain_q != commit_q) && !written_q[drain_q.idx])
  else $error("store drop at a drain pointer without a committed, unwritten store");

  a_drop_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buserr_valid |-> $past(
      dr_drop
  ) && (buserr_addr == wk_paddr_t'($past(
      dr_paddr
  ))))
  else $error("bus-error report without a store drop, or with another address");

  a_drop_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_drop |=> buserr_valid)
  else $error("store drop not reported");


  // dist(a, b) is the number of entries in [a, b) when a is at or before b
  function automatic int unsigned d(wk_sq_ptr_t a, wk_sq_ptr_t b);
    return sq_dist(a, b);
  endfunction

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d(
      head_q, drain_q
  ) + d(
      drain_q, commit_q
  ) + d(
      commit_q, tail_q
  ) == d(
      head_q, tail_q
  ) && d(
      head_q, tail_q
  ) <= ENTRIES)
  else
    $error(
        "SQ pointers out of order: head %0d drain %0d commit %0d tail %0d",
        head_q,
        drain_q,
        commit_q,
        tail_q
    );

  a_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free_q) == ENTRIES - d(
      head_q, tail_q
  ));

  a_idx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(head_q.idx) < ENTRIES && int'(tail_q.idx) < ENTRIES && int'(commit_q.idx) < ENTRIES
      && int'(drain_q.idx) < ENTRIES);

  // Commits only of allocated, completed entries
  a_commit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(commit_i) <= d(commit_q, tail_q));

  for (genvar k = 0; k < 4; k++) begin : g_commit
    a_commit_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (int'(commit_i) > k) |-> completed_q[sq_ptr_add(
        commit_q, k
    ).idx])
    else $error("SQ commit of an entry not completed");
  end

  a_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> (head_q != commit_q) && written_q[head_q.idx]);

  // Allocation at the tail, in slot order
  always_comb begin
    automatic int unsigned k = 0;
    if (rst_ni) begin
      for (int unsigned s = 0; s < DISPATCH_W; s++) begin
        if (slot_alloc[s]) begin
          assert (dis_uop_i[s].sq_ptr == sq_ptr_add(tail_q, k))
          else $error("SQ allocation not at the tail");
          k++;
        end
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(slot_alloc) <= int'(free_q));

  // A mispredict's SQ pointer lies in [commit, tail]
  a_br_ptr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      br_i.valid && br_i.mispredict && !flush_i.valid |->
      d(
      commit_q, br_i.sq_ptr
  ) <= d(
      commit_q, tail_q
  ));

  // Store writes reach the cache in order: every committed entry older than the one written
  // is already written.
  logic [ENTRIES-1:0] older_unwritten;  // committed entries older than the one written now
  always_comb begin
    wk_sq_ptr_t q;
    logic       stop;
    older_unwritten = '0;
    q = head_q;
    stop = 1'b0;
    for (int unsigned k = 0; k < ENTRIES; k++) begin
      if (q.idx == done_idx || q == commit_q) stop = 1'b1;
      if (!stop && !written_q[q.idx]) older_unwritten[q.idx] = 1'b1;
      q = sq_ptr_add(q, 1);
    end
  end

  a_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> older_unwritten == '0)
  else $error("SQ entry %0d written into the cache before an older entry", done_idx);

endmodule
