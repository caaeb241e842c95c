// wk_rob_entries_sva: checker for wk_rob_entries (ROB pointers and the inputs that move them).
// Pointer invariants: the count equals the distance from head to tail and stays within
// 0..ENTRIES, the free count and empty flag agree with it, the registered head+k and tail+k
// copies are the pointer plus k, every index is below ENTRIES. Inputs: allocations contiguous,
// within the free count, with uop.rob_ptr = tail+k, none taken in a flush or mispredict cycle; a
// CSR op allocated alone into an empty ROB; completions, replays and mispredicts name live
// entries; an op completes once; commits only live entries. Bound into wk_rob.
module wk_rob_entries_sva
  import wk_pkg::*;
  import wk_rob_pkg::*;
#(
    parameter int unsigned ENTRIES = wk_cfg_pkg::ROB_ENTRIES,
    parameter int unsigned DISPATCH_W = wk_cfg_pkg::DECODE_W,
    parameter int unsigned RETIRE_W = wk_cfg_pkg::COMMIT_W,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic         [  DISPATCH_W-1:0] dis_rob_valid_i,
    input wk_uop_t      [  DISPATCH_W-1:0] dis_rob_uop_i,
    input logic         [  DISPATCH_W-1:0] alloc_valid_o,
    input wk_complete_t [   CPL_PORTS-1:0] cpl_i,
    input logic         [   CPL_PORTS-1:0] cpl_take_o,
    input wk_rob_ptr_t                     br_ptr_i,
    input logic                            br_kill_o,
    input logic                            flush_i,
    input logic                            ev_valid_i,
    input wk_rob_ptr_t                     ev_ptr_i,
    input logic                            lsu_rob_replay_valid_i,
    input wk_rob_ptr_t                     lsu_rob_replay_ptr_i,
    input logic         [RETIRE_CNT_W-1:0] commit_cnt_i,
    input wk_rob_ptr_t  [    RETIRE_W-1:0] head_q,
    input wk_rob_ptr_t  [  DISPATCH_W-1:0] tail_q,
    input logic         [     COUNT_W-1:0] count_q,
    input logic         [     COUNT_W-1:0] free_q,
    input logic                            empty_q,
    input logic         [     ENTRIES-1:0] complete_q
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

  default disable iff (off);

  // Reference ring arithmetic, written from the pointer definition in wk_pkg.
  function automatic int unsigned pos(wk_rob_ptr_t p);
    return p.wrap ? (ENTRIES + 32'(p.idx)) : 32'(p.idx);
  endfunction

  // Distance from a to b on the ring of 2 x ENTRIES positions.
  function automatic int unsigned ring_dist(wk_rob_ptr_t a, wk_rob_ptr_t b);
    return (pos(b) + 2 * ENTRIES - pos(a)) % (2 * ENTRIES);
  endfunction

  function automatic wk_rob_ptr_t plus(wk_rob_ptr_t p, int unsigned k);
    int unsigned q;
    wk_rob_ptr_t r;
    q      = (pos(p) + k) % (2 * ENTRIES);
    r.wrap = (q >= ENTRIES);
    r.idx  = ROB_IDX_W'(r.wrap ? q - ENTRIES : q);
    return r;
  endfunction

  // The pointer names a live entry (between head and tail).
  function automatic logic live(wk_rob_ptr_t p);
    return (32'(p.idx) < ENTRIES) && (ring_dist(head_q[0], p) < 32'(count_q));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Pointer invariants
  // ---------------------------------------------------------------------------------------
  a_count_range :
  assert property (32'(count_q) <= ENTRIES);

  a_count_is_distance :
  assert property (32'(count_q) == ring_dist(head_q[0], tail_q[0]));

  a_free_and_empty :
  assert property ((32'(free_q) == ENTRIES - 32'(count_q)) && (empty_q == (count_q == '0)));

  for (genvar k = 0; k < RETIRE_W; k++) begin : g_head
    a_head_copy :
    assert property ((head_q[k] == plus(head_q[0], k)) && (32'(head_q[k].idx) < ENTRIES));
  end

  for (genvar k = 0; k < DISPATCH_W; k++) begin : g_tail
    a_tail_copy :
    assert property ((tail_q[k] == plus(tail_q[0], k)) && (32'(tail_q[k].idx) < ENTRIES));
  end

  a_commit_live :
  assert property (32'(commit_cnt_i) <= 32'(count_q));

  a_head_moves_by_commits :
  assert property (1'b1 |=> head_q[0] == plus($past(head_q[0]), 32'($past(commit_cnt_i))));

  a_flush_empties :
  assert property (flush_i |=> (count_q == '0) && (tail_q[0] == head_q[0]));

  // ---------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------
  int unsigned n_alloc;

  always_comb begin
    n_alloc = 0;
    for (int unsigned k = 0; k < DISPATCH_W; k++) n_alloc += 32'(dis_rob_valid_i[k]);
  end

  for (genvar k = 1; k < DISPATCH_W; k++) begin : g_contig
    a_alloc_contiguous :
    assert property (dis_rob_valid_i[k] |-> dis_rob_valid_i[k-1]);
  end

  a_alloc_fits :
  assert property (!flush_i && !br_kill_o |-> n_alloc <= 32'(free_q));

  a_alloc_none_on_kill :
  assert property ((flush_i || br_kill_o) |-> alloc_valid_o == '0);

  for (genvar k = 0; k < DISPATCH_W; k++) begin : g_alloc_ptr
    a_alloc_ptr :
    assert property (alloc_valid_o[k] |-> dis_rob_uop_i[k].rob_ptr == tail_q[k]);

    if (k == 0) begin : g_first
      // A serializing CSR op (every CSR op but a counter read that cannot trap) goes alone
      // into an empty ROB.
      a_csr_op_alone :
      assert property (alloc_valid_o[0] && (dis_rob_uop_i[0].fu == FU_CSR) &&
                       dis_rob_uop_i[0].serialize |-> empty_q && (n_alloc == 1));
    end else begin : g_later
      a_csr_op_first :
      assert property (alloc_valid_o[k] && (dis_rob_uop_i[k].fu == FU_CSR)
                       |-> !dis_rob_uop_i[k].serialize);
    end
  end

  a_alloc_moves_tail :
  assert property (!flush_i && !br_kill_o |=> tail_q[0] == plus($past(tail_q[0]), $past(n_alloc)));

  // ---------------------------------------------------------------------------------------
  // Completion, replay, mispredict
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < CPL_PORTS; p++) begin : g_cpl
    a_cpl_live :
    assert property (cpl_i[p].valid && !flush_i |-> live(cpl_i[p].rob_ptr));

    a_cpl_once :
    assert property (cpl_take_o[p] |-> !complete_q[cpl_i[p].rob_ptr.idx]);

    for (genvar q = p + 1; q < CPL_PORTS; q++) begin : g_pair
      a_cpl_distinct :
      assert property (cpl_take_o[p] && cpl_take_o[q] |-> cpl_i[p].rob_ptr != cpl_i[q].rob_ptr);
    end
  end

  // The oldest-event register always names a live entry.
  a_event_live :
  assert property (ev_valid_i |-> live(ev_ptr_i));

  a_replay_live :
  assert property (lsu_rob_replay_valid_i && !flush_i |-> live(lsu_rob_replay_ptr_i));

  a_mispredict_live :
  assert property (br_kill_o |-> live(br_ptr_i));

  a_mispredict_truncates :
  assert property (br_kill_o |=> tail_q[0] == plus($past(br_ptr_i), 1));

endmodule
